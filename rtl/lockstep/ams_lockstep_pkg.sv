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

  localparam int unsigned CORE_OUT_W = $bits(core_out_t);

  function automatic int unsigned group_width(group_e group);
    case (group)
      GROUP_FETCH:     return $bits(group_fetch_t);
      GROUP_ITCM_DATA: return $bits(group_tcm_t);
      GROUP_DTCM_DATA: return $bits(group_tcm_t);
      GROUP_ECC:       return $bits(group_ecc_t);
      GROUP_PERIPH:    return $bits(group_periph_t);
      GROUP_DEBUG:     return $bits(group_debug_t);
      GROUP_STATUS:    return $bits(group_status_t);
      default:         return $bits(group_regfile_t);
    endcase
  endfunction

  // Lowest bit of a group in core_out_t
  function automatic int unsigned group_offset(int unsigned group);
    int unsigned offset;
    offset = 0;
    for (int unsigned lower = 0; lower < group; lower++) offset += group_width(group_e'(lower));
    return offset;
  endfunction

  // One ECC report: valid always, the rest with it
  function automatic tcm_ecc_report_t ecc_report_mask(logic valid);
    tcm_ecc_report_t mask;
    mask       = valid ? '1 : '0;
    mask.valid = 1'b1;
    return mask;
  endfunction

  // Bits of one side that take part in a compare, from the main hart's
  // registered valids. Payloads without their valid are undefined.
  // The status group has no valid, so its bits of main_out go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic core_out_t compare_mask(core_out_t main_out);
    core_out_t mask;
    mask                   = '0;

    // Fetch
    mask.fetch.req.req     = 1'b1;
    mask.fetch.req.even_en = 1'b1;
    mask.fetch.req.odd_en  = 1'b1;
    if (main_out.fetch.req.req && main_out.fetch.req.even_en) mask.fetch.req.even_addr = '1;
    if (main_out.fetch.req.req && main_out.fetch.req.odd_en) mask.fetch.req.odd_addr = '1;

    // ITCM and DTCM data
    mask.itcm_data.req.req = 1'b1;
    mask.itcm_data.req.we  = 1'b1;
    if (main_out.itcm_data.req.req) mask.itcm_data.req.addr = '1;
    if (main_out.itcm_data.req.req && main_out.itcm_data.req.we) mask.itcm_data.req.wdata = '1;
    mask.dtcm_data.req.req = 1'b1;
    mask.dtcm_data.req.we  = 1'b1;
    if (main_out.dtcm_data.req.req) mask.dtcm_data.req.addr = '1;
    if (main_out.dtcm_data.req.req && main_out.dtcm_data.req.we) mask.dtcm_data.req.wdata = '1;

    // ECC reports
    mask.ecc.itcm_fetch_even = ecc_report_mask(main_out.ecc.itcm_fetch_even.valid);
    mask.ecc.itcm_fetch_odd  = ecc_report_mask(main_out.ecc.itcm_fetch_odd.valid);
    mask.ecc.itcm_data       = ecc_report_mask(main_out.ecc.itcm_data.valid);
    mask.ecc.dtcm_data       = ecc_report_mask(main_out.ecc.dtcm_data.valid);

    // Peripheral
    mask.periph.req.valid    = 1'b1;
    mask.periph.ack          = 1'b1;
    if (main_out.periph.req.valid) begin
      mask.periph.req.write  = 1'b1;
      mask.periph.req.addr   = '1;
      mask.periph.req.size   = mem_size_e'('1);
      mask.periph.req.wstrb  = '1;
      mask.periph.req.priv_m = 1'b1;
      if (main_out.periph.req.write) mask.periph.req.wdata = '1;
    end

    // Debug
    mask.debug.halted    = 1'b1;
    mask.debug.havereset = 1'b1;
    mask.debug.reg_done  = 1'b1;
    mask.debug.reg_error = 1'b1;
    if (main_out.debug.reg_done) mask.debug.reg_rdata = '1;

    // Status
    mask.status = '1;

    // Register file write ports
    mask.regfile.we = '1;
    for (int port = 0; port < 2; port++) begin
      if (main_out.regfile.we[port]) begin
        mask.regfile.waddr[port] = '1;
        mask.regfile.wdata[port] = '1;
      end
    end

    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A blocked hart's compared outputs: nothing valid, havereset set
  function automatic core_out_t blocked_out();
    core_out_t out;
    out                 = '0;
    out.debug.havereset = 1'b1;
    return out;
  endfunction

endpackage
