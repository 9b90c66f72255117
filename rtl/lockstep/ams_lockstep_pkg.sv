// Types shared by the two harts, the delay lines and the compare
package ams_lockstep_pkg;

  import ams_pkg::*;
  import ams_master_pkg::*;

  localparam int unsigned NUM_IRQ_MAX = 64;

  // Compare groups, one flag each
  localparam int unsigned GROUPS = 8;

  typedef enum logic [2:0] {
    GROUP_FETCH     = 3'd0,
    GROUP_ITCM_DATA = 3'd1,
    GROUP_DTCM_DATA = 3'd2,
    GROUP_ECC       = 3'd3,
    GROUP_PERIPH    = 3'd4,
    GROUP_DEBUG     = 3'd5,
    GROUP_STATUS    = 3'd6,
    GROUP_REGFILE   = 3'd7
  } group_e;

  // Every input of ams_core but its clock and reset. Interrupt lines above
  // NUM_IRQ are tied low.
  typedef struct packed {
    logic                   tcm_ready;
    logic                   freeze;
    logic [31:0]            boot_addr;
    logic [31:0]            hart_id;
    logic [NUM_IRQ_MAX-1:0] irq;
    logic                   itcm_fetch_gnt;
    logic                   itcm_data_gnt;
    logic [TCM_WORD_W-1:0]  itcm_even_rdata;
    logic [TCM_WORD_W-1:0]  itcm_odd_rdata;
    tcm_req_t               itcm_snoop;
    logic                   dtcm_data_gnt;
    logic [TCM_WORD_W-1:0]  dtcm_rdata;
    tcm_req_t               dtcm_snoop;
    logic [3:0]             slot_count;
    tcm_ecc_capture_t       itcm_capture;
    tcm_ecc_capture_t       dtcm_capture;
    logic [1:0]             ecc_corrected;
    logic                   slot_used;
    logic                   itcm_slave_write;
    logic                   dbg_halt_req;
    logic                   dbg_resume_req;
    logic                   dbg_ackhavereset;
    logic                   dbg_reg_req;
    logic                   dbg_reg_we;
    logic [15:0]            dbg_reg_regno;
    logic [31:0]            dbg_reg_wdata;
    periph_rsp_t            periph_rsp;
  } core_in_t;

  // Compared outputs of ams_core, group by group
  typedef struct packed {itcm_fetch_req_t req;} group_fetch_t;

  typedef struct packed {tcm_req_t req;} group_tcm_t;

  typedef struct packed {
    tcm_ecc_report_t itcm_fetch_even;
    tcm_ecc_report_t itcm_fetch_odd;
    tcm_ecc_report_t itcm_data;
    tcm_ecc_report_t dtcm_data;
  } group_ecc_t;

  typedef struct packed {
    periph_req_t req;
    logic        ack;
  } group_periph_t;

  typedef struct packed {
    logic        halted;
    logic        havereset;
    logic        reg_done;
    logic        reg_error;
    logic [31:0] reg_rdata;
  } group_debug_t;

  typedef struct packed {
    logic sleep;
    logic ecc_uncorrectable;
    logic slot_hold;
    logic arb_slot_mode;
    logic itcm_capture_clear;
    logic dtcm_capture_clear;
  } group_status_t;

  typedef struct packed {
    logic [1:0]             we;
    logic [1:0][REG_AW-1:0] waddr;
    logic [1:0][XLEN-1:0]   wdata;
  } group_regfile_t;

  typedef struct packed {
    group_regfile_t regfile;
    group_status_t  status;
    group_debug_t   debug;
    group_periph_t  periph;
    group_ecc_t     ecc;
    group_tcm_t     dtcm_data;
    group_tcm_t     itcm_data;
    group_fetch_t   fetch;
  } core_out_t;

endpackage
