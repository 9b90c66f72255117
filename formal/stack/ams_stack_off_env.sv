// Stacking left off for the proofs written before it. The enable and the
// frame bit stay clear, so no take stacks and no mret unstacks, and the
// sequencer's own flops are held to their idle values as induction helpers.
module ams_stack_off_env (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       enable_i,
    input logic       frame_i,
    input logic [1:0] state_i,
    input logic       changed_i,
    input logic       fault_i,
    input logic       issue_valid_i,
    input logic       data_valid_i,
    input logic       status_good_i
);

  localparam logic [1:0] STATE_IDLE = 2'd0;

  always_comb begin
    stacking_disabled : assume (!enable_i);
    no_frame : assume (!frame_i);
    if (rst_ni) begin
      sequencer_idle : assert (state_i == STATE_IDLE);
      no_exchange : assert (!changed_i);
      no_fault : assert (!fault_i);
      no_read_issued : assert (!issue_valid_i);
      no_read_data : assert (!data_valid_i);
      no_frame_privilege : assert (!status_good_i);
    end
  end

endmodule
