// The restore tracker's PMP read check against the hart's own PMP unit, proved
// on the tracker alone with every input free. The two units are built exactly
// as the frame sequencer builds them, one per word of the doubleword.
module ams_stack_pmp_equal_props
  import ams_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = 16
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [PMP_ENTRIES-1:0][ 7:0] pmp_cfg_i,
    input logic [PMP_ENTRIES-1:0][31:0] pmp_addr_i,
    input logic [           31:0]       read_byte_addr_i,
    input logic                         good_i,
    input logic                         good_q_i,
    input logic [           31:0]       base_q_i,
    input logic                         allowed_i
);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Hart's check of both words
  logic [1:0] word_allow;

  for (genvar word = 0; word < 2; word++) begin : gen_pmp
    ams_pmp #(
        .ENTRIES(PMP_ENTRIES)
    ) u_pmp (
        .cfg_i        (pmp_cfg_i),
        .addr_i       (pmp_addr_i),
        .priv_i       (PRIV_M),
        .check_addr_i ({read_byte_addr_i[31:3], 1'(word), 2'b00}),
        .check_size_i (SIZE_WORD),
        .check_exec_i (1'b0),
        .check_read_i (1'b1),
        .check_write_i(1'b0),
        .allow_o      (word_allow[word])
    );
  end

  always_comb begin
    if (started) begin
      good_base_aligned : assert (!good_q_i || base_q_i[3:0] == 4'd0);
      allowed_equals_hart_pmp : assert (allowed_i == (good_i && word_allow == 2'b11));
    end
  end

endmodule
