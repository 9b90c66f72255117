// SECDED correction from a syndrome.
// A syndrome equal to a data column flips that data bit, a syndrome of weight
// one names a check bit and leaves the data alone, and every other non-zero
// syndrome is uncorrectable. Both single-bit cases raise corrected_o.
module ams_secded_correct
  import ams_secded_pkg::*;
(
    // Check bits pass through the syndrome only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ SECDED_WORD_W-1:0] word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [SECDED_CHECK_W-1:0] syndrome_i,
    output logic [ SECDED_DATA_W-1:0] data_o,
    output logic                      corrected_o,
    output logic                      uncorrectable_o
);

  logic [SECDED_DATA_W-1:0] flip;
  logic                     data_error;
  logic                     check_error;
  logic                     syndrome_zero;

  // Column match per data bit
  always_comb begin
    for (int unsigned i = 0; i < SECDED_DATA_W; i++) begin
      flip[i] = syndrome_i == SECDED_COLUMN[i];
    end
  end

  assign data_error      = |flip;
  assign check_error     = $onehot(syndrome_i);
  assign syndrome_zero   = syndrome_i == '0;

  assign data_o          = word_i[SECDED_DATA_W-1:0] ^ flip;
  assign corrected_o     = data_error || check_error;
  assign uncorrectable_o = !syndrome_zero && !data_error && !check_error;

endmodule
