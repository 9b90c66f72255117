// Hart outputs held at their reset values while the block is high
module ams_hart_isolate_checker
  import ams_pkg::*;
  import ams_master_pkg::*;
#(
    parameter int unsigned NUM_IRQ = NUM_IRQ_DEFAULT
) (
    input logic                                      hart_block_i,
    input itcm_fetch_req_t                           fetch_req_o,
    input tcm_req_t                                  itcm_data_req_o,
    input tcm_req_t                                  dtcm_data_req_o,
    input tcm_ecc_report_t                           itcm_fetch_even_ecc_o,
    input tcm_ecc_report_t                           itcm_fetch_odd_ecc_o,
    input tcm_ecc_report_t                           itcm_data_ecc_o,
    input tcm_ecc_report_t                           dtcm_data_ecc_o,
    input periph_req_t                               periph_req_o,
    input logic                                      periph_ack_o,
    input logic                                      dbg_halted_o,
    input logic                                      dbg_havereset_o,
    input logic                                      dbg_reg_done_o,
    input logic                                      dbg_reg_error_o,
    input logic            [       31:0]             dbg_reg_rdata_o,
    input logic                                      sleep_o,
    input logic                                      ecc_uncorrectable_o,
    input logic                                      slot_hold_o,
    input logic                                      arb_slot_mode_o,
    input logic                                      itcm_capture_clear_o,
    input logic                                      dtcm_capture_clear_o,
    input logic            [        1:0]             regfile_we_o,
    input logic            [        1:0][REG_AW-1:0] regfile_waddr_o,
    input logic            [        1:0][  XLEN-1:0] regfile_wdata_o,
    input logic            [NUM_IRQ-1:0]             irq_o
);

  always_comb begin
    if (hart_block_i === 1'b1) begin
      // Requests, payloads included
      assert final (fetch_req_o == '0 && itcm_data_req_o == '0 && dtcm_data_req_o == '0)
      else $error("TCM request not blocked");
      assert final (periph_req_o == '0 && !periph_ack_o)
      else $error("peripheral request or ack not blocked");

      // ECC reports and captures
      assert final (itcm_fetch_even_ecc_o == '0 && itcm_fetch_odd_ecc_o == '0 &&
                    itcm_data_ecc_o == '0 && dtcm_data_ecc_o == '0)
      else $error("ECC report not blocked");
      assert final (!itcm_capture_clear_o && !dtcm_capture_clear_o)
      else $error("capture clear not blocked");

      // Slot counter: no hold, strict mode
      assert final (!slot_hold_o)
      else $error("slot held during the block");
      assert final (!arb_slot_mode_o)
      else $error("slot mode during the block");

      // Ports
      assert final (!dbg_halted_o && dbg_havereset_o && !dbg_reg_done_o && !dbg_reg_error_o &&
                    dbg_reg_rdata_o == '0)
      else $error("debug port not at its reset value during the block");
      assert final (!sleep_o && !ecc_uncorrectable_o)
      else $error("status not at its reset value during the block");

      // Compare and interrupt lines
      assert final (regfile_we_o == '0 && regfile_waddr_o == '0 && regfile_wdata_o == '0)
      else $error("register-file port not blocked");
      assert final (irq_o == '0)
      else $error("interrupt line not blocked");
    end
  end

endmodule
