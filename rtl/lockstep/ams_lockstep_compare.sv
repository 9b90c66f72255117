// Group compare of the registered outputs into the sticky flags and error.
// Both sides are masked with the main hart's valids, the self-test's walking
// bit is inverted on the checker side, and the XOR of each group is reduced
// and registered into its flag. A clear empties the flags at the same edge at
// which the compare of that cycle can set them again, so the compare wins.
module ams_lockstep_compare
  import ams_lockstep_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  core_out_t                  main_cmp_i,
    input  core_out_t                  checker_cmp_i,
    input  logic                       armed_i,
    input  logic      [CORE_OUT_W-1:0] test_flip_i,
    input  logic                       clear_i,
    output logic      [    GROUPS-1:0] compare_differ_o,
    output logic                       error_o,
    output logic      [    GROUPS-1:0] groups_o
);

  logic [CORE_OUT_W-1:0] compare_mask_c;
  logic [CORE_OUT_W-1:0] main_masked_c;
  logic [CORE_OUT_W-1:0] checker_masked_c;
  logic [CORE_OUT_W-1:0] compare_diff_c;
  logic [    GROUPS-1:0] group_differ_c;
  logic [    GROUPS-1:0] groups_d;
  logic [    GROUPS-1:0] groups_q;
  logic                  error_d;
  logic                  error_q;

  // Before the arm every bit is masked, so a test compare sees its own bit only
  assign compare_mask_c   = armed_i ? compare_mask(main_cmp_i) : '0;
  assign main_masked_c    = main_cmp_i & compare_mask_c;
  assign checker_masked_c = (checker_cmp_i & compare_mask_c) ^ test_flip_i;
  assign compare_diff_c   = main_masked_c ^ checker_masked_c;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    localparam int unsigned WIDTH = group_width(group_e'(group));
    localparam int unsigned OFFSET = group_offset(group);

    assign group_differ_c[group] = |compare_diff_c[OFFSET+:WIDTH];
  end

  // Clear, then set
  assign groups_d = (clear_i ? '0 : groups_q) | group_differ_c;
  assign error_d  = (clear_i ? 1'b0 : error_q) | (|group_differ_c);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q <= '0;
      error_q  <= 1'b0;
    end else if (clear_i || (|group_differ_c)) begin
      groups_q <= groups_d;
      error_q  <= error_d;
    end
  end

  assign compare_differ_o = group_differ_c;
  assign error_o          = error_q;
  assign groups_o         = groups_q;

endmodule
