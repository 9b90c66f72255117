// Fixed program and quiet surroundings for the stacked entry cover
module ams_stack_cover_env
  import ams_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 8
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         freeze_i,
    input logic                        [          31:0] boot_addr_i,
    input logic                        [          31:0] hart_id_i,
    input logic                        [   NUM_IRQ-1:0] irq_i,
    input itcm_fetch_req_t                              fetch_req_i,
    input logic                                         fetch_gnt_i,
    input logic                        [TCM_WORD_W-1:0] even_rdata_i,
    input logic                        [TCM_WORD_W-1:0] odd_rdata_i,
    input tcm_req_t                                     itcm_snoop_i,
    input tcm_req_t                                     dtcm_snoop_i,
    input logic                        [TCM_WORD_W-1:0] dtcm_rdata_i,
    input logic                        [           3:0] slot_count_i,
    input tcm_ecc_capture_t                             itcm_capture_i,
    input tcm_ecc_capture_t                             dtcm_capture_i,
    input logic                        [           1:0] ecc_corrected_i,
    input logic                                         slot_used_i,
    input logic                                         slave_write_i,
    input ams_master_pkg::periph_rsp_t                  periph_rsp_i,
    input logic                                         dbg_halt_req_i,
    input logic                                         dbg_resume_req_i,
    input logic                                         dbg_ackhavereset_i,
    input logic                                         dbg_reg_req_i,
    input logic                                         dbg_reg_we_i,
    input logic                        [          15:0] dbg_reg_regno_i,
    input logic                        [          31:0] dbg_reg_wdata_i,
    input logic                                         take_i,
    input logic                                         stack_en_i,
    input logic                                         commit_i,
    input logic                                         dtcm_write_i,
    input logic                        [           1:0] issue_cnt_i,
    input logic                        [          31:0] issue_pc_i
);

  localparam logic [31:0] HANDLER = ITCM_BASE + 32'h40;

  // Program, as packets of two words: the interrupt cover's program with x2 at
  // the top of DTCM and the stacking enable set before mstatus.MIE
  function automatic logic [63:0] program_packet(logic [ITCM_WORD_AW-1:0] packet);
    unique case (packet)
      13'h000: return {32'h8002_8293, 32'h8000_12b7};  // lui t0, 0x80001; addi t0, t0, -2048
      13'h001: return {32'hbc82_9073, 32'h3042_9073};  // csrw mie, t0; csrw mirqvec, t0
      13'h002: return {32'hbc01_6073, 32'hbd08_5073};  // csrwi mirqprio0, 16; csrsi mirqen0, 2
      13'h003: return {32'h7c90_e073, 32'h8010_8137};  // lui sp, 0x80108; csrsi mstack, 1
      13'h004: return {32'h0000_006f, 32'h3004_6073};  // csrsi mstatus, 8; j .
      13'h008: return {32'h0000_006f, 32'h0000_006f};  // handler: j .
      13'h100: return {HANDLER, 32'h0000_0000};  // vector of source 1
      default: return '0;
    endcase
  endfunction

  // Bank read data a cycle after each granted read, held until the next
  logic [ITCM_BANK_AW-1:0] even_addr_q;
  logic [ITCM_BANK_AW-1:0] odd_addr_q;
  logic [  TCM_WORD_W-1:0] even_word;
  logic [  TCM_WORD_W-1:0] odd_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_addr_q <= '0;
      odd_addr_q  <= '0;
    end else if (fetch_req_i.req && fetch_gnt_i) begin
      if (fetch_req_i.even_en) begin
        even_addr_q <= fetch_req_i.even_addr;
      end
      if (fetch_req_i.odd_en) begin
        odd_addr_q <= fetch_req_i.odd_addr;
      end
    end
  end

  ams_secded_enc u_even_enc (
      .data_i(program_packet({even_addr_q, 1'b0})),
      .word_o(even_word)
  );

  ams_secded_enc u_odd_enc (
      .data_i(program_packet({odd_addr_q, 1'b1})),
      .word_o(odd_word)
  );

  always_comb begin
    if (rst_ni) begin
      program_even : assume (even_rdata_i == even_word);
      program_odd : assume (odd_rdata_i == odd_word);
      boot_at_itcm_base : assume (boot_addr_i == ITCM_BASE);
      source_one_high : assume (irq_i == NUM_IRQ'(2));
      // Quiet surroundings
      no_slot : assume (!freeze_i);
      no_hart_id : assume (hart_id_i == '0);
      no_itcm_snoop : assume (itcm_snoop_i == '0);
      no_dtcm_snoop : assume (dtcm_snoop_i == '0);
      no_dtcm_data : assume (dtcm_rdata_i == '0);
      no_slot_count : assume (slot_count_i == '0);
      no_itcm_capture : assume (itcm_capture_i == '0);
      no_dtcm_capture : assume (dtcm_capture_i == '0);
      no_corrected : assume (ecc_corrected_i == '0);
      no_slot_used : assume (!slot_used_i);
      no_slave_write : assume (!slave_write_i);
      no_response : assume (periph_rsp_i == '0);
      no_debugger : assume (!dbg_halt_req_i && !dbg_resume_req_i && !dbg_reg_req_i);
      no_debug_ack : assume (!dbg_ackhavereset_i);
      no_debug_write : assume (!dbg_reg_we_i && dbg_reg_regno_i == '0 && dbg_reg_wdata_i == '0);
    end
  end

  // Stacked take, the handler's first issue at its vector's address, and its
  // first commit in the cycle after the frame check
  logic        stacked_take;
  logic [10:0] take_age_q;

  assign stacked_take = take_i && stack_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_age_q <= '0;
    end else begin
      take_age_q <= {take_age_q[9:0], stacked_take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_stacked_take_from_program : cover (stacked_take);
      cover_stacked_handler_at_vector :
      cover (take_age_q[6] && issue_cnt_i != 2'd0 && issue_pc_i == HANDLER);
      cover_last_frame_write : cover (take_age_q[9] && dtcm_write_i);
      cover_handler_commit_after_frame : cover (take_age_q[10] && commit_i);
    end
  end

endmodule
