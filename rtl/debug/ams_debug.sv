// Core side of the debug support: halt and resume, single step, the debug
// CSRs and the register access port. Halts are taken in WB by ams_wb_commit
// like an interrupt, and a resume is a WB redirect to dpc. While the hart is
// halted nothing issues, and the register port reaches the register file and
// the CSR file through ports that are free because the pipeline is empty.
module ams_debug
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic run_i,

    // Debug module
    input  logic        halt_req_i,
    input  logic        resume_req_i,
    output logic        halted_o,
    output logic        havereset_o,
    input  logic        ackhavereset_i,
    input  logic        reg_req_i,
    input  logic        reg_we_i,
    input  logic [15:0] reg_regno_i,
    input  logic [31:0] reg_wdata_i,
    output logic [31:0] reg_rdata_o,
    output logic        reg_done_o,
    output logic        reg_error_o,

    // Entry and resume in WB
    output logic         halt_pending_o,
    output logic  [ 2:0] halt_cause_o,
    output logic         resume_ready_o,
    input  logic         enter_i,
    input  logic  [ 2:0] enter_cause_i,
    // dpc holds bits 31:1 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [31:0] enter_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         resume_i,
    input  priv_e        priv_i,
    output priv_e        resume_priv_o,
    output logic  [31:0] dpc_o,
    output logic         ebreakm_o,
    output logic         ebreaku_o,
    output logic         irq_block_o,

    // Issue
    output logic issue_hold_o,
    output logic issue_single_o,
    input  logic issue_i,
    input  logic issue_drop_i,
    input  logic refetch_i,
    input  logic commit_i,

    // CSR access by an instruction or by the register port
    input  logic [11:0] csr_addr_i,
    output logic        csr_hit_o,
    output logic [31:0] csr_rdata_o,
    input  logic        csr_we_i,
    input  logic [31:0] csr_wdata_i,

    // Register port access through the CSR file and the register file
    output logic        reg_csr_valid_o,
    output logic [11:0] reg_csr_addr_o,
    output logic        reg_csr_write_o,
    output logic [31:0] reg_csr_wdata_o,
    input  logic [31:0] reg_csr_rdata_i,
    input  logic        reg_csr_illegal_i,
    output logic        reg_gpr_read_o,
    output logic [ 4:0] reg_gpr_addr_o,
    input  logic [31:0] reg_gpr_rdata_i,
    output logic        reg_gpr_we_o,
    output logic [31:0] reg_gpr_wdata_o,

    // Breakpoint comparators in ID
    input  logic [ISSUE_WIDTH-1:0][31:0] id_pc_i,
    output logic [ISSUE_WIDTH-1:0]       bp_match_o,
    output logic [ISSUE_WIDTH-1:0]       bp_debug_o
);

  localparam logic [3:0] XDEBUGVER = 4'd4;
  localparam int unsigned XdebugverLsb = 28;
  localparam int unsigned EbreakmBit = 15;
  localparam int unsigned EbreakuBit = 12;
  localparam int unsigned CauseLsb = 6;
  localparam int unsigned StepBit = 2;
  localparam int unsigned PrvLsb = 0;

  // Register numbers of the debug specification
  localparam logic [15:0] REGNO_GPR_FIRST = 16'h1000;

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_ACCESS,
    REG_DONE
  } reg_state_e;

  // ---------------------------------------------------------------------------
  // Requests, halt state and step
  // ---------------------------------------------------------------------------

  logic halt_req_q;
  logic resume_req_q;
  logic halted_q;
  logic step_active_q;
  logic step_issued_q;
  logic step_done_q;
  logic havereset_q;

  // dcsr, dpc and dscratch0
  logic dcsr_ebreakm_q;
  logic dcsr_ebreaku_q;
  logic dcsr_step_q;
  logic [2:0] dcsr_cause_q;
  priv_e dcsr_prv_q;
  logic [31:1] dpc_q;
  logic [31:0] dscratch0_q;

  reg_state_e reg_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_req_q   <= 1'b0;
      resume_req_q <= 1'b0;
    end else begin
      halt_req_q   <= halt_req_i;
      resume_req_q <= resume_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (enter_i) begin
      halted_q <= 1'b1;
    end else if (resume_i) begin
      halted_q <= 1'b0;
    end
  end

  // A step lets one instruction issue and halts again once it has left WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q <= 1'b0;
      step_issued_q <= 1'b0;
      step_done_q   <= 1'b0;
    end else if (enter_i) begin
      step_active_q <= 1'b0;
      step_issued_q <= 1'b0;
      step_done_q   <= 1'b0;
    end else if (resume_i) begin
      step_active_q <= dcsr_step_q;
      step_issued_q <= 1'b0;
      step_done_q   <= 1'b0;
    end else if (step_active_q) begin
      // A slave write into ITCM refetches the stepped instruction before it
      // has left WB, so it may issue again
      if (refetch_i && !step_done_q) begin
        step_issued_q <= 1'b0;
      end else if (issue_i && !issue_drop_i) begin
        step_issued_q <= 1'b1;
      end
      if (step_issued_q && commit_i) begin
        step_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      havereset_q <= 1'b1;
    end else if (ackhavereset_i) begin
      havereset_q <= 1'b0;
    end
  end

  // Halt request first, then the end of a step
  assign halt_pending_o = run_i && !halted_q && (halt_req_q || step_done_q);
  assign halt_cause_o   = halt_req_q ? DEBUG_CAUSE_HALTREQ : DEBUG_CAUSE_STEP;
  assign resume_ready_o = halted_q && resume_req_q && (reg_state_q == REG_IDLE);

  assign halted_o       = halted_q;
  assign havereset_o    = havereset_q;
  assign irq_block_o    = halted_q || step_active_q;
  assign issue_hold_o   = halted_q || (step_active_q && step_issued_q);
  assign issue_single_o = step_active_q;
  assign ebreakm_o      = dcsr_ebreakm_q;
  assign ebreaku_o      = dcsr_ebreaku_q;
  assign dpc_o          = {dpc_q, 1'b0};
  assign resume_priv_o  = dcsr_prv_q;

  // ---------------------------------------------------------------------------
  // Debug CSRs, legal only while halted
  // ---------------------------------------------------------------------------

  logic        debug_csr_hit;
  logic        bp_csr_hit;
  logic [31:0] bp_csr_rdata;
  logic [31:0] dcsr_value;
  logic        prv_legal;

  always_comb begin
    dcsr_value                  = '0;
    dcsr_value[XdebugverLsb+:4] = XDEBUGVER;
    dcsr_value[EbreakmBit]      = dcsr_ebreakm_q;
    dcsr_value[EbreakuBit]      = dcsr_ebreaku_q;
    dcsr_value[CauseLsb+:3]     = dcsr_cause_q;
    dcsr_value[StepBit]         = dcsr_step_q;
    dcsr_value[PrvLsb+:2]       = dcsr_prv_q;
  end

  assign debug_csr_hit = halted_q && ((csr_addr_i == CSR_DCSR) || (csr_addr_i == CSR_DPC) ||
      (csr_addr_i == CSR_DSCRATCH0));
  assign csr_hit_o = debug_csr_hit || bp_csr_hit;

  always_comb begin
    unique case (csr_addr_i)
      CSR_DCSR:      csr_rdata_o = dcsr_value;
      CSR_DPC:       csr_rdata_o = {dpc_q, 1'b0};
      CSR_DSCRATCH0: csr_rdata_o = dscratch0_q;
      default:       csr_rdata_o = bp_csr_rdata;
    endcase
  end

  assign prv_legal = (csr_wdata_i[PrvLsb+:2] == PRIV_M) || (csr_wdata_i[PrvLsb+:2] == PRIV_U);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcsr_ebreakm_q <= 1'b0;
      dcsr_ebreaku_q <= 1'b0;
      dcsr_step_q    <= 1'b0;
      dcsr_cause_q   <= '0;
      dcsr_prv_q     <= PRIV_M;
    end else if (enter_i) begin
      dcsr_cause_q <= enter_cause_i;
      dcsr_prv_q   <= priv_i;
    end else if (csr_we_i && debug_csr_hit && (csr_addr_i == CSR_DCSR)) begin
      dcsr_ebreakm_q <= csr_wdata_i[EbreakmBit];
      dcsr_ebreaku_q <= csr_wdata_i[EbreakuBit];
      dcsr_step_q    <= csr_wdata_i[StepBit];
      if (prv_legal) begin
        dcsr_prv_q <= priv_e'(csr_wdata_i[PrvLsb+:2]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dpc_q <= '0;
    end else if (enter_i) begin
      dpc_q <= enter_pc_i[31:1];
    end else if (csr_we_i && debug_csr_hit && (csr_addr_i == CSR_DPC)) begin
      dpc_q <= csr_wdata_i[31:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dscratch0_q <= '0;
    end else if (csr_we_i && debug_csr_hit && (csr_addr_i == CSR_DSCRATCH0)) begin
      dscratch0_q <= csr_wdata_i;
    end
  end

  ams_debug_breakpoint u_breakpoint (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_addr_i   (csr_addr_i),
      .csr_hit_o    (bp_csr_hit),
      .csr_rdata_o  (bp_csr_rdata),
      .csr_we_i     (csr_we_i),
      .csr_wdata_i  (csr_wdata_i),
      .id_pc_i      (id_pc_i),
      .match_o      (bp_match_o),
      .enter_debug_o(bp_debug_o)
  );

  // ---------------------------------------------------------------------------
  // Register access port
  // ---------------------------------------------------------------------------

  // The request is captured in its first cycle, the access is made in the
  // next unfrozen cycle, and done follows from a flop in the cycle after it.
  logic        reg_we_q;
  logic [15:0] reg_regno_q;
  logic [31:0] reg_wdata_q;
  logic [31:0] reg_rdata_q;
  logic        reg_error_q;
  logic        reg_is_gpr;
  logic        reg_is_csr;
  logic        reg_access;
  logic        reg_error;

  assign reg_is_gpr = reg_regno_q[15:5] == REGNO_GPR_FIRST[15:5];
  assign reg_is_csr = reg_regno_q[15:12] == 4'h0;
  assign reg_access = (reg_state_q == REG_ACCESS) && en_i;

  assign reg_csr_valid_o = reg_access && halted_q && reg_is_csr;
  assign reg_csr_addr_o = reg_regno_q[11:0];
  assign reg_csr_write_o = reg_we_q;
  assign reg_csr_wdata_o = reg_wdata_q;
  assign reg_gpr_read_o = (reg_state_q == REG_ACCESS) && halted_q;
  assign reg_gpr_addr_o = reg_regno_q[4:0];
  // x0 ignores writes
  assign reg_gpr_we_o    = reg_access && halted_q && reg_is_gpr && reg_we_q
                           && (reg_regno_q[4:0] != '0);
  assign reg_gpr_wdata_o = reg_wdata_q;

  assign reg_error = !halted_q || !(reg_is_gpr || reg_is_csr) || (reg_is_csr && reg_csr_illegal_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_state_q <= REG_IDLE;
      reg_we_q    <= 1'b0;
      reg_regno_q <= '0;
      reg_wdata_q <= '0;
      reg_rdata_q <= '0;
      reg_error_q <= 1'b0;
    end else begin
      unique case (reg_state_q)
        REG_IDLE: begin
          if (reg_req_i) begin
            reg_state_q <= REG_ACCESS;
            reg_we_q    <= reg_we_i;
            reg_regno_q <= reg_regno_i;
            reg_wdata_q <= reg_wdata_i;
          end
        end
        REG_ACCESS: begin
          if (en_i) begin
            reg_state_q <= REG_DONE;
            reg_error_q <= reg_error;
            if (reg_error) begin
              reg_rdata_q <= '0;
            end else begin
              reg_rdata_q <= reg_is_gpr ? reg_gpr_rdata_i : reg_csr_rdata_i;
            end
          end
        end
        default: begin
          reg_state_q <= REG_IDLE;
        end
      endcase
    end
  end

  assign reg_done_o  = reg_state_q == REG_DONE;
  assign reg_error_o = reg_done_o && reg_error_q;
  assign reg_rdata_o = reg_rdata_q;

endmodule
