// Reset control for the two reset domains.
// rst_ni resets everything and is released through a reset synchronizer.
// core_rst_ni is synchronized on both edges. We first block the hart's
// requests to the TCM arbiters and the master port and assert the hart's
// reset from a flop one cycle later, so that a hart reset cannot disturb a
// TCM write or a bus transfer in the middle of a cycle.
module ams_reset_ctrl (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic core_rst_ni,
    output logic sys_rst_no,
    output logic hart_rst_no,
    output logic hart_block_o
);

  logic sys_rst_n;
  logic core_run_sync;
  logic hart_rst_n_q;

  ams_rst_sync u_sys_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sys_rst_n)
  );

  ams_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (sys_rst_n),
      .async_i(core_rst_ni),
      .sync_o (core_run_sync)
  );

  // Hart reset one cycle after the block
  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      hart_rst_n_q <= 1'b0;
    end else begin
      hart_rst_n_q <= core_run_sync;
    end
  end

  assign sys_rst_no   = sys_rst_n;
  assign hart_rst_no  = hart_rst_n_q;
  assign hart_block_o = !(core_run_sync && hart_rst_n_q);

endmodule
