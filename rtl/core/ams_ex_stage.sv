// EX stage of both pipes, from the ID to EX registers to the EX to MEM
// registers. Operands are bypassed from MEM, from WB and from last cycle's
// write-back, pipe 0 resolves branches and jalr, and pipe 1 starts loads and
// stores in the load-store unit, whose PMP check answers in MEM. The
// multiplier, the divider and the FPU take their operands from the pipe they
// issued in. The FPU sits outside the back end, so EX only drives its inputs.
module ams_ex_stage
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          freeze_i,
    input  ex_entry_t       [ISSUE_WIDTH-1:0]             id_slot_i,
    input  logic            [ISSUE_WIDTH-1:0]             id_btic_hit_i,
    input  logic            [           31:0]             id_rs3_value_i,
    input  logic                                          id_slot_a_pipe1_i,
    input  logic                                          wb_redirect_i,
    input  pipe_entry_t     [  NUM_PIPES-1:0]             wb_view_i,
    input  logic            [  NUM_PIPES-1:0]             regfile_we_i,
    input  logic            [  NUM_PIPES-1:0][REG_AW-1:0] regfile_waddr_i,
    input  logic            [  NUM_PIPES-1:0][      31:0] regfile_wdata_i,
    input  priv_e                                         data_priv_i,
    input  logic            [           15:0][       7:0] pmp_cfg_i,
    input  logic            [           15:0][      31:0] pmp_addr_i,
    input  logic                                          div_abort_i,
    input  logic            [      FRM_W-1:0]             frm_i,
    output ex_entry_t       [  NUM_PIPES-1:0]             ex_o,
    output logic                                          ex_redirect_o,
    output logic            [           31:0]             ex_redirect_target_o,
    output logic                                          ex_itcm_load_o,
    output logic                                          ex_itcm_store_o,
    output pipe_entry_t     [  NUM_PIPES-1:0]             mem_o,
    output logic            [  NUM_PIPES-1:0]             mem_btic_hit_o,
    output logic            [  NUM_PIPES-1:0][      31:0] mem_next_pc_o,
    output logic                                          mem_itcm_store_o,
    output logic            [           31:0]             mem_load_data_o,
    output logic                                          mem_ecc_fault_o,
    output logic                                          mem_pmp_fault_o,
    output logic            [           31:0]             mul_result_o,
    output logic                                          div_busy_o,
    output logic                                          div_done_o,
    output logic            [           31:0]             div_result_o,
    // FPU, pipelined ops and fdiv.s or fsqrt.s
    output logic                                          fpu_valid_ex_o,
    output fpu_op_e                                       fpu_op_ex_o,
    output fpu_rm_e                                       fpu_rm_ex_o,
    output logic            [           31:0]             fpu_a_ex_o,
    output logic            [           31:0]             fpu_b_ex_o,
    output logic            [           31:0]             fpu_c_ex_o,
    output logic                                          fpu_iter_start_o,
    output logic                                          fpu_iter_sqrt_o,
    output tcm_req_t                                      itcm_req_o,
    input  logic                                          itcm_gnt_i,
    input  logic            [           71:0]             itcm_even_rdata_i,
    input  logic            [           71:0]             itcm_odd_rdata_i,
    input  tcm_req_t                                      itcm_snoop_i,
    output tcm_ecc_report_t                               itcm_ecc_o,
    output tcm_req_t                                      dtcm_req_o,
    input  logic                                          dtcm_gnt_i,
    input  logic            [           71:0]             dtcm_rdata_i,
    input  tcm_req_t                                      dtcm_snoop_i,
    output tcm_ecc_report_t                               dtcm_ecc_o
);

  logic stage_en;

  assign stage_en = !freeze_i;

  // ID to EX

  ex_entry_t [NUM_PIPES-1:0] ex_q;
  ex_entry_t [NUM_PIPES-1:0] ex_d;
  logic                      ex_redirect;
  logic      [         31:0] ex_rs3_value_q;

  // The group issued while a redirect is being registered is younger than
  // the redirecting instruction and never enters EX
  always_comb begin
    ex_d[0] = id_slot_a_pipe1_i ? id_slot_i[1] : id_slot_i[0];
    ex_d[1] = id_slot_a_pipe1_i ? id_slot_i[0] : id_slot_i[1];
    if (wb_redirect_i || ex_redirect) begin
      ex_d[0].valid = 1'b0;
      ex_d[1].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_q <= '0;
    end else if (stage_en) begin
      ex_q <= ex_d;
    end
  end

  // One rs3 value is enough, since a pair holds one float op at most
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_rs3_value_q <= '0;
    end else if (stage_en) begin
      ex_rs3_value_q <= id_rs3_value_i;
    end
  end

  // BTIC hit bit of each transfer, beside the stage registers
  logic [NUM_PIPES-1:0] ex_btic_hit_q;
  logic [NUM_PIPES-1:0] mem_btic_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_btic_hit_q <= '0;
    end else if (stage_en) begin
      ex_btic_hit_q[0] <= id_btic_hit_i[id_slot_a_pipe1_i];
      ex_btic_hit_q[1] <= id_btic_hit_i[!id_slot_a_pipe1_i];
    end
  end

  assign ex_o = ex_q;

  // Operands and ALUs

  pipe_entry_t [NUM_PIPES-1:0]       mem_q;
  pipe_entry_t [NUM_PIPES-1:0]       mem_d;
  write_t      [NUM_PIPES-1:0]       last_write_q;
  logic        [NUM_PIPES-1:0][31:0] ex_rs1;
  logic        [NUM_PIPES-1:0][31:0] ex_rs2;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_a;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_b;
  alu_op_e     [NUM_PIPES-1:0]       ex_alu_op;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_result;
  logic        [NUM_PIPES-1:0]       ex_live;
  logic                              ex_branch_taken;
  logic        [         31:0]       ex_target_base;
  logic        [         31:0]       ex_target_sum;
  logic                              ex_mispredict;
  logic                              ex_kill_slot_b;
  logic        [         31:0]       ex_mem_addr;
  logic                              lsu_ex_valid;
  logic                              lsu_misaligned;
  logic                              lsu_fault;
  logic                              lsu_itcm;
  logic                              lsu_periph;
  logic        [         31:0]       lsu_check_addr;
  logic                              lsu_check_read;
  logic                              lsu_check_write;
  priv_e                             lsu_check_priv;
  logic                              pmp_lsu_allow;

  // Last cycle's write-back for the bypass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= '0;
    end else if (stage_en) begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        last_write_q[pipe] <= '{
            valid: regfile_we_i[pipe],
            rd: regfile_waddr_i[pipe],
            data: regfile_wdata_i[pipe]
        };
      end
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : gen_ex
    ams_ex_bypass u_bypass_rs1 (
        .rs_i           (ex_q[pipe].dec.rs1),
        .regfile_value_i(ex_q[pipe].rs1_value),
        .mem_i          (mem_q),
        .wb_i           (wb_view_i),
        .last_write_i   (last_write_q),
        .value_o        (ex_rs1[pipe])
    );

    ams_ex_bypass u_bypass_rs2 (
        .rs_i           (ex_q[pipe].dec.rs2),
        .regfile_value_i(ex_q[pipe].rs2_value),
        .mem_i          (mem_q),
        .wb_i           (wb_view_i),
        .last_write_i   (last_write_q),
        .value_o        (ex_rs2[pipe])
    );

    // Links use the ALU as pc plus length
    always_comb begin
      ex_alu_op[pipe] = ex_q[pipe].dec.alu_op;
      unique case (ex_q[pipe].dec.src_a)
        SRC_A_PC:   ex_alu_a[pipe] = ex_q[pipe].pc;
        SRC_A_ZERO: ex_alu_a[pipe] = 32'd0;
        default:    ex_alu_a[pipe] = ex_rs1[pipe];
      endcase
      ex_alu_b[pipe] = ex_q[pipe].dec.src_b_imm ? ex_q[pipe].dec.imm : ex_rs2[pipe];
      if ((ex_q[pipe].dec.cls == CLASS_JAL) || (ex_q[pipe].dec.cls == CLASS_JALR)) begin
        ex_alu_op[pipe] = ALU_ADD;
        ex_alu_a[pipe]  = ex_q[pipe].pc;
        ex_alu_b[pipe]  = instr_length(ex_q[pipe].dec.compressed);
      end
    end

    ams_alu u_alu (
        .op_i    (ex_alu_op[pipe]),
        .a_i     (ex_alu_a[pipe]),
        .b_i     (ex_alu_b[pipe]),
        .result_o(ex_alu_result[pipe])
    );
  end

  // Branch unit, pipe 0
  ams_branch_cmp u_branch_cmp (
      .op_i   (ex_q[0].dec.br_op),
      .a_i    (ex_rs1[0]),
      .b_i    (ex_rs2[0]),
      .taken_o(ex_branch_taken)
  );

  assign ex_target_base = (ex_q[0].dec.cls == CLASS_JALR) ? ex_rs1[0] : ex_q[0].pc;
  assign ex_target_sum  = ex_target_base + ex_q[0].dec.imm;

  always_comb begin
    ex_mispredict        = 1'b0;
    ex_redirect_target_o = ex_target_sum;
    if (ex_q[0].dec.cls == CLASS_JALR) begin
      ex_mispredict        = 1'b1;
      ex_redirect_target_o = {ex_target_sum[31:1], 1'b0};
    end else if (ex_q[0].dec.cls == CLASS_BRANCH) begin
      ex_mispredict = ex_branch_taken != ex_q[0].pred_taken;
      ex_redirect_target_o = ex_branch_taken ? ex_target_sum :
          ex_q[0].pc + instr_length(ex_q[0].dec.compressed);
    end
  end

  assign ex_redirect = stage_en && ex_q[0].valid && !ex_q[0].exc.valid && ex_mispredict &&
      !wb_redirect_i;
  assign ex_kill_slot_b = ex_redirect && ex_q[1].slot_b;
  assign ex_redirect_o = ex_redirect;

  // An instruction in EX goes on unless a WB redirect flushes it or the
  // branch of its own group redirects
  assign ex_live[0] = ex_q[0].valid && !wb_redirect_i;
  assign ex_live[1] = ex_q[1].valid && !wb_redirect_i && !ex_kill_slot_b;

  // Load-store unit, pipe 1
  assign ex_mem_addr = ex_rs1[1] + ex_q[1].dec.imm;
  assign lsu_ex_valid = ex_live[1] && is_mem(ex_q[1].dec.cls) && !ex_q[1].exc.valid;
  assign ex_itcm_load_o = lsu_ex_valid && lsu_itcm && (ex_q[1].dec.cls == CLASS_LOAD);
  assign ex_itcm_store_o = lsu_ex_valid && lsu_itcm && (ex_q[1].dec.cls == CLASS_STORE);

  ams_lsu u_lsu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (stage_en),
      .ex_valid_i       (lsu_ex_valid),
      .ex_store_i       (ex_q[1].dec.cls == CLASS_STORE),
      .ex_size_i        (ex_q[1].dec.mem_size),
      .ex_unsigned_i    (ex_q[1].dec.mem_unsigned),
      .ex_addr_i        (ex_mem_addr),
      .ex_store_data_i  (ex_rs2[1]),
      .ex_priv_i        (data_priv_i),
      .ex_misaligned_o  (lsu_misaligned),
      .ex_fault_o       (lsu_fault),
      .ex_itcm_o        (lsu_itcm),
      .ex_periph_o      (lsu_periph),
      .mem_kill_i       (wb_redirect_i),
      .mem_load_data_o  (mem_load_data_o),
      .mem_ecc_fault_o  (mem_ecc_fault_o),
      .mem_pmp_fault_o  (mem_pmp_fault_o),
      .mem_check_addr_o (lsu_check_addr),
      .mem_check_read_o (lsu_check_read),
      .mem_check_write_o(lsu_check_write),
      .mem_check_priv_o (lsu_check_priv),
      .mem_check_allow_i(pmp_lsu_allow),
      .itcm_req_o       (itcm_req_o),
      .itcm_gnt_i       (itcm_gnt_i),
      .itcm_even_rdata_i(itcm_even_rdata_i),
      .itcm_odd_rdata_i (itcm_odd_rdata_i),
      .itcm_snoop_i     (itcm_snoop_i),
      .itcm_ecc_o       (itcm_ecc_o),
      .dtcm_req_o       (dtcm_req_o),
      .dtcm_gnt_i       (dtcm_gnt_i),
      .dtcm_rdata_i     (dtcm_rdata_i),
      .dtcm_snoop_i     (dtcm_snoop_i),
      .dtcm_ecc_o       (dtcm_ecc_o)
  );

  // PMP check of the data access in MEM
  ams_pmp #(
      .ENTRIES(16)
  ) u_data_pmp (
      .cfg_i        (pmp_cfg_i),
      .addr_i       (pmp_addr_i),
      .priv_i       (pmp_priv(lsu_check_priv)),
      .check_addr_i (lsu_check_addr),
      .check_size_i (2'd2),
      .check_exec_i (1'b0),
      .check_read_i (lsu_check_read),
      .check_write_i(lsu_check_write),
      .allow_o      (pmp_lsu_allow)
  );

  // Multiplier and divider
  logic ex_mul_pipe;
  logic ex_div_pipe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic mul_valid_wb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic div_start;

  assign ex_mul_pipe = ex_q[1].valid && (ex_q[1].dec.cls == CLASS_MUL);
  assign ex_div_pipe = ex_q[1].valid && (ex_q[1].dec.cls == CLASS_DIV);

  ams_mul u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (stage_en),
      .valid_ex_i (ex_live[ex_mul_pipe] && (ex_q[ex_mul_pipe].dec.cls == CLASS_MUL)),
      .op_ex_i    (ex_q[ex_mul_pipe].dec.md_op),
      .a_ex_i     (ex_rs1[ex_mul_pipe]),
      .b_ex_i     (ex_rs2[ex_mul_pipe]),
      .valid_wb_o (mul_valid_wb),
      .result_wb_o(mul_result_o)
  );

  assign div_start = stage_en && ex_live[ex_div_pipe] &&
      (ex_q[ex_div_pipe].dec.cls == CLASS_DIV) && !ex_redirect;

  ams_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (stage_en),
      .start_i (div_start),
      .op_i    (ex_q[ex_div_pipe].dec.md_op),
      .a_i     (ex_rs1[ex_div_pipe]),
      .b_i     (ex_rs2[ex_div_pipe]),
      .abort_i (div_abort_i),
      .busy_o  (div_busy_o),
      .done_o  (div_done_o),
      .result_o(div_result_o)
  );

  // FPU. Issue keeps a dynamic-rm op back while frm may change, so frm here
  // is the value it had at issue.
  logic           ex_fpu_pipe;
  logic    [31:0] ex_rs3;
  fpu_rm_e        ex_fpu_rm;

  assign ex_fpu_pipe = ex_q[1].valid && is_float(ex_q[1].dec.cls);

  ams_ex_bypass u_bypass_rs3 (
      .rs_i           (ex_q[ex_fpu_pipe].dec.rs3),
      .regfile_value_i(ex_rs3_value_q),
      .mem_i          (mem_q),
      .wb_i           (wb_view_i),
      .last_write_i   (last_write_q),
      .value_o        (ex_rs3)
  );

  assign ex_fpu_rm = (ex_q[ex_fpu_pipe].dec.fpu_rm == RM_DYN) ? fpu_rm_e'(frm_i) :
      ex_q[ex_fpu_pipe].dec.fpu_rm;

  assign fpu_valid_ex_o = ex_live[ex_fpu_pipe] && (ex_q[ex_fpu_pipe].dec.cls == CLASS_FPU);
  assign fpu_op_ex_o = ex_q[ex_fpu_pipe].dec.fpu_op;
  assign fpu_rm_ex_o = ex_fpu_rm;
  assign fpu_a_ex_o = ex_rs1[ex_fpu_pipe];
  assign fpu_b_ex_o = ex_rs2[ex_fpu_pipe];
  assign fpu_c_ex_o = ex_rs3;

  assign fpu_iter_start_o = stage_en && ex_live[ex_fpu_pipe] &&
      (ex_q[ex_fpu_pipe].dec.cls == CLASS_FPU_ITER) && !ex_redirect;
  assign fpu_iter_sqrt_o = ex_q[ex_fpu_pipe].dec.fpu_op == FPU_SQRT;

  // Next pc in program flow, kept for a slave refetch
  logic [NUM_PIPES-1:0][31:0] ex_next_pc;
  logic [NUM_PIPES-1:0][31:0] mem_next_pc_q;
  logic                       mem_itcm_store_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      ex_next_pc[pipe] = ex_q[pipe].pc + instr_length(ex_q[pipe].dec.compressed);
    end
    if (ex_q[0].dec.cls == CLASS_JALR) begin
      ex_next_pc[0] = {ex_target_sum[31:1], 1'b0};
    end else if ((ex_q[0].dec.cls == CLASS_JAL)
                 || ((ex_q[0].dec.cls == CLASS_BRANCH) && ex_branch_taken)) begin
      ex_next_pc[0] = ex_target_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_btic_hit_q   <= '0;
      mem_next_pc_q    <= '0;
      mem_itcm_store_q <= 1'b0;
    end else if (stage_en) begin
      mem_btic_hit_q   <= ex_btic_hit_q;
      mem_next_pc_q    <= ex_next_pc;
      mem_itcm_store_q <= ex_itcm_store_o;
    end
  end

  assign mem_btic_hit_o   = mem_btic_hit_q;
  assign mem_next_pc_o    = mem_next_pc_q;
  assign mem_itcm_store_o = mem_itcm_store_q;

  // EX to MEM
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : gen_ex_mem
    always_comb begin
      mem_d[pipe]             = '0;
      mem_d[pipe].valid       = ex_live[pipe];
      mem_d[pipe].slot_b      = ex_q[pipe].slot_b;
      mem_d[pipe].pc          = ex_q[pipe].pc;
      mem_d[pipe].instr       = ex_q[pipe].instr;
      mem_d[pipe].pred_taken  = ex_q[pipe].pred_taken;
      mem_d[pipe].ex_redirect = (pipe == 0) && ex_mispredict;
      mem_d[pipe].dec         = ex_q[pipe].dec;
      mem_d[pipe].result      = ex_alu_result[pipe];
      mem_d[pipe].operand     = ex_q[pipe].dec.csr_imm ? 32'(ex_q[pipe].dec.rs1) : ex_rs1[pipe];
      mem_d[pipe].exc         = ex_q[pipe].exc;
      if (pipe == 1) begin
        mem_d[pipe].mem_addr   = ex_mem_addr;
        mem_d[pipe].store_data = ex_rs2[pipe];
        mem_d[pipe].periph     = lsu_ex_valid && lsu_periph;
        mem_d[pipe].priv_m     = data_priv_i == PRIV_M;
        if (lsu_ex_valid && lsu_misaligned) begin
          mem_d[pipe].exc = '{
              valid: 1'b1,
              cause:
              (
              ex_q[pipe].dec.cls == CLASS_STORE
              ) ?
              EXC_STORE_MISALIGNED
              :
              EXC_LOAD_MISALIGNED,
              tval: ex_mem_addr,
              ecc: 1'b0,
              debug: 1'b0
          };
        end else if (lsu_ex_valid && lsu_fault) begin
          mem_d[pipe].exc = '{
              valid: 1'b1,
              cause: (ex_q[pipe].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
              tval: ex_mem_addr,
              ecc: 1'b0,
              debug: 1'b0
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
    end else if (stage_en) begin
      mem_q <= mem_d;
    end
  end

  assign mem_o = mem_q;

endmodule
