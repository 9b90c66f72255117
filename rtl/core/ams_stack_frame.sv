// Frame doubleword select and SECDED code
module ams_stack_frame
  import ams_pkg::*;
(
    input  logic          [FRAME_INDEX_W-1:0]           index_i,
    // Only the caller-saved registers are picked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [     NUM_REGS-1:1][XLEN-1:0] regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [             31:0]           mepc_i,
    input  frame_status_t                               status_i,
    input  logic          [              7:0]           fcsr_i,
    output logic          [   TCM_WORD_W-1:0]           write_word_o,
    input  logic          [   TCM_WORD_W-1:0]           read_word_i,
    output logic          [   TCM_DATA_W-1:0]           read_data_o,
    output logic          [  TCM_CHECK_W-1:0]           read_syndrome_o,
    output logic                                        read_corrected_o,
    output logic                                        read_uncorrectable_o
);

  logic [TCM_DATA_W-1:0] write_data;

  // Doubleword select, low word at the lower address
  always_comb begin
    write_data = '0;
    if (index_i == FRAME_INDEX_W'(FRAME_DW_STATUS)) begin
      write_data = {status_i, mepc_i};
    end else if (index_i == FRAME_INDEX_W'(FRAME_DW_FCSR)) begin
      write_data = TCM_DATA_W'(fcsr_i);
    end else begin
      for (int unsigned dw = FRAME_DW_FIRST_REG; dw <= FRAME_DW_LAST_REG; dw++) begin
        if (index_i == FRAME_INDEX_W'(dw)) begin
          write_data = {regs_i[FRAME_REG_HIGH[dw]], regs_i[FRAME_REG_LOW[dw]]};
        end
      end
    end
  end

  ams_secded_enc u_secded_enc (
      .data_i(write_data),
      .word_o(write_word_o)
  );

  ams_secded_dec u_secded_dec (
      .word_i         (read_word_i),
      .data_o         (read_data_o),
      .syndrome_o     (read_syndrome_o),
      .corrected_o    (read_corrected_o),
      .uncorrectable_o(read_uncorrectable_o)
  );

endmodule
