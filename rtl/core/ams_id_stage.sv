// ID stage of both fetch slots: decode, the exceptions found in ID and the
// register file reads. A breakpoint match or an instruction access fault
// replaces the decode, so the instruction issues alone and does nothing
// before it traps or enters debug mode in WB. A float op with the dynamic
// rounding mode is illegal here when frm holds a reserved mode. Issue holds
// such an op while a write of frm is in flight, so frm is the value that
// every older instruction has written by the time it issues.
module ams_id_stage
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
#(
    localparam int unsigned NUM_READ = 2 * ISSUE_WIDTH + 1,
    localparam int unsigned RS3_PORT = 2 * ISSUE_WIDTH
) (
    input  fetch_instr_t [ISSUE_WIDTH-1:0]             fetch_instr_i,
    input  logic         [ISSUE_WIDTH-1:0]             issue_i,
    input  logic         [ISSUE_WIDTH-1:0]             bp_match_i,
    input  logic         [ISSUE_WIDTH-1:0]             bp_debug_i,
    input  logic                                       debug_gpr_read_i,
    input  logic         [     REG_AW-1:0]             debug_gpr_addr_i,
    input  logic         [      FRM_W-1:0]             frm_i,
    output logic         [   NUM_READ-1:0][REG_AW-1:0] regfile_raddr_o,
    input  logic         [   NUM_READ-1:0][      31:0] regfile_rdata_i,
    output decoded_t     [ISSUE_WIDTH-1:0]             decoded_o,
    output ex_entry_t    [ISSUE_WIDTH-1:0]             slot_o,
    output logic         [           31:0]             rs3_value_o,
    output logic         [ISSUE_WIDTH-1:0]             dynamic_rm_o,
    output logic         [ISSUE_WIDTH-1:0][      31:0] pc_o,
    output logic         [ISSUE_WIDTH-1:0]             btic_hit_o
);

  decoded_t [ISSUE_WIDTH-1:0] decoded_raw;
  logic     [ISSUE_WIDTH-1:0] frm_reserved;
  decoded_t [ISSUE_WIDTH-1:0] id_decoded;
  exc_t     [ISSUE_WIDTH-1:0] id_exc;

  for (genvar slot = 0; slot < ISSUE_WIDTH; slot++) begin : gen_decode
    ams_decoder u_decoder (
        .instr_i  (fetch_instr_i[slot].instr),
        .decoded_o(decoded_raw[slot])
    );

    // Dynamic rounding mode
    assign frm_reserved[slot] = is_float(
        decoded_raw[slot].cls
    ) && (decoded_raw[slot].fpu_rm == RM_DYN) && (frm_i > FRM_W'(RM_RMM));

    assign pc_o[slot] = fetch_instr_i[slot].pc;
    assign btic_hit_o[slot] = fetch_instr_i[slot].btic_hit;

    // The breakpoint match comes first
    always_comb begin
      id_decoded[slot] = decoded_raw[slot];
      id_exc[slot]     = '0;
      if (bp_match_i[slot]) begin
        id_decoded[slot] = '0;
        id_decoded[slot].cls = CLASS_ILLEGAL;
        id_decoded[slot].compressed = fetch_instr_i[slot].compressed;
        if (bp_debug_i[slot]) begin
          id_exc[slot] = '{
              valid: 1'b1,
              cause: 5'(DEBUG_CAUSE_TRIGGER),
              tval: 32'd0,
              ecc: 1'b0,
              debug: 1'b1
          };
        end else begin
          id_exc[slot] = '{
              valid: 1'b1,
              cause: EXC_BREAKPOINT,
              tval: fetch_instr_i[slot].pc,
              ecc: 1'b0,
              debug: 1'b0
          };
        end
      end else if (fetch_instr_i[slot].fault) begin
        id_decoded[slot] = '0;
        id_decoded[slot].cls = CLASS_ILLEGAL;
        id_decoded[slot].compressed = fetch_instr_i[slot].compressed;
        id_exc[slot] = '{
            valid: 1'b1,
            cause: EXC_INSTR_ACCESS,
            tval:
            fetch_instr_i[slot].fault_upper
            ?
            fetch_instr_i[slot].pc + 32'd2
            :
            fetch_instr_i[slot].pc,
            ecc: fetch_instr_i[slot].fault_ecc,
            debug: 1'b0
        };
      end else if ((decoded_raw[slot].cls == CLASS_ILLEGAL) || frm_reserved[slot]) begin
        id_decoded[slot] = '0;
        id_decoded[slot].cls = CLASS_ILLEGAL;
        id_decoded[slot].compressed = decoded_raw[slot].compressed;
        id_exc[slot] = '{
            valid: 1'b1,
            cause: EXC_ILLEGAL,
            tval: fetch_instr_i[slot].instr,
            ecc: 1'b0,
            debug: 1'b0
        };
      end
    end

    assign regfile_raddr_o[2*slot+1] = id_decoded[slot].rs2;

    // Held by issue while frm may still change, whatever frm holds now
    assign dynamic_rm_o[slot] = !bp_match_i[slot] && !fetch_instr_i[slot].fault && is_float(
        decoded_raw[slot].cls
    ) && (decoded_raw[slot].fpu_rm == RM_DYN);

    always_comb begin
      slot_o[slot] = '0;
      slot_o[slot].valid = issue_i[slot];
      slot_o[slot].slot_b = (slot == 1);
      slot_o[slot].pc = fetch_instr_i[slot].pc;
      slot_o[slot].instr = fetch_instr_i[slot].instr;
      slot_o[slot].pred_taken = (id_decoded[slot].cls == CLASS_JAL) ||
          ((id_decoded[slot].cls == CLASS_BRANCH) && fetch_instr_i[slot].pred_taken);
      slot_o[slot].dec = id_decoded[slot];
      slot_o[slot].rs1_value = regfile_rdata_i[2*slot];
      slot_o[slot].rs2_value = regfile_rdata_i[2*slot+1];
      slot_o[slot].exc = id_exc[slot];
    end
  end

  // The debug register port reads through slot A's first port while the hart
  // is halted and nothing issues
  assign regfile_raddr_o[0] = debug_gpr_read_i ? debug_gpr_addr_i : id_decoded[0].rs1;
  assign regfile_raddr_o[2] = id_decoded[1].rs1;

  // Slot A takes the rs3 port when it holds a multiply-add. A multiply-add in
  // slot B then cannot join it, because a pair holds one float op at most.
  assign regfile_raddr_o[RS3_PORT] = id_decoded[0].rs3_en ? id_decoded[0].rs3 : id_decoded[1].rs3;
  assign rs3_value_o = regfile_rdata_i[RS3_PORT];

  assign decoded_o = id_decoded;

endmodule
