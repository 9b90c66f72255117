// Lockstep unit with one planted fault at its ports, for showing that the
// proof and the simulator's assertions fail on a broken unit. The fault is
// chosen by plant_fault.sh, which also renames the real unit.
package ams_lockstep_fault_pkg;

  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_LATE,
    FAULT_PAIRING,
    FAULT_UNMASKED,
    FAULT_CLEAR_WINS,
    FAULT_TEST_PASS,
    FAULT_INPUTS_EARLY,
    FAULT_RESET_EARLY,
    FAULT_BLOCK_LATE
  } fault_e;

endpackage

module ams_lockstep
  import ams_lockstep_pkg::*;
  import ams_lockstep_fault_pkg::*;
#(
    parameter fault_e FAULT = FAULT_NONE
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   hart_rst_ni,
    input  logic                   hart_block_i,
    output logic                   checker_rst_no,
    input  core_in_t               main_in_i,
    output core_in_t               checker_in_o,
    input  core_out_t              main_out_i,
    input  core_out_t              checker_out_i,
    input  logic                   clear_i,
    input  logic                   test_i,
    output logic                   error_o,
    output logic      [GROUPS-1:0] groups_o,
    output logic                   test_fail_o
);

  logic                   unit_hart_block;
  logic                   unit_checker_rst_n;
  core_in_t               unit_checker_in;
  core_out_t              unit_main_out;
  core_out_t              unit_checker_out;
  logic                   unit_error;
  logic      [GROUPS-1:0] unit_groups;
  logic                   unit_test_fail;

  ams_lockstep_unfaulted u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_rst_ni   (hart_rst_ni),
      .hart_block_i  (unit_hart_block),
      .checker_rst_no(unit_checker_rst_n),
      .main_in_i     (main_in_i),
      .checker_in_o  (unit_checker_in),
      .main_out_i    (unit_main_out),
      .checker_out_i (unit_checker_out),
      .clear_i       (clear_i),
      .test_i        (test_i),
      .error_o       (unit_error),
      .groups_o      (unit_groups),
      .test_fail_o   (unit_test_fail)
  );

  // One extra flop on each path that a fault may take
  core_in_t               main_in_q;
  logic                   hart_rst_q;
  logic                   hart_block_q;
  core_out_t              checker_out_q;
  logic                   error_q;
  logic      [GROUPS-1:0] groups_q;
  logic                   clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_in_q     <= '0;
      hart_rst_q    <= 1'b0;
      hart_block_q  <= 1'b1;
      checker_out_q <= '0;
      error_q       <= 1'b0;
      groups_q      <= '0;
      clear_q       <= 1'b0;
    end else begin
      main_in_q     <= main_in_i;
      hart_rst_q    <= hart_rst_ni;
      hart_block_q  <= hart_block_i;
      checker_out_q <= checker_out_i;
      error_q       <= unit_error;
      groups_q      <= unit_groups;
      clear_q       <= clear_i;
    end
  end

  always_comb begin
    unit_hart_block  = hart_block_i;
    unit_main_out    = main_out_i;
    unit_checker_out = checker_out_i;
    checker_rst_no   = unit_checker_rst_n;
    checker_in_o     = unit_checker_in;
    error_o          = unit_error;
    groups_o         = unit_groups;
    test_fail_o      = unit_test_fail;

    case (FAULT)
      // Flags and error five cycles after a difference
      FAULT_LATE: begin
        error_o  = error_q;
        groups_o = groups_q;
      end
      // Checker output paired one cycle early
      FAULT_PAIRING: unit_checker_out = checker_out_q;
      // Peripheral payload compared in every cycle, its valid never
      FAULT_UNMASKED: begin
        unit_main_out.periph.req.valid    = 1'b1;
        unit_checker_out.periph.req.valid = 1'b1;
      end
      // A clear empties the flags of a difference at its own edge too
      FAULT_CLEAR_WINS: begin
        error_o  = unit_error && !clear_q;
        groups_o = clear_q ? '0 : unit_groups;
      end
      // Self-test never reports a failure
      FAULT_TEST_PASS: test_fail_o = 1'b0;
      // Delay lines one flop short
      FAULT_INPUTS_EARLY: checker_in_o = main_in_q;
      FAULT_RESET_EARLY: checker_rst_no = hart_rst_q;
      // Checker side blocked one cycle late
      FAULT_BLOCK_LATE: unit_hart_block = hart_block_q;
      default: ;
    endcase
  end

endmodule
