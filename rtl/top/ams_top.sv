// Amidships-MCU core complex.
// The hart fetches from ITCM and reaches both TCMs through one arbiter per
// TCM. The TCMs, their arbiters, the slot counter and the slave port run on
// rst_ni alone, so a DMA master can load firmware while core_rst_ni holds the
// hart in reset. So does the peripheral bus master, so that a transfer in
// flight when the hart's reset asserts still completes on the bus. With
// LOCKSTEP a checker hart runs two cycles behind the main hart on a delayed
// copy of every hart input, and the lockstep unit compares their outputs.
module ams_top #(
    parameter int unsigned BTIC_ENTRIES      = ams_pkg::BTIC_ENTRIES_DEFAULT,
    parameter int unsigned FETCH_QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
    parameter int unsigned NUM_IRQ           = ams_pkg::NUM_IRQ_DEFAULT,
    parameter int unsigned S_AXI_ID_W        = 4,
    parameter bit          LOCKSTEP          = 1'b1
) (
    // Clock and resets
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_ni,

    // Configuration
    input logic [31:0] boot_addr_i,
    input logic [31:0] hart_id_i,

    // Interrupt sources
    input logic [NUM_IRQ-1:0] irq_i,

    // Peripheral bus, AXI4 master
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [ 0:0] m_axi_awid_o,
    output logic [31:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic        m_axi_awlock_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    output logic [31:0] m_axi_wdata_o,
    output logic [ 3:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o,
    input  logic [ 0:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,
    output logic        m_axi_arvalid_o,
    input  logic        m_axi_arready_i,
    output logic [ 0:0] m_axi_arid_o,
    output logic [31:0] m_axi_araddr_o,
    output logic [ 7:0] m_axi_arlen_o,
    output logic [ 2:0] m_axi_arsize_o,
    output logic [ 1:0] m_axi_arburst_o,
    output logic        m_axi_arlock_o,
    output logic [ 3:0] m_axi_arcache_o,
    output logic [ 2:0] m_axi_arprot_o,
    input  logic        m_axi_rvalid_i,
    output logic        m_axi_rready_o,
    input  logic [ 0:0] m_axi_rid_i,
    input  logic [31:0] m_axi_rdata_i,
    input  logic [ 1:0] m_axi_rresp_i,
    input  logic        m_axi_rlast_i,

    // TCM access for DMA and boot, AXI4 slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [S_AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [          31:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic [           3:0] s_axi_awcache_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [          63:0] s_axi_wdata_i,
    input  logic [           7:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [S_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [S_AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [          31:0] s_axi_araddr_i,
    input  logic [           7:0] s_axi_arlen_i,
    input  logic [           2:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    input  logic                  s_axi_arlock_i,
    input  logic [           3:0] s_axi_arcache_i,
    input  logic [           2:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [S_AXI_ID_W-1:0] s_axi_rid_o,
    output logic [          63:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,

    // Debug, core side
    input  logic        dbg_halt_req_i,
    input  logic        dbg_resume_req_i,
    output logic        dbg_halted_o,
    output logic        dbg_running_o,
    output logic        dbg_havereset_o,
    input  logic        dbg_ackhavereset_i,
    input  logic        dbg_reg_req_i,
    input  logic        dbg_reg_we_i,
    input  logic [15:0] dbg_reg_regno_i,
    input  logic [31:0] dbg_reg_wdata_i,
    output logic [31:0] dbg_reg_rdata_o,
    output logic        dbg_reg_done_o,
    output logic        dbg_reg_error_o,

    // Status
    output logic sleep_o,
    output logic ecc_uncorrectable_o,

    // Lockstep, to the safety controller
    output logic                                lockstep_error_o,
    output logic [ams_lockstep_pkg::GROUPS-1:0] lockstep_groups_o,
    input  logic                                lockstep_clear_i,
    input  logic                                lockstep_test_i,
    output logic                                lockstep_test_fail_o
);

  import ams_pkg::*;

  // Resets
  logic sys_rst_n;
  logic hart_rst_n;
  logic hart_block;

  ams_reset_ctrl u_reset_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_rst_ni (core_rst_ni),
      .sys_rst_no  (sys_rst_n),
      .hart_rst_no (hart_rst_n),
      .hart_block_o(hart_block)
  );

  // Outputs of the main hart, and the same outputs behind the block as the
  // logic that keeps running sees them
  itcm_fetch_req_t                                core_fetch_req;
  tcm_req_t                                       core_itcm_data_req;
  tcm_req_t                                       core_dtcm_data_req;
  tcm_ecc_report_t                                core_itcm_fetch_even_ecc;
  tcm_ecc_report_t                                core_itcm_fetch_odd_ecc;
  tcm_ecc_report_t                                core_itcm_data_ecc;
  tcm_ecc_report_t                                core_dtcm_data_ecc;
  ams_master_pkg::periph_req_t                    core_master_req;
  logic                                           core_master_ack;
  logic                                           core_dbg_halted;
  logic                                           core_dbg_havereset;
  logic                                           core_dbg_reg_done;
  logic                                           core_dbg_reg_error;
  logic                        [31:0]             core_dbg_reg_rdata;
  logic                                           core_sleep;
  logic                                           core_ecc_uncorrectable;
  logic                                           core_slot_hold;
  logic                                           core_arb_slot_mode;
  logic                                           core_itcm_capture_clear;
  logic                                           core_dtcm_capture_clear;
  logic                        [ 1:0]             core_regfile_we;
  logic                        [ 1:0][REG_AW-1:0] core_regfile_waddr;
  logic                        [ 1:0][  XLEN-1:0] core_regfile_wdata;

  itcm_fetch_req_t                                fetch_req;
  tcm_req_t                                       itcm_data_req;
  tcm_req_t                                       dtcm_data_req;
  tcm_ecc_report_t                                itcm_fetch_even_ecc;
  tcm_ecc_report_t                                itcm_fetch_odd_ecc;
  tcm_ecc_report_t                                itcm_data_ecc;
  tcm_ecc_report_t                                dtcm_data_ecc;
  ams_master_pkg::periph_req_t                    master_req;
  logic                                           master_ack;
  logic                                           dbg_halted;
  logic                                           ecc_uncorrectable;
  logic                                           slot_hold;
  logic                                           arb_slot_mode;
  logic                                           itcm_capture_clear;
  logic                                           dtcm_capture_clear;
  logic                        [ 1:0]             regfile_we;
  logic                        [ 1:0][REG_AW-1:0] regfile_waddr;
  logic                        [ 1:0][  XLEN-1:0] regfile_wdata;

  // Slot counter
  logic                        [ 3:0]             slot_count;
  logic                                           slot_now;
  logic                                           itcm_slave_write_pending;
  logic                                           itcm_slave_write_done;

  ams_slot_counter u_slot_counter (
      .clk_i               (clk_i),
      .rst_ni              (sys_rst_n),
      .slot_mode_i         (arb_slot_mode),
      .itcm_write_pending_i(itcm_slave_write_pending),
      .hold_i              (slot_hold),
      .count_o             (slot_count),
      .slot_o              (slot_now)
  );

  // TCMs
  logic                              itcm_fetch_gnt;
  logic                              itcm_data_gnt;
  tcm_req_t                          itcm_slave_req;
  logic                              itcm_slave_gnt;
  logic             [TCM_WORD_W-1:0] itcm_even_rdata;
  logic             [TCM_WORD_W-1:0] itcm_odd_rdata;
  tcm_req_t                          itcm_snoop;
  tcm_ecc_report_t                   itcm_slave_ecc;
  tcm_ecc_capture_t                  itcm_capture;
  logic                              itcm_corrected;
  logic                              itcm_init_done;

  logic                              dtcm_data_gnt;
  tcm_req_t                          dtcm_slave_req;
  logic                              dtcm_slave_gnt;
  logic             [TCM_WORD_W-1:0] dtcm_rdata;
  tcm_req_t                          dtcm_snoop;
  tcm_ecc_report_t                   dtcm_slave_ecc;
  tcm_ecc_capture_t                  dtcm_capture;
  logic                              dtcm_corrected;
  logic                              dtcm_init_done;

  ams_itcm u_itcm (
      .clk_i           (clk_i),
      .rst_ni          (sys_rst_n),
      .hart_block_i    (hart_block),
      .init_done_o     (itcm_init_done),
      .slot_i          (slot_now),
      .fetch_req_i     (core_fetch_req),
      .fetch_gnt_o     (itcm_fetch_gnt),
      .data_req_i      (core_itcm_data_req),
      .data_gnt_o      (itcm_data_gnt),
      .slave_req_i     (itcm_slave_req),
      .slave_gnt_o     (itcm_slave_gnt),
      .even_rdata_o    (itcm_even_rdata),
      .odd_rdata_o     (itcm_odd_rdata),
      .snoop_o         (itcm_snoop),
      .fetch_even_ecc_i(itcm_fetch_even_ecc),
      .fetch_odd_ecc_i (itcm_fetch_odd_ecc),
      .data_ecc_i      (itcm_data_ecc),
      .slave_ecc_i     (itcm_slave_ecc),
      .capture_o       (itcm_capture),
      .capture_clear_i (itcm_capture_clear),
      .corrected_o     (itcm_corrected)
  );

  ams_dtcm u_dtcm (
      .clk_i          (clk_i),
      .rst_ni         (sys_rst_n),
      .hart_block_i   (hart_block),
      .init_done_o    (dtcm_init_done),
      .slot_i         (slot_now),
      .data_req_i     (core_dtcm_data_req),
      .data_gnt_o     (dtcm_data_gnt),
      .slave_req_i    (dtcm_slave_req),
      .slave_gnt_o    (dtcm_slave_gnt),
      .rdata_o        (dtcm_rdata),
      .snoop_o        (dtcm_snoop),
      .data_ecc_i     (dtcm_data_ecc),
      .slave_ecc_i    (dtcm_slave_ecc),
      .capture_o      (dtcm_capture),
      .capture_clear_i(dtcm_capture_clear),
      .corrected_o    (dtcm_corrected)
  );

  // TCM slave port
  logic slave_tcm_ready;

  // The slave port needs only the initializers: it must load firmware while the hart is in reset
  assign slave_tcm_ready = itcm_init_done && dtcm_init_done;

  ams_axi_slave #(
      .ID_W(S_AXI_ID_W)
  ) u_slave (
      .clk_i               (clk_i),
      .rst_ni              (sys_rst_n),
      .tcm_ready_i         (slave_tcm_ready),
      .s_axi_awvalid_i     (s_axi_awvalid_i),
      .s_axi_awready_o     (s_axi_awready_o),
      .s_axi_awid_i        (s_axi_awid_i),
      .s_axi_awaddr_i      (s_axi_awaddr_i),
      .s_axi_awlen_i       (s_axi_awlen_i),
      .s_axi_awsize_i      (s_axi_awsize_i),
      .s_axi_awburst_i     (s_axi_awburst_i),
      .s_axi_awlock_i      (s_axi_awlock_i),
      .s_axi_awcache_i     (s_axi_awcache_i),
      .s_axi_awprot_i      (s_axi_awprot_i),
      .s_axi_wvalid_i      (s_axi_wvalid_i),
      .s_axi_wready_o      (s_axi_wready_o),
      .s_axi_wdata_i       (s_axi_wdata_i),
      .s_axi_wstrb_i       (s_axi_wstrb_i),
      .s_axi_wlast_i       (s_axi_wlast_i),
      .s_axi_bvalid_o      (s_axi_bvalid_o),
      .s_axi_bready_i      (s_axi_bready_i),
      .s_axi_bid_o         (s_axi_bid_o),
      .s_axi_bresp_o       (s_axi_bresp_o),
      .s_axi_arvalid_i     (s_axi_arvalid_i),
      .s_axi_arready_o     (s_axi_arready_o),
      .s_axi_arid_i        (s_axi_arid_i),
      .s_axi_araddr_i      (s_axi_araddr_i),
      .s_axi_arlen_i       (s_axi_arlen_i),
      .s_axi_arsize_i      (s_axi_arsize_i),
      .s_axi_arburst_i     (s_axi_arburst_i),
      .s_axi_arlock_i      (s_axi_arlock_i),
      .s_axi_arcache_i     (s_axi_arcache_i),
      .s_axi_arprot_i      (s_axi_arprot_i),
      .s_axi_rvalid_o      (s_axi_rvalid_o),
      .s_axi_rready_i      (s_axi_rready_i),
      .s_axi_rid_o         (s_axi_rid_o),
      .s_axi_rdata_o       (s_axi_rdata_o),
      .s_axi_rresp_o       (s_axi_rresp_o),
      .s_axi_rlast_o       (s_axi_rlast_o),
      .itcm_req_o          (itcm_slave_req),
      .itcm_gnt_i          (itcm_slave_gnt),
      .itcm_even_rdata_i   (itcm_even_rdata),
      .itcm_odd_rdata_i    (itcm_odd_rdata),
      .itcm_snoop_i        (itcm_snoop),
      .itcm_ecc_o          (itcm_slave_ecc),
      .slot_i              (slot_now),
      .itcm_write_pending_o(itcm_slave_write_pending),
      .itcm_write_done_o   (itcm_slave_write_done),
      .dtcm_req_o          (dtcm_slave_req),
      .dtcm_gnt_i          (dtcm_slave_gnt),
      .dtcm_rdata_i        (dtcm_rdata),
      .dtcm_snoop_i        (dtcm_snoop),
      .dtcm_ecc_o          (dtcm_slave_ecc)
  );

  // Interrupt synchronizers, on the hart reset so that they sample nothing
  // while the hart is held in reset
  logic [NUM_IRQ-1:0] irq_sync;
  logic [NUM_IRQ-1:0] irq;

  ams_sync #(
      .WIDTH(NUM_IRQ)
  ) u_irq_sync (
      .clk_i  (clk_i),
      .rst_ni (hart_rst_n),
      .async_i(irq_i),
      .sync_o (irq_sync)
  );

  // Hart
  logic                              tcm_ready;
  logic                              slot_used;
  logic                        [1:0] ecc_corrected_count;
  commit_trace_t                     commit_trace;
  ams_master_pkg::periph_rsp_t       master_core_rsp;

  assign tcm_ready           = itcm_init_done && dtcm_init_done && !hart_block;
  assign ecc_corrected_count = 2'(itcm_corrected) + 2'(dtcm_corrected);

  // A slot counts as used when the slave port was granted either TCM in it
  assign slot_used           = slot_now && (itcm_slave_gnt || dtcm_slave_gnt);

  // Every hart input passes through main_in, which the checker hart sees
  // delayed, so no input can reach one hart without the other
  ams_lockstep_pkg::core_in_t  main_in;
  ams_lockstep_pkg::core_out_t main_out;

  assign main_in.tcm_ready        = tcm_ready;
  assign main_in.freeze           = slot_now;
  assign main_in.boot_addr        = boot_addr_i;
  assign main_in.hart_id          = hart_id_i;
  assign main_in.irq              = ams_lockstep_pkg::NUM_IRQ_MAX'(irq);
  assign main_in.itcm_fetch_gnt   = itcm_fetch_gnt;
  assign main_in.itcm_data_gnt    = itcm_data_gnt;
  assign main_in.itcm_even_rdata  = itcm_even_rdata;
  assign main_in.itcm_odd_rdata   = itcm_odd_rdata;
  assign main_in.itcm_snoop       = itcm_snoop;
  assign main_in.dtcm_data_gnt    = dtcm_data_gnt;
  assign main_in.dtcm_rdata       = dtcm_rdata;
  assign main_in.dtcm_snoop       = dtcm_snoop;
  assign main_in.slot_count       = slot_count;
  assign main_in.itcm_capture     = itcm_capture;
  assign main_in.dtcm_capture     = dtcm_capture;
  assign main_in.ecc_corrected    = ecc_corrected_count;
  assign main_in.slot_used        = slot_used;
  assign main_in.itcm_slave_write = itcm_slave_write_done;
  assign main_in.dbg_halt_req     = dbg_halt_req_i;
  assign main_in.dbg_resume_req   = dbg_resume_req_i;
  assign main_in.dbg_ackhavereset = dbg_ackhavereset_i;
  assign main_in.dbg_reg_req      = dbg_reg_req_i;
  assign main_in.dbg_reg_we       = dbg_reg_we_i;
  assign main_in.dbg_reg_regno    = dbg_reg_regno_i;
  assign main_in.dbg_reg_wdata    = dbg_reg_wdata_i;
  assign main_in.periph_rsp       = master_core_rsp;

  ams_core #(
      .BTIC_ENTRIES     (BTIC_ENTRIES),
      .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .NUM_IRQ          (NUM_IRQ)
  ) u_core (
      .clk_i                (clk_i),
      .rst_ni               (hart_rst_n),
      .tcm_ready_i          (main_in.tcm_ready),
      .freeze_i             (main_in.freeze),
      .boot_addr_i          (main_in.boot_addr),
      .hart_id_i            (main_in.hart_id),
      .irq_i                (main_in.irq[NUM_IRQ-1:0]),
      .itcm_fetch_req_o     (core_fetch_req),
      .itcm_fetch_gnt_i     (main_in.itcm_fetch_gnt),
      .itcm_data_req_o      (core_itcm_data_req),
      .itcm_data_gnt_i      (main_in.itcm_data_gnt),
      .itcm_even_rdata_i    (main_in.itcm_even_rdata),
      .itcm_odd_rdata_i     (main_in.itcm_odd_rdata),
      .itcm_snoop_i         (main_in.itcm_snoop),
      .itcm_fetch_even_ecc_o(core_itcm_fetch_even_ecc),
      .itcm_fetch_odd_ecc_o (core_itcm_fetch_odd_ecc),
      .itcm_data_ecc_o      (core_itcm_data_ecc),
      .dtcm_data_req_o      (core_dtcm_data_req),
      .dtcm_data_gnt_i      (main_in.dtcm_data_gnt),
      .dtcm_rdata_i         (main_in.dtcm_rdata),
      .dtcm_snoop_i         (main_in.dtcm_snoop),
      .dtcm_data_ecc_o      (core_dtcm_data_ecc),
      .arb_slot_mode_o      (core_arb_slot_mode),
      .slot_count_i         (main_in.slot_count),
      .itcm_capture_i       (main_in.itcm_capture),
      .dtcm_capture_i       (main_in.dtcm_capture),
      .itcm_capture_clear_o (core_itcm_capture_clear),
      .dtcm_capture_clear_o (core_dtcm_capture_clear),
      .ecc_corrected_i      (main_in.ecc_corrected),
      .slot_used_i          (main_in.slot_used),
      .itcm_slave_write_i   (main_in.itcm_slave_write),
      .slot_hold_o          (core_slot_hold),
      .dbg_halt_req_i       (main_in.dbg_halt_req),
      .dbg_resume_req_i     (main_in.dbg_resume_req),
      .dbg_halted_o         (core_dbg_halted),
      .dbg_havereset_o      (core_dbg_havereset),
      .dbg_ackhavereset_i   (main_in.dbg_ackhavereset),
      .dbg_reg_req_i        (main_in.dbg_reg_req),
      .dbg_reg_we_i         (main_in.dbg_reg_we),
      .dbg_reg_regno_i      (main_in.dbg_reg_regno),
      .dbg_reg_wdata_i      (main_in.dbg_reg_wdata),
      .dbg_reg_rdata_o      (core_dbg_reg_rdata),
      .dbg_reg_done_o       (core_dbg_reg_done),
      .dbg_reg_error_o      (core_dbg_reg_error),
      .periph_req_o         (core_master_req),
      .periph_rsp_i         (main_in.periph_rsp),
      .periph_ack_o         (core_master_ack),
      .sleep_o              (core_sleep),
      .ecc_uncorrectable_o  (core_ecc_uncorrectable),
      .commit_trace_o       (commit_trace),
      .regfile_we_o         (core_regfile_we),
      .regfile_waddr_o      (core_regfile_waddr),
      .regfile_wdata_o      (core_regfile_wdata)
  );

  // Every output of the main hart into logic that keeps running passes the
  // block, the compare included. The TCMs alone take their requests straight
  // from the hart, because their arbiters block them themselves.
  ams_hart_isolate #(
      .NUM_IRQ(NUM_IRQ)
  ) u_main_isolate (
      .hart_block_i(hart_block),
      .hart_fetch_req_i(core_fetch_req),
      .hart_itcm_data_req_i(core_itcm_data_req),
      .hart_dtcm_data_req_i(core_dtcm_data_req),
      .hart_itcm_fetch_even_ecc_i(core_itcm_fetch_even_ecc),
      .hart_itcm_fetch_odd_ecc_i(core_itcm_fetch_odd_ecc),
      .hart_itcm_data_ecc_i(core_itcm_data_ecc),
      .hart_dtcm_data_ecc_i(core_dtcm_data_ecc),
      .hart_periph_req_i(core_master_req),
      .hart_periph_ack_i(core_master_ack),
      .hart_dbg_halted_i(core_dbg_halted),
      .hart_dbg_havereset_i(core_dbg_havereset),
      .hart_dbg_reg_done_i(core_dbg_reg_done),
      .hart_dbg_reg_error_i(core_dbg_reg_error),
      .hart_dbg_reg_rdata_i(core_dbg_reg_rdata),
      .hart_sleep_i(core_sleep),
      .hart_ecc_uncorrectable_i(core_ecc_uncorrectable),
      .hart_slot_hold_i(core_slot_hold),
      .hart_arb_slot_mode_i(core_arb_slot_mode),
      .hart_itcm_capture_clear_i(core_itcm_capture_clear),
      .hart_dtcm_capture_clear_i(core_dtcm_capture_clear),
      .hart_regfile_we_i(core_regfile_we),
      .hart_regfile_waddr_i(core_regfile_waddr),
      .hart_regfile_wdata_i(core_regfile_wdata),
      .hart_irq_i(irq_sync),
      .fetch_req_o(fetch_req),
      .itcm_data_req_o(itcm_data_req),
      .dtcm_data_req_o(dtcm_data_req),
      .itcm_fetch_even_ecc_o(itcm_fetch_even_ecc),
      .itcm_fetch_odd_ecc_o(itcm_fetch_odd_ecc),
      .itcm_data_ecc_o(itcm_data_ecc),
      .dtcm_data_ecc_o(dtcm_data_ecc),
      .periph_req_o(master_req),
      .periph_ack_o(master_ack),
      .dbg_halted_o(dbg_halted),
      .dbg_havereset_o(dbg_havereset_o),
      .dbg_reg_done_o(dbg_reg_done_o),
      .dbg_reg_error_o(dbg_reg_error_o),
      .dbg_reg_rdata_o(dbg_reg_rdata_o),
      .sleep_o(sleep_o),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .slot_hold_o(slot_hold),
      .arb_slot_mode_o(arb_slot_mode),
      .itcm_capture_clear_o(itcm_capture_clear),
      .dtcm_capture_clear_o(dtcm_capture_clear),
      .regfile_we_o(regfile_we),
      .regfile_waddr_o(regfile_waddr),
      .regfile_wdata_o(regfile_wdata),
      .irq_o(irq)
  );

  // Compared outputs of the main hart
  assign main_out.fetch.req = fetch_req;
  assign main_out.itcm_data.req = itcm_data_req;
  assign main_out.dtcm_data.req = dtcm_data_req;
  assign main_out.ecc.itcm_fetch_even = itcm_fetch_even_ecc;
  assign main_out.ecc.itcm_fetch_odd = itcm_fetch_odd_ecc;
  assign main_out.ecc.itcm_data = itcm_data_ecc;
  assign main_out.ecc.dtcm_data = dtcm_data_ecc;
  assign main_out.periph.req = master_req;
  assign main_out.periph.ack = master_ack;
  assign main_out.debug.halted = dbg_halted;
  assign main_out.debug.havereset = dbg_havereset_o;
  assign main_out.debug.reg_done = dbg_reg_done_o;
  assign main_out.debug.reg_error = dbg_reg_error_o;
  assign main_out.debug.reg_rdata = dbg_reg_rdata_o;
  assign main_out.status.sleep = sleep_o;
  assign main_out.status.ecc_uncorrectable = ecc_uncorrectable;
  assign main_out.status.slot_hold = slot_hold;
  assign main_out.status.arb_slot_mode = arb_slot_mode;
  assign main_out.status.itcm_capture_clear = itcm_capture_clear;
  assign main_out.status.dtcm_capture_clear = dtcm_capture_clear;
  assign main_out.regfile.we = regfile_we;
  assign main_out.regfile.waddr = regfile_waddr;
  assign main_out.regfile.wdata = regfile_wdata;

  // Checker hart and compare
  if (LOCKSTEP) begin : gen_lockstep
    logic                        checker_rst_n;
    ams_lockstep_pkg::core_in_t  checker_in;
    ams_lockstep_pkg::core_out_t checker_out;

    ams_lockstep u_lockstep (
        .clk_i         (clk_i),
        .rst_ni        (sys_rst_n),
        .hart_rst_ni   (hart_rst_n),
        .hart_block_i  (hart_block),
        .checker_rst_no(checker_rst_n),
        .main_in_i     (main_in),
        .checker_in_o  (checker_in),
        .main_out_i    (main_out),
        .checker_out_i (checker_out),
        .clear_i       (lockstep_clear_i),
        .test_i        (lockstep_test_i),
        .error_o       (lockstep_error_o),
        .groups_o      (lockstep_groups_o),
        .test_fail_o   (lockstep_test_fail_o)
    );

    // The checker hart drives nothing but the compare, and its commit trace
    // stays open because the compare uses the register-file ports instead
    ams_core #(
        .BTIC_ENTRIES     (BTIC_ENTRIES),
        .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
        .NUM_IRQ          (NUM_IRQ)
    ) u_checker_core (
        .clk_i                (clk_i),
        .rst_ni               (checker_rst_n),
        .tcm_ready_i          (checker_in.tcm_ready),
        .freeze_i             (checker_in.freeze),
        .boot_addr_i          (checker_in.boot_addr),
        .hart_id_i            (checker_in.hart_id),
        .irq_i                (checker_in.irq[NUM_IRQ-1:0]),
        .itcm_fetch_req_o     (checker_out.fetch.req),
        .itcm_fetch_gnt_i     (checker_in.itcm_fetch_gnt),
        .itcm_data_req_o      (checker_out.itcm_data.req),
        .itcm_data_gnt_i      (checker_in.itcm_data_gnt),
        .itcm_even_rdata_i    (checker_in.itcm_even_rdata),
        .itcm_odd_rdata_i     (checker_in.itcm_odd_rdata),
        .itcm_snoop_i         (checker_in.itcm_snoop),
        .itcm_fetch_even_ecc_o(checker_out.ecc.itcm_fetch_even),
        .itcm_fetch_odd_ecc_o (checker_out.ecc.itcm_fetch_odd),
        .itcm_data_ecc_o      (checker_out.ecc.itcm_data),
        .dtcm_data_req_o      (checker_out.dtcm_data.req),
        .dtcm_data_gnt_i      (checker_in.dtcm_data_gnt),
        .dtcm_rdata_i         (checker_in.dtcm_rdata),
        .dtcm_snoop_i         (checker_in.dtcm_snoop),
        .dtcm_data_ecc_o      (checker_out.ecc.dtcm_data),
        .arb_slot_mode_o      (checker_out.status.arb_slot_mode),
        .slot_count_i         (checker_in.slot_count),
        .itcm_capture_i       (checker_in.itcm_capture),
        .dtcm_capture_i       (checker_in.dtcm_capture),
        .itcm_capture_clear_o (checker_out.status.itcm_capture_clear),
        .dtcm_capture_clear_o (checker_out.status.dtcm_capture_clear),
        .ecc_corrected_i      (checker_in.ecc_corrected),
        .slot_used_i          (checker_in.slot_used),
        .itcm_slave_write_i   (checker_in.itcm_slave_write),
        .slot_hold_o          (checker_out.status.slot_hold),
        .dbg_halt_req_i       (checker_in.dbg_halt_req),
        .dbg_resume_req_i     (checker_in.dbg_resume_req),
        .dbg_halted_o         (checker_out.debug.halted),
        .dbg_havereset_o      (checker_out.debug.havereset),
        .dbg_ackhavereset_i   (checker_in.dbg_ackhavereset),
        .dbg_reg_req_i        (checker_in.dbg_reg_req),
        .dbg_reg_we_i         (checker_in.dbg_reg_we),
        .dbg_reg_regno_i      (checker_in.dbg_reg_regno),
        .dbg_reg_wdata_i      (checker_in.dbg_reg_wdata),
        .dbg_reg_rdata_o      (checker_out.debug.reg_rdata),
        .dbg_reg_done_o       (checker_out.debug.reg_done),
        .dbg_reg_error_o      (checker_out.debug.reg_error),
        .periph_req_o         (checker_out.periph.req),
        .periph_rsp_i         (checker_in.periph_rsp),
        .periph_ack_o         (checker_out.periph.ack),
        .sleep_o              (checker_out.status.sleep),
        .ecc_uncorrectable_o  (checker_out.status.ecc_uncorrectable),
        /* verilator lint_off PINCONNECTEMPTY */
        .commit_trace_o       (),
        /* verilator lint_on PINCONNECTEMPTY */
        .regfile_we_o         (checker_out.regfile.we),
        .regfile_waddr_o      (checker_out.regfile.waddr),
        .regfile_wdata_o      (checker_out.regfile.wdata)
    );
  end else begin : gen_no_lockstep
    // Without a checker the self-test must fail, so the request comes back
    // one cycle later as a failure
    logic test_fail_q;

    always_ff @(posedge clk_i or negedge sys_rst_n) begin
      if (!sys_rst_n) begin
        test_fail_q <= 1'b0;
      end else begin
        test_fail_q <= lockstep_test_i;
      end
    end

    assign lockstep_error_o     = 1'b0;
    assign lockstep_groups_o    = '0;
    assign lockstep_test_fail_o = test_fail_q;
  end

  // Peripheral bus master, on the system reset so that a transfer in flight
  // completes across a hart reset
  ams_axi_master u_master (
      .clk_i          (clk_i),
      .rst_ni         (sys_rst_n),
      .hart_block_i   (hart_block),
      .req_i          (master_req),
      .rsp_o          (master_core_rsp),
      .ack_i          (master_ack),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  // Debug status
  assign dbg_halted_o  = dbg_halted;
  assign dbg_running_o = hart_rst_n && !hart_block && !dbg_halted;

  // Status pulse from a flop, so the output carries no path from the pipeline
  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      ecc_uncorrectable_o <= 1'b0;
    end else begin
      ecc_uncorrectable_o <= ecc_uncorrectable;
    end
  end

endmodule
