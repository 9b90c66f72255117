// SECDED stand-ins for proofs about the fetch path. The check field of a word
// is taken as its syndrome, and the syndrome's two low bits as the flags, so
// a free word can give every corrected data and flag combination that a
// real word can, and a word with a zero check field passes unchanged.
module ams_secded_syndrome
  import ams_secded_pkg::*;
(
    input  logic [ SECDED_WORD_W-1:0] word_i,
    output logic [SECDED_CHECK_W-1:0] syndrome_o
);

  assign syndrome_o = word_i[SECDED_WORD_W-1:SECDED_DATA_W];

endmodule

module ams_secded_correct
  import ams_secded_pkg::*;
(
    input  logic [ SECDED_WORD_W-1:0] word_i,
    input  logic [SECDED_CHECK_W-1:0] syndrome_i,
    output logic [ SECDED_DATA_W-1:0] data_o,
    output logic                      corrected_o,
    output logic                      uncorrectable_o
);

  assign data_o          = word_i[SECDED_DATA_W-1:0];
  assign corrected_o     = syndrome_i[0];
  assign uncorrectable_o = syndrome_i[1] && !syndrome_i[0];

endmodule
