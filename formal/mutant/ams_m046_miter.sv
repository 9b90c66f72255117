// Mutant M046 beside the real sequencer, on the same free inputs: every output
// agrees, and the ECC flag of a read fault agrees whenever there is one
module ams_m046_miter
  import ams_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic freeze_i,
    input logic take_i,
    input stack_before_t before_i,
    input logic [3:0] saved_level_i,
    input logic vector_fault_i,
    input logic mstatus_mpie_i,
    input priv_e mstatus_mpp_i,
    input logic [31:0] mepc_i,
    input logic [31:0] mscratch_i,
    input logic [7:0] fcsr_i,
    input logic [NUM_REGS-1:1][XLEN-1:0] regs_i,
    input logic mret_start_i,
    input logic chain_i,
    input logic [15:0][7:0] pmp_cfg_i,
    input logic [15:0][31:0] pmp_addr_i,
    input logic [TCM_WORD_W-1:0] dtcm_rdata_i
);

  tcm_req_t gold_dtcm_req_o;
  tcm_req_t mutant_dtcm_req_o;
  tcm_ecc_report_t gold_dtcm_ecc_o;
  tcm_ecc_report_t mutant_dtcm_ecc_o;
  logic [1:0] gold_regfile_we_o;
  logic [1:0] mutant_regfile_we_o;
  logic [1:0][REG_AW-1:0] gold_regfile_waddr_o;
  logic [1:0][REG_AW-1:0] mutant_regfile_waddr_o;
  logic [1:0][XLEN-1:0] gold_regfile_wdata_o;
  logic [1:0][XLEN-1:0] mutant_regfile_wdata_o;
  logic gold_mscratch_we_o;
  logic mutant_mscratch_we_o;
  logic [31:0] gold_mscratch_wdata_o;
  logic [31:0] mutant_mscratch_wdata_o;
  logic gold_fail_o;
  logic mutant_fail_o;
  logic gold_fail_pframe_o;
  logic mutant_fail_pframe_o;
  logic gold_save_o;
  logic mutant_save_o;
  logic gold_mem_wait_o;
  logic mutant_mem_wait_o;
  logic gold_frame_freeze_o;
  logic mutant_frame_freeze_o;
  logic gold_entry_fault_o;
  logic mutant_entry_fault_o;
  logic [31:0] gold_entry_fault_tval_o;
  logic [31:0] mutant_entry_fault_tval_o;
  logic gold_restore_busy_o;
  logic mutant_restore_busy_o;
  logic gold_return_redirect_o;
  logic mutant_return_redirect_o;
  logic [31:0] gold_return_target_o;
  logic [31:0] mutant_return_target_o;
  logic gold_commit_o;
  logic mutant_commit_o;
  frame_restore_t gold_restore_o;
  frame_restore_t mutant_restore_o;
  logic gold_read_fault_o;
  logic mutant_read_fault_o;
  logic [31:0] gold_read_fault_tval_o;
  logic [31:0] mutant_read_fault_tval_o;
  logic gold_read_fault_ecc_o;
  logic mutant_read_fault_ecc_o;
  logic gold_return_priv_valid_o;
  logic mutant_return_priv_valid_o;
  priv_e gold_return_priv_o;
  priv_e mutant_return_priv_o;

  ams_stack u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .freeze_i(freeze_i),
      .take_i(take_i),
      .before_i(before_i),
      .saved_level_i(saved_level_i),
      .vector_fault_i(vector_fault_i),
      .mstatus_mpie_i(mstatus_mpie_i),
      .mstatus_mpp_i(mstatus_mpp_i),
      .mepc_i(mepc_i),
      .mscratch_i(mscratch_i),
      .fcsr_i(fcsr_i),
      .regs_i(regs_i),
      .mret_start_i(mret_start_i),
      .chain_i(chain_i),
      .pmp_cfg_i(pmp_cfg_i),
      .pmp_addr_i(pmp_addr_i),
      .dtcm_rdata_i(dtcm_rdata_i),
      .dtcm_req_o(gold_dtcm_req_o),
      .dtcm_ecc_o(gold_dtcm_ecc_o),
      .regfile_we_o(gold_regfile_we_o),
      .regfile_waddr_o(gold_regfile_waddr_o),
      .regfile_wdata_o(gold_regfile_wdata_o),
      .mscratch_we_o(gold_mscratch_we_o),
      .mscratch_wdata_o(gold_mscratch_wdata_o),
      .fail_o(gold_fail_o),
      .fail_pframe_o(gold_fail_pframe_o),
      .save_o(gold_save_o),
      .mem_wait_o(gold_mem_wait_o),
      .frame_freeze_o(gold_frame_freeze_o),
      .entry_fault_o(gold_entry_fault_o),
      .entry_fault_tval_o(gold_entry_fault_tval_o),
      .restore_busy_o(gold_restore_busy_o),
      .return_redirect_o(gold_return_redirect_o),
      .return_target_o(gold_return_target_o),
      .commit_o(gold_commit_o),
      .restore_o(gold_restore_o),
      .read_fault_o(gold_read_fault_o),
      .read_fault_tval_o(gold_read_fault_tval_o),
      .read_fault_ecc_o(gold_read_fault_ecc_o),
      .return_priv_valid_o(gold_return_priv_valid_o),
      .return_priv_o(gold_return_priv_o)
  );

  ams_stack_m046 u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .freeze_i(freeze_i),
      .take_i(take_i),
      .before_i(before_i),
      .saved_level_i(saved_level_i),
      .vector_fault_i(vector_fault_i),
      .mstatus_mpie_i(mstatus_mpie_i),
      .mstatus_mpp_i(mstatus_mpp_i),
      .mepc_i(mepc_i),
      .mscratch_i(mscratch_i),
      .fcsr_i(fcsr_i),
      .regs_i(regs_i),
      .mret_start_i(mret_start_i),
      .chain_i(chain_i),
      .pmp_cfg_i(pmp_cfg_i),
      .pmp_addr_i(pmp_addr_i),
      .dtcm_rdata_i(dtcm_rdata_i),
      .dtcm_req_o(mutant_dtcm_req_o),
      .dtcm_ecc_o(mutant_dtcm_ecc_o),
      .regfile_we_o(mutant_regfile_we_o),
      .regfile_waddr_o(mutant_regfile_waddr_o),
      .regfile_wdata_o(mutant_regfile_wdata_o),
      .mscratch_we_o(mutant_mscratch_we_o),
      .mscratch_wdata_o(mutant_mscratch_wdata_o),
      .fail_o(mutant_fail_o),
      .fail_pframe_o(mutant_fail_pframe_o),
      .save_o(mutant_save_o),
      .mem_wait_o(mutant_mem_wait_o),
      .frame_freeze_o(mutant_frame_freeze_o),
      .entry_fault_o(mutant_entry_fault_o),
      .entry_fault_tval_o(mutant_entry_fault_tval_o),
      .restore_busy_o(mutant_restore_busy_o),
      .return_redirect_o(mutant_return_redirect_o),
      .return_target_o(mutant_return_target_o),
      .commit_o(mutant_commit_o),
      .restore_o(mutant_restore_o),
      .read_fault_o(mutant_read_fault_o),
      .read_fault_tval_o(mutant_read_fault_tval_o),
      .read_fault_ecc_o(mutant_read_fault_ecc_o),
      .return_priv_valid_o(mutant_return_priv_valid_o),
      .return_priv_o(mutant_return_priv_o)
  );

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  always_comb begin
    if (started && rst_ni) begin
      dtcm_req_agrees : assert (gold_dtcm_req_o == mutant_dtcm_req_o);
      dtcm_ecc_agrees : assert (gold_dtcm_ecc_o == mutant_dtcm_ecc_o);
      regfile_we_agrees : assert (gold_regfile_we_o == mutant_regfile_we_o);
      regfile_waddr_agrees : assert (gold_regfile_waddr_o == mutant_regfile_waddr_o);
      regfile_wdata_agrees : assert (gold_regfile_wdata_o == mutant_regfile_wdata_o);
      mscratch_we_agrees : assert (gold_mscratch_we_o == mutant_mscratch_we_o);
      mscratch_wdata_agrees : assert (gold_mscratch_wdata_o == mutant_mscratch_wdata_o);
      fail_agrees : assert (gold_fail_o == mutant_fail_o);
      fail_pframe_agrees : assert (gold_fail_pframe_o == mutant_fail_pframe_o);
      save_agrees : assert (gold_save_o == mutant_save_o);
      mem_wait_agrees : assert (gold_mem_wait_o == mutant_mem_wait_o);
      frame_freeze_agrees : assert (gold_frame_freeze_o == mutant_frame_freeze_o);
      entry_fault_agrees : assert (gold_entry_fault_o == mutant_entry_fault_o);
      entry_fault_tval_agrees : assert (gold_entry_fault_tval_o == mutant_entry_fault_tval_o);
      restore_busy_agrees : assert (gold_restore_busy_o == mutant_restore_busy_o);
      return_redirect_agrees : assert (gold_return_redirect_o == mutant_return_redirect_o);
      return_target_agrees : assert (gold_return_target_o == mutant_return_target_o);
      commit_agrees : assert (gold_commit_o == mutant_commit_o);
      restore_agrees : assert (gold_restore_o == mutant_restore_o);
      read_fault_agrees : assert (gold_read_fault_o == mutant_read_fault_o);
      read_fault_tval_agrees : assert (gold_read_fault_tval_o == mutant_read_fault_tval_o);
      fault_ecc_agrees :
      assert (!gold_read_fault_o || gold_read_fault_ecc_o == mutant_read_fault_ecc_o);
      return_priv_valid_agrees : assert (gold_return_priv_valid_o == mutant_return_priv_valid_o);
      return_priv_agrees : assert (gold_return_priv_o == mutant_return_priv_o);
      // The flops agree but for the mutated flag, which matters only with
      // a bad read
      state_agrees :
      assert (u_gold.state_q == u_mutant.state_q && u_gold.index_q == u_mutant.index_q
          && u_gold.addr_q == u_mutant.addr_q && u_gold.base_q == u_mutant.base_q
          && u_gold.stop_q == u_mutant.stop_q && u_gold.before_q == u_mutant.before_q
          && u_gold.saved_before_q == u_mutant.saved_before_q
          && u_gold.changed_q == u_mutant.changed_q && u_gold.from_user_q == u_mutant.from_user_q
          && u_gold.old_sp_q == u_mutant.old_sp_q && u_gold.old_mscratch_q == u_mutant.old_mscratch_q
          && u_gold.fault_q == u_mutant.fault_q && u_gold.fault_tval_q == u_mutant.fault_tval_q
          && u_gold.issue_q == u_mutant.issue_q && u_gold.status_word_q == u_mutant.status_word_q
          && u_gold.status_good_q == u_mutant.status_good_q);
      data_agrees :
      assert (u_gold.data_q.valid == u_mutant.data_q.valid
          && u_gold.data_q.bad == u_mutant.data_q.bad && u_gold.data_q.index == u_mutant.data_q.index
          && u_gold.data_q.data == u_mutant.data_q.data
          && (!u_gold.data_q.bad || u_gold.data_q.ecc == u_mutant.data_q.ecc));
    end
  end

endmodule
