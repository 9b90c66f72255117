// Fault sites of the lockstep fault runs, included inside ams_tb

// Hart 0 is the main hart, hart 1 the checker hart. bit_index counts across
// the whole packed flop, so for an array of entries it picks the entry too
// (register file: register bit_index / 32 + 1, bit bit_index % 32).
localparam int FAULT_HART_MAIN = 0;
localparam int FAULT_HART_CHECKER = 1;

// A register of the register file
localparam int FAULT_SITE_REGFILE = 0;
// Fetch address register in IF1
localparam int FAULT_SITE_IF1_ADDR = 1;
// IF2 lanes
localparam int FAULT_SITE_IF2 = 2;
// IF3 lanes
localparam int FAULT_SITE_IF3 = 3;
// Fetch queue entries, which ID decodes from
localparam int FAULT_SITE_QUEUE = 4;
// EX register of both pipes
localparam int FAULT_SITE_EX = 5;
// MEM register of both pipes
localparam int FAULT_SITE_MEM = 6;
// WB register of both pipes
localparam int FAULT_SITE_WB = 7;
// mstatus, bit_index as in the CSR (3 MIE, 7 MPIE, 11 and 12 MPP, 17 MPRV)
localparam int FAULT_SITE_MSTATUS = 8;
// mepc, bit_index 1 to 31
localparam int FAULT_SITE_MEPC = 9;
// Data of the pending BTIC fills, one line of 196 bits after another
localparam int FAULT_SITE_BTIC_FILL = 10;
// Data of the BTIC entries, 196 bits each; pick a locked entry
localparam int FAULT_SITE_BTIC_LOCKED = 11;
// Current level of the interrupt controller
localparam int FAULT_SITE_IRQ_LEVEL = 12;
// First input delay flop of the lockstep unit (core_in_t), hart ignored
localparam int FAULT_SITE_LOCKSTEP_IN = 13;
// First output delay flop of the main side (core_out_t), hart ignored
localparam int FAULT_SITE_LOCKSTEP_OUT = 14;
// FPU stage register between MEM and WB (bit 41 is the sign of a rounded result)
localparam int FAULT_SITE_FPU = 15;
// Doubleword index of the stacking sequencer, which selects the frame's
// registers and address (4 bits, k while DW k is written or read)
localparam int FAULT_SITE_STACK_INDEX = 16;

localparam int FAULT_SITES = 17;

// Wide enough for the largest site (the BTIC entries, 3,136 bits)
localparam int FAULT_MASK_W = 4096;

function automatic logic [FAULT_MASK_W-1:0] fault_mask(input int bit_index);
  return {{(FAULT_MASK_W - 1) {1'b0}}, 1'b1} << bit_index;
endfunction

// The mask is wider than every flop and is cut to the flop's width
`define AMS_FAULT_FLIP(path, index) path = path ^ fault_mask(index)

`define AMS_FAULT_FLIP_HART(sub, index) \
  if (hart == FAULT_HART_MAIN) `AMS_FAULT_FLIP(dut.u_core.sub, index); \
  else `AMS_FAULT_FLIP(dut.gen_lockstep.u_checker_core.sub, index)

// Inverts one bit of one flop. The flop keeps the new value until its next
// write, so a flip in a held register lasts longer than one cycle. The
// simulators warn of a second writer for each flop named here, which is
// expected of a deposit.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
task automatic fault_flip(input int site, input int hart, input int bit_index);
  case (site)
    FAULT_SITE_REGFILE:     `AMS_FAULT_FLIP_HART(u_backend.u_regfile.regs_q, bit_index);
    FAULT_SITE_IF1_ADDR:    `AMS_FAULT_FLIP_HART(u_fetch.u_if1.if1_addr_q, bit_index);
    FAULT_SITE_IF2:         `AMS_FAULT_FLIP_HART(u_fetch.if2_lane_q, bit_index);
    FAULT_SITE_IF3:         `AMS_FAULT_FLIP_HART(u_fetch.if3_lane_q, bit_index);
    FAULT_SITE_QUEUE:       `AMS_FAULT_FLIP_HART(u_fetch.u_queue.entry_q, bit_index);
    FAULT_SITE_EX:          `AMS_FAULT_FLIP_HART(u_backend.u_ex_stage.ex_q, bit_index);
    FAULT_SITE_MEM:         `AMS_FAULT_FLIP_HART(u_backend.u_ex_stage.mem_q, bit_index);
    FAULT_SITE_WB:          `AMS_FAULT_FLIP_HART(u_backend.u_mem_wb.wb_q, bit_index);
    FAULT_SITE_MSTATUS: begin
      case (bit_index)
        ams_pkg::MSTATUS_MIE_BIT: `AMS_FAULT_FLIP_HART(u_backend.u_wb_ctrl.u_csr.mstatus_mie_q, 0);
        ams_pkg::MSTATUS_MPIE_BIT:
        `AMS_FAULT_FLIP_HART(u_backend.u_wb_ctrl.u_csr.mstatus_mpie_q, 0);
        ams_pkg::MSTATUS_MPRV_BIT:
        `AMS_FAULT_FLIP_HART(u_backend.u_wb_ctrl.u_csr.mstatus_mprv_q, 0);
        ams_pkg::MSTATUS_MPP_LSB, ams_pkg::MSTATUS_MPP_LSB + 1: begin
          // MPP is an enum, so it is written back through a cast
          logic [1:0] mpp_flip;
          mpp_flip = 2'b01 << (bit_index - ams_pkg::MSTATUS_MPP_LSB);
          if (hart == FAULT_HART_MAIN) begin
            dut.u_core.u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q =
                ams_pkg::priv_e'(dut.u_core.u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q ^ mpp_flip);
          end else begin
            dut.gen_lockstep.u_checker_core.u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q =
                ams_pkg::priv_e'(dut.gen_lockstep.u_checker_core.u_backend.u_wb_ctrl.u_csr.mstatus_mpp_q
                                 ^ mpp_flip);
          end
        end
        default: $fatal(1, "fault_flip: mstatus bit %0d holds no flop", bit_index);
      endcase
    end
    // mepc_q holds bits 31:1 only
    FAULT_SITE_MEPC:        `AMS_FAULT_FLIP_HART(u_backend.u_wb_ctrl.u_csr.mepc_q, bit_index - 1);
    FAULT_SITE_BTIC_FILL:   `AMS_FAULT_FLIP_HART(u_fetch.u_btic.fill_line_q, bit_index);
    FAULT_SITE_BTIC_LOCKED: `AMS_FAULT_FLIP_HART(u_fetch.u_btic.entry_line_q, bit_index);
    FAULT_SITE_IRQ_LEVEL:   `AMS_FAULT_FLIP_HART(u_irq.level_q, bit_index);
    FAULT_SITE_LOCKSTEP_IN:
    `AMS_FAULT_FLIP(dut.gen_lockstep.u_lockstep.u_in_line.main_checker_in_d1_q, bit_index);
    FAULT_SITE_LOCKSTEP_OUT:
    `AMS_FAULT_FLIP(dut.gen_lockstep.u_lockstep.u_out_line.main_out_d1_q, bit_index);
    FAULT_SITE_FPU:         `AMS_FAULT_FLIP_HART(u_fpu.mem_wb_q, bit_index);
    FAULT_SITE_STACK_INDEX:
    `AMS_FAULT_FLIP_HART(u_backend.u_wb_ctrl.u_stack.index_q, bit_index);
    default: $fatal(1, "fault_flip: no site %0d", site);
  endcase
endtask
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */

`undef AMS_FAULT_FLIP_HART
`undef AMS_FAULT_FLIP
