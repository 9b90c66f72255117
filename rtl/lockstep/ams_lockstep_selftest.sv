// Comparator self-test: walking inverted bit per group and the fail flag.
// The registered request marks the test compares, and each group's position
// counts from 0 at the first of them and wraps at the group's width. The test
// fails on a test compare that finds a group equal, or when it ends before
// the widest group's walk has reached its last bit.
module ams_lockstep_selftest
  import ams_lockstep_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  test_i,
    input  logic [    GROUPS-1:0] compare_differ_i,
    output logic [CORE_OUT_W-1:0] test_flip_o,
    output logic                  test_fail_o
);

  logic              test_active_q;
  logic              test_rise_c;
  logic [GROUPS-1:0] walk_last_c;
  logic              walk_complete_c;
  logic              walk_done_q;
  logic              test_fail_set_c;
  logic              test_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_active_q <= 1'b0;
    end else begin
      test_active_q <= test_i;
    end
  end

  assign test_rise_c = test_i && !test_active_q;

  // Walk positions
  for (genvar group = 0; group < GROUPS; group++) begin : gen_walk
    localparam int unsigned WIDTH = group_width(group_e'(group));
    localparam int unsigned OFFSET = group_offset(group);
    localparam int unsigned POS_W = $clog2(WIDTH);

    logic [POS_W-1:0] walk_pos_q;
    logic [WIDTH-1:0] walk_flip_c;

    assign walk_last_c[group] = walk_pos_q == POS_W'(WIDTH - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_pos_q <= '0;
      end else if (test_active_q || walk_pos_q != '0) begin
        walk_pos_q <= (test_active_q && !walk_last_c[group]) ? walk_pos_q + 1'b1 : '0;
      end
    end

    always_comb begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        walk_flip_c[bit_index] = test_active_q && walk_pos_q == POS_W'(bit_index);
      end
    end

    assign test_flip_o[OFFSET+:WIDTH] = walk_flip_c;
  end

  // Walk completion of the widest group
  assign walk_complete_c = walk_done_q || walk_last_c[GROUP_ECC];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_done_q <= 1'b0;
    end else if (test_active_q || walk_done_q) begin
      walk_done_q <= test_active_q && walk_complete_c;
    end
  end

  // Fail flag
  assign test_fail_set_c = test_active_q && (!(&compare_differ_i) || (!test_i && !walk_complete_c));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_fail_q <= 1'b0;
    end else if (test_rise_c || test_fail_set_c) begin
      test_fail_q <= !test_rise_c;
    end
  end

  assign test_fail_o = test_fail_q;

endmodule
