// Programs without a stacked mret, for the proof of the frame writes. An mret
// never reaches WB with FRAME set, so the sequencer never reads a frame.
module ams_stack_save_env (
    input logic rst_ni,
    input logic wb_mret_i,
    input logic frame_i,
    input logic restore_i,
    input logic issue_valid_i,
    input logic data_valid_i,
    input logic status_good_i
);

  always_comb begin
    no_stacked_mret : assume (!(wb_mret_i && frame_i));
    if (rst_ni) begin
      no_frame_read : assert (!restore_i && !issue_valid_i && !data_valid_i && !status_good_i);
    end
  end

endmodule
