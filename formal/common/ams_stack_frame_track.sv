// What a stacked interrupt entry must do cycle by cycle, worked out from the
// architectural state alone, for the frame proof and its simulator form.
// Age bit k is set in cycle w + 1 + k of a stacked take in w. The frame write
// due in that cycle is DW k, and the state the take leaves is read in w + 1.
// The state before the take is the CSRs' with a write of the take cycle
// applied, since WB may commit a CSR write in the cycle it takes.
module ams_stack_frame_track
  import ams_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = STACK_PMP_ENTRIES
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      freeze_i,
    input logic                                      take_i,
    input logic                                      en_before_i,
    input entry_before_t                             before_i,
    input logic                                      mpie_i,
    input logic          [            1:0]           mpp_i,
    input logic          [           31:0]           mepc_i,
    input logic          [           31:0]           mscratch_i,
    input logic          [            3:0]           saved_level_i,
    input logic          [            7:0]           fcsr_i,
    input logic          [   NUM_REGS-1:1][XLEN-1:0] regs_i,
    input logic          [PMP_ENTRIES-1:0][     7:0] pmp_cfg_i,
    input logic          [PMP_ENTRIES-1:0][    31:0] pmp_addr_i,
    input logic                                      vector_fault_i,

    output logic                             stack_take_o,
    output logic          [STACK_DWORDS-1:0] age_o,
    output logic                             write_due_o,
    output logic                             write_expected_o,
    output logic          [ TCM_WORD_AW-1:0] write_addr_o,
    output logic          [  TCM_WORD_W-1:0] write_word_o,
    output logic                             x2_write_o,
    output logic          [            31:0] base_first_o,
    output logic                             good_o,
    output logic          [            31:0] base_o,
    output logic          [            31:0] x2_before_o,
    output logic          [            31:0] mscratch_before_o,
    output logic                             frame_before_o,
    output logic                             from_user_o,
    output logic                             vector_restore_o,
    output logic                             fault_taken_o,
    output logic          [            31:0] fault_tval_o,
    output logic                             fault_due_o,
    output logic          [            31:0] fault_tval_due_o,
    // Held state, for the induction helpers
    output entry_before_t                    before_o,
    output logic                             stopped_o,
    output logic                             denied_o,
    output logic          [            31:0] denied_addr_o,
    output logic          [             7:0] fcsr_o,
    output logic                             vector_stop_o
);

  localparam int unsigned FRAME_CHECK = STACK_DWORDS - 1;

  // Stacked takes of the last ten cycles
  logic [STACK_DWORDS-1:0] age_q;
  logic [            31:0] x2;

  assign stack_take_o = take_i && en_before_i;
  assign x2           = regs_i[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= {age_q[STACK_DWORDS-2:0], stack_take_o};
    end
  end

  assign age_o = age_q;

  // State before the take
  entry_before_t before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else if (stack_take_o) begin
      before_q <= before_i;
    end
  end

  // Base from x2, or mscratch when the take came from U-mode
  logic base_first_good;

  assign base_first_o    = ((mpp_i == MODE_USER) ? mscratch_i : x2) - STACK_FRAME_BYTES;
  assign base_first_good = base_good(base_first_o, DTCM_BASE, DTCM_BYTES);

  // Held from the cycle after the take
  logic [7:0] fcsr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_o            <= '0;
      good_o            <= 1'b0;
      x2_before_o       <= '0;
      mscratch_before_o <= '0;
      from_user_o       <= 1'b0;
      fcsr_q            <= '0;
    end else if (age_q[0]) begin
      base_o            <= base_first_o;
      good_o            <= base_first_good;
      x2_before_o       <= x2;
      mscratch_before_o <= mscratch_i;
      from_user_o       <= mpp_i == MODE_USER;
      fcsr_q            <= fcsr_i;
    end
  end

  logic [31:0] base_now;
  logic        good_now;

  assign base_now = age_q[0] ? base_first_o : base_o;
  assign good_now = age_q[0] ? base_first_good : good_o;

  // Frame PMP check, a machine-mode store of both words, written here from
  // the privileged specification rather than taken from the hart's checker
  logic [STACK_DWORDS-1:0][1:0] word_allow;

  always_comb begin
    for (int unsigned dword = 0; dword < STACK_DWORDS; dword++) begin
      for (int unsigned word = 0; word < 2; word++) begin
        word_allow[dword][word] =
            pmp_machine_write(pmp_cfg_i, pmp_addr_i, base_now + 32'(8 * dword + 4 * word));
      end
    end
  end

  // Write due now
  logic [3:0] write_index;
  logic       write_allowed;

  always_comb begin
    write_due_o   = 1'b0;
    write_index   = '0;
    write_allowed = 1'b0;
    for (int unsigned dword = 0; dword < STACK_DWORDS; dword++) begin
      if (age_q[dword]) begin
        write_due_o   = 1'b1;
        write_index   = 4'(dword);
        write_allowed = &word_allow[dword];
      end
    end
  end

  logic        vector_stop_q;
  logic        denied_q;
  logic [31:0] denied_addr_q;
  logic        write_live;
  logic        deny_now;
  logic [31:0] write_byte_addr;

  assign write_live       = write_due_o && good_now && !denied_q && !vector_stop_q;
  assign deny_now         = write_live && !write_allowed;
  assign write_expected_o = write_live && write_allowed;
  assign write_byte_addr  = base_now + 32'(write_index) * 32'd8;
  assign write_addr_o     = TCM_WORD_AW'(write_byte_addr[14:3]);

  // A denial stops the frame, and a vector fault in the third cycle stops it
  // after DW2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_stop_q <= 1'b0;
      denied_q      <= 1'b0;
      denied_addr_q <= '0;
    end else if (stack_take_o) begin
      vector_stop_q <= 1'b0;
      denied_q      <= 1'b0;
    end else begin
      if (deny_now) begin
        denied_q      <= 1'b1;
        denied_addr_q <= write_byte_addr;
      end
      if (age_q[2] && vector_fault_i) begin
        vector_stop_q <= 1'b1;
      end
    end
  end

  // Doubleword due now
  entry_after_t after_take;
  logic [63:0] dword_expected;

  assign after_take.mpie        = mpie_i;
  assign after_take.mpp         = mpp_i;
  assign after_take.saved_level = saved_level_i;

  always_comb begin
    if (write_index == 4'd0) begin
      dword_expected = {status_word(after_take, before_q), mepc_i};
    end else if (write_index == 4'(FRAME_CHECK)) begin
      dword_expected = {32'd0, 24'd0, fcsr_q};
    end else begin
      dword_expected = {
        regs_i[high_register(32'(write_index))], regs_i[low_register(32'(write_index))]
      };
    end
  end

  ams_secded_enc u_enc (
      .data_i(dword_expected),
      .word_o(write_word_o)
  );

  // Only x2 is written in the cycle after the take, and only with a good base
  assign x2_write_o = age_q[0] && base_first_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_restore_o <= 1'b0;
    end else begin
      vector_restore_o <= age_q[2] && vector_fault_i;
    end
  end

  // Frame fault in the first moving cycle after the frame check, seen in the
  // cycle after it. A bad base or a refusal before a vector fault still
  // gives one.
  logic fault_due_q;
  logic fault_bad_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_due_q      <= 1'b0;
      fault_taken_o    <= 1'b0;
      fault_bad_base_q <= 1'b0;
      fault_tval_o     <= '0;
    end else begin
      fault_taken_o <= fault_due_q && !freeze_i;
      if (age_q[FRAME_CHECK] && (!good_o || denied_q || deny_now)) begin
        fault_due_q      <= 1'b1;
        fault_bad_base_q <= !good_o;
      end else if (!freeze_i) begin
        fault_due_q <= 1'b0;
      end
      if (fault_due_q && !freeze_i) begin
        fault_tval_o <= fault_bad_base_q ? base_o : denied_addr_q;
      end
    end
  end

  assign fault_due_o      = fault_due_q;
  assign frame_before_o   = before_q.frame;
  assign before_o         = before_q;
  assign stopped_o        = denied_q || vector_stop_q;
  assign denied_o         = denied_q;
  assign denied_addr_o    = denied_addr_q;
  assign fcsr_o           = fcsr_q;
  assign vector_stop_o    = vector_stop_q;
  assign fault_tval_due_o = fault_bad_base_q ? base_o : denied_addr_q;

endmodule
