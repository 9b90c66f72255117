// Surroundings of the hart in the interrupt entry proof, as ams_top and its
// TCMs give them once the initializer is done
module ams_irq_core_env (
    input logic clk_i,
    input logic rst_ni,
    input logic tcm_ready_i,
    input logic freeze_i,
    input logic slot_hold_i,
    input logic fetch_req_i,
    input logic fetch_gnt_i,
    input logic itcm_data_req_i,
    input logic itcm_data_gnt_i,
    input logic dtcm_data_req_i,
    input logic dtcm_data_gnt_i,
    input logic slave_write_i,
    input logic slot_used_i
);

  always_comb begin
    if (rst_ni) begin
      tcm_ready : assume (tcm_ready_i);
      // Slave slots. ams_slot_counter keeps its slot low during the hold, so
      // ams_top meets the first by construction.
      no_slot_in_hold : assume (!(slot_hold_i && freeze_i));
      slave_write_in_slot : assume (!slave_write_i || freeze_i);
      slot_used_in_slot : assume (!slot_used_i || freeze_i);
      // Arbiters outside a slot: data before fetch
      itcm_data_grant : assume (freeze_i || itcm_data_gnt_i == itcm_data_req_i);
      fetch_grant : assume (freeze_i || fetch_gnt_i == (fetch_req_i && !itcm_data_req_i));
      dtcm_data_grant : assume (freeze_i || dtcm_data_gnt_i == dtcm_data_req_i);
    end
  end

endmodule
