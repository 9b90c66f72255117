// Gates between a hart and the logic that runs through a core reset.
// hart_block_i rises one cycle before the hart's reset asserts and falls when
// it is released, and while it is high every output shows the hart's reset
// value. The hart's flops clear inside that window through untimed arcs, so
// nothing behind these gates moves at the edge at which the reset asserts.
// Each output bit is an AND or an OR of its input with the block alone.
module ams_hart_isolate
  import ams_pkg::*;
  import ams_master_pkg::*;
#(
    parameter int unsigned NUM_IRQ = NUM_IRQ_DEFAULT
) (
    input logic hart_block_i,

    // From the hart and its interrupt synchronizers
    input itcm_fetch_req_t                           hart_fetch_req_i,
    input tcm_req_t                                  hart_itcm_data_req_i,
    input tcm_req_t                                  hart_dtcm_data_req_i,
    input tcm_ecc_report_t                           hart_itcm_fetch_even_ecc_i,
    input tcm_ecc_report_t                           hart_itcm_fetch_odd_ecc_i,
    input tcm_ecc_report_t                           hart_itcm_data_ecc_i,
    input tcm_ecc_report_t                           hart_dtcm_data_ecc_i,
    input periph_req_t                               hart_periph_req_i,
    input logic                                      hart_periph_ack_i,
    input logic                                      hart_dbg_halted_i,
    input logic                                      hart_dbg_havereset_i,
    input logic                                      hart_dbg_reg_done_i,
    input logic                                      hart_dbg_reg_error_i,
    input logic            [       31:0]             hart_dbg_reg_rdata_i,
    input logic                                      hart_sleep_i,
    input logic                                      hart_ecc_uncorrectable_i,
    input logic                                      hart_slot_hold_i,
    input logic                                      hart_arb_slot_mode_i,
    input logic                                      hart_itcm_capture_clear_i,
    input logic                                      hart_dtcm_capture_clear_i,
    input logic            [        1:0]             hart_regfile_we_i,
    input logic            [        1:0][REG_AW-1:0] hart_regfile_waddr_i,
    input logic            [        1:0][  XLEN-1:0] hart_regfile_wdata_i,
    input logic            [NUM_IRQ-1:0]             hart_irq_i,

    // To the TCMs, the master port, the slot counter, the chip's ports, the
    // hart's inputs and the compare
    output itcm_fetch_req_t                           fetch_req_o,
    output tcm_req_t                                  itcm_data_req_o,
    output tcm_req_t                                  dtcm_data_req_o,
    output tcm_ecc_report_t                           itcm_fetch_even_ecc_o,
    output tcm_ecc_report_t                           itcm_fetch_odd_ecc_o,
    output tcm_ecc_report_t                           itcm_data_ecc_o,
    output tcm_ecc_report_t                           dtcm_data_ecc_o,
    output periph_req_t                               periph_req_o,
    output logic                                      periph_ack_o,
    output logic                                      dbg_halted_o,
    output logic                                      dbg_havereset_o,
    output logic                                      dbg_reg_done_o,
    output logic                                      dbg_reg_error_o,
    output logic            [       31:0]             dbg_reg_rdata_o,
    output logic                                      sleep_o,
    output logic                                      ecc_uncorrectable_o,
    output logic                                      slot_hold_o,
    output logic                                      arb_slot_mode_o,
    output logic                                      itcm_capture_clear_o,
    output logic                                      dtcm_capture_clear_o,
    output logic            [        1:0]             regfile_we_o,
    output logic            [        1:0][REG_AW-1:0] regfile_waddr_o,
    output logic            [        1:0][  XLEN-1:0] regfile_wdata_o,
    output logic            [NUM_IRQ-1:0]             irq_o
);

  // Payloads are gated with their valids, because the compare's delay line
  // and the master port take a payload whatever its valid

  // TCM requests and ECC reports
  assign fetch_req_o           = hart_block_i ? '0 : hart_fetch_req_i;
  assign itcm_data_req_o       = hart_block_i ? '0 : hart_itcm_data_req_i;
  assign dtcm_data_req_o       = hart_block_i ? '0 : hart_dtcm_data_req_i;
  assign itcm_fetch_even_ecc_o = hart_block_i ? '0 : hart_itcm_fetch_even_ecc_i;
  assign itcm_fetch_odd_ecc_o  = hart_block_i ? '0 : hart_itcm_fetch_odd_ecc_i;
  assign itcm_data_ecc_o       = hart_block_i ? '0 : hart_itcm_data_ecc_i;
  assign dtcm_data_ecc_o       = hart_block_i ? '0 : hart_dtcm_data_ecc_i;

  // Peripheral bus
  assign periph_req_o          = hart_block_i ? '0 : hart_periph_req_i;
  assign periph_ack_o          = hart_periph_ack_i && !hart_block_i;

  // Debug port, with havereset set as by the reset itself
  assign dbg_halted_o          = hart_dbg_halted_i && !hart_block_i;
  assign dbg_havereset_o       = hart_dbg_havereset_i || hart_block_i;
  assign dbg_reg_done_o        = hart_dbg_reg_done_i && !hart_block_i;
  assign dbg_reg_error_o       = hart_dbg_reg_error_i && !hart_block_i;
  assign dbg_reg_rdata_o       = hart_block_i ? '0 : hart_dbg_reg_rdata_i;

  // Status, slot counter and captures, with mtcmarb reading as strict
  assign sleep_o               = hart_sleep_i && !hart_block_i;
  assign ecc_uncorrectable_o   = hart_ecc_uncorrectable_i && !hart_block_i;
  assign slot_hold_o           = hart_slot_hold_i && !hart_block_i;
  assign arb_slot_mode_o       = hart_arb_slot_mode_i && !hart_block_i;
  assign itcm_capture_clear_o  = hart_itcm_capture_clear_i && !hart_block_i;
  assign dtcm_capture_clear_o  = hart_dtcm_capture_clear_i && !hart_block_i;

  // Register-file write ports, read by the compare alone
  assign regfile_we_o          = hart_block_i ? '0 : hart_regfile_we_i;
  assign regfile_waddr_o       = hart_block_i ? '0 : hart_regfile_waddr_i;
  assign regfile_wdata_o       = hart_block_i ? '0 : hart_regfile_wdata_i;

  // Interrupt lines, which enter the hart and the checker hart's input line
  assign irq_o                 = hart_block_i ? '0 : hart_irq_i;

endmodule
