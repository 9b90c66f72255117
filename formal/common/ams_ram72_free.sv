// RAM wrapper for proofs: every read returns an unconstrained word
module ams_ram72 #(
    parameter int unsigned WORDS = 4096
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [             71:0] wdata_i,
    output logic [             71:0] rdata_o
);

  // Left undriven on purpose: the proof flow turns undriven nets into
  // inputs that take any value in every cycle
  logic [71:0] free_rdata;

  assign rdata_o = free_rdata;

endmodule
