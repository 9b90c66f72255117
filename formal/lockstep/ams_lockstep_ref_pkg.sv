// Compare rules of the lockstep unit, written from the interface page
package ams_lockstep_ref_pkg;

  import ams_pkg::*;
  import ams_master_pkg::*;
  import ams_lockstep_pkg::*;

  // Group widths, in the bit order of groups_o
  localparam int unsigned FETCH_W = $bits(group_fetch_t);
  localparam int unsigned TCM_W = $bits(group_tcm_t);
  localparam int unsigned ECC_W = $bits(group_ecc_t);
  localparam int unsigned PERIPH_W = $bits(group_periph_t);
  localparam int unsigned DEBUG_W = $bits(group_debug_t);
  localparam int unsigned STATUS_W = $bits(group_status_t);
  localparam int unsigned REGFILE_W = $bits(group_regfile_t);

  localparam int unsigned WALK_MAX = ECC_W;
  localparam int unsigned POS_W = $clog2(WALK_MAX);

  typedef logic [GROUPS-1:0][POS_W-1:0] walk_pos_t;

  function automatic int unsigned walk_width(int unsigned group);
    case (group)
      GROUP_FETCH: return FETCH_W;
      GROUP_ITCM_DATA: return TCM_W;
      GROUP_DTCM_DATA: return TCM_W;
      GROUP_ECC: return ECC_W;
      GROUP_PERIPH: return PERIPH_W;
      GROUP_DEBUG: return DEBUG_W;
      GROUP_STATUS: return STATUS_W;
      default: return REGFILE_W;
    endcase
  endfunction

  // Valid condition of one ECC report
  function automatic tcm_ecc_report_t report_bits(tcm_ecc_report_t report);
    tcm_ecc_report_t bits;
    bits = report.valid ? '1 : '0;
    bits.valid = 1'b1;
    return bits;
  endfunction

  // Valid condition of a one-word TCM request
  function automatic tcm_req_t tcm_bits(tcm_req_t req);
    tcm_req_t bits;
    bits.req   = 1'b1;
    bits.we    = 1'b1;
    bits.addr  = req.req ? '1 : '0;
    bits.wdata = (req.req && req.we) ? '1 : '0;
    return bits;
  endfunction

  // Bits that take part in the compare, chosen by the main hart's output
  function automatic core_out_t compared_bits(core_out_t main);
    core_out_t bits;
    bits                     = '0;

    bits.fetch.req.req       = 1'b1;
    bits.fetch.req.even_en   = 1'b1;
    bits.fetch.req.odd_en    = 1'b1;
    bits.fetch.req.even_addr = (main.fetch.req.req && main.fetch.req.even_en) ? '1 : '0;
    bits.fetch.req.odd_addr  = (main.fetch.req.req && main.fetch.req.odd_en) ? '1 : '0;

    bits.itcm_data.req       = tcm_bits(main.itcm_data.req);
    bits.dtcm_data.req       = tcm_bits(main.dtcm_data.req);

    bits.ecc.itcm_fetch_even = report_bits(main.ecc.itcm_fetch_even);
    bits.ecc.itcm_fetch_odd  = report_bits(main.ecc.itcm_fetch_odd);
    bits.ecc.itcm_data       = report_bits(main.ecc.itcm_data);
    bits.ecc.dtcm_data       = report_bits(main.ecc.dtcm_data);

    bits.periph.ack          = 1'b1;
    bits.periph.req.valid    = 1'b1;
    if (main.periph.req.valid) begin
      bits.periph.req       = '1;
      bits.periph.req.wdata = main.periph.req.write ? '1 : '0;
    end

    bits.debug.halted    = 1'b1;
    bits.debug.havereset = 1'b1;
    bits.debug.reg_done  = 1'b1;
    bits.debug.reg_error = 1'b1;
    bits.debug.reg_rdata = main.debug.reg_done ? '1 : '0;

    bits.status = '1;

    bits.regfile.we = '1;
    for (int unsigned port = 0; port < 2; port++) begin
      bits.regfile.waddr[port] = main.regfile.we[port] ? '1 : '0;
      bits.regfile.wdata[port] = main.regfile.we[port] ? '1 : '0;
    end
    return bits;
  endfunction

  // Outputs of a blocked hart: every bit low but havereset
  function automatic core_out_t blocked_outputs();
    core_out_t bits;
    bits = '0;
    bits.debug.havereset = 1'b1;
    return bits;
  endfunction

  // Self-test inversion: bit pos[g] of every group g
  function automatic core_out_t walk_bits(walk_pos_t pos);
    core_out_t bits;
    bits.fetch     = group_fetch_t'(FETCH_W'(1) << pos[GROUP_FETCH]);
    bits.itcm_data = group_tcm_t'(TCM_W'(1) << pos[GROUP_ITCM_DATA]);
    bits.dtcm_data = group_tcm_t'(TCM_W'(1) << pos[GROUP_DTCM_DATA]);
    bits.ecc       = group_ecc_t'(ECC_W'(1) << pos[GROUP_ECC]);
    bits.periph    = group_periph_t'(PERIPH_W'(1) << pos[GROUP_PERIPH]);
    bits.debug     = group_debug_t'(DEBUG_W'(1) << pos[GROUP_DEBUG]);
    bits.status    = group_status_t'(STATUS_W'(1) << pos[GROUP_STATUS]);
    bits.regfile   = group_regfile_t'(REGFILE_W'(1) << pos[GROUP_REGFILE]);
    return bits;
  endfunction

  // One bit per group: any bit of the group set
  function automatic logic [GROUPS-1:0] group_any(core_out_t bits);
    logic [GROUPS-1:0] any;
    any[GROUP_FETCH]     = |bits.fetch;
    any[GROUP_ITCM_DATA] = |bits.itcm_data;
    any[GROUP_DTCM_DATA] = |bits.dtcm_data;
    any[GROUP_ECC]       = |bits.ecc;
    any[GROUP_PERIPH]    = |bits.periph;
    any[GROUP_DEBUG]     = |bits.debug;
    any[GROUP_STATUS]    = |bits.status;
    any[GROUP_REGFILE]   = |bits.regfile;
    return any;
  endfunction

  // Every always-compared bit and the lowest two bits of every group, the
  // bits that a narrowed proof leaves free
  function automatic core_out_t narrow_bits();
    core_out_t bits;
    walk_pos_t pos;
    bits = compared_bits('0);
    pos  = '0;
    bits |= walk_bits(pos);
    pos = {GROUPS{POS_W'(1)}};
    bits |= walk_bits(pos);
    return bits;
  endfunction

endpackage
