// SECDED decoder: syndrome and correction in one
module ams_secded_dec
  import ams_secded_pkg::*;
(
    input  logic [ SECDED_WORD_W-1:0] word_i,
    output logic [ SECDED_DATA_W-1:0] data_o,
    output logic [SECDED_CHECK_W-1:0] syndrome_o,
    output logic                      corrected_o,
    output logic                      uncorrectable_o
);

  logic [SECDED_CHECK_W-1:0] syndrome;

  ams_secded_syndrome u_syndrome (
      .word_i    (word_i),
      .syndrome_o(syndrome)
  );

  ams_secded_correct u_correct (
      .word_i         (word_i),
      .syndrome_i     (syndrome),
      .data_o         (data_o),
      .corrected_o    (corrected_o),
      .uncorrectable_o(uncorrectable_o)
  );

  assign syndrome_o = syndrome;

endmodule
