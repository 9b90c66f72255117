// Reset control for the two reset domains.
// rst_ni resets everything and is released through a reset synchronizer.
// core_rst_ni is synchronized on both edges. We first block the hart's
// requests and every other hart output into logic that keeps running, and
// assert the hart's reset from a flop one cycle later, so that a hart reset
// cannot disturb a TCM write, a bus transfer or anything else in mid-cycle.
module ams_reset_ctrl (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic core_rst_ni,
    output logic sys_rst_no,
    output logic hart_rst_no,
    output logic hart_block_o
);

  logic sys_rst_n;
  logic core_run_meta_q;
  logic core_run_q;
  logic core_run_held_q;
  logic hold_run;
  logic hart_rst_n_q;

  ams_rst_sync u_sys_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sys_rst_n)
  );

  // Core reset synchronizer
  //
  // The block is the NAND of core_run_q and hart_rst_n_q, and the clear arcs
  // of the hart's flops are untimed, so the block must stay high without a
  // hazard across the edge at which the hart reset asserts. At that edge
  // core_run_q is therefore held low, and the sample it would have taken goes
  // to core_run_held_q, which releases the hart one edge later exactly as
  // core_run_q would have. Each edge feeds the first flop to only one of the
  // two second flops, so they never disagree on a metastable sample.
  assign hold_run = !core_run_q && hart_rst_n_q;

  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      core_run_meta_q <= 1'b0;
      core_run_q      <= 1'b0;
      core_run_held_q <= 1'b0;
    end else begin
      core_run_meta_q <= core_rst_ni;
      core_run_q      <= core_run_meta_q && !hold_run;
      core_run_held_q <= core_run_meta_q && hold_run;
    end
  end

  // Hart reset one cycle after the block
  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      hart_rst_n_q <= 1'b0;
    end else begin
      hart_rst_n_q <= core_run_q || core_run_held_q;
    end
  end

  assign sys_rst_no   = sys_rst_n;
  assign hart_rst_no  = hart_rst_n_q;
  assign hart_block_o = !(core_run_q && hart_rst_n_q);

endmodule
