// BTIC stand-in that never hits, for the ordering proof of the read path.
// Whether a fill is free is left to the prover, so a miss may wait in IF1.
module ams_btic
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned ENTRIES = BTIC_ENTRIES_DEFAULT,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        en_i,
    input  logic                        lookup_valid_i,
    input  logic          [       31:1] lookup_target_i,
    input  logic                        lookup_take_i,
    output logic                        lookup_hit_o,
    output logic                        fill_free_o,
    output btic_supply_t                supply_o,
    input  logic          [        1:0] collect_valid_i,
    input  fetch_packet_t [        1:0] collect_packet_i,
    input  logic          [       31:1] collect_target_i,
    input  logic                        stream_end_i,
    input  btic_notice_t                notice_i,
    input  logic                        target_issued_i,
    input  logic                        slave_flush_i,
    input  logic          [INDEX_W-1:0] csr_index_i,
    input  logic                        csr_we_i,
    input  logic          [       31:0] csr_wdata_i,
    output logic          [       31:0] csr_rdata_o
);

  // Left undriven on purpose: the proof flow makes them free in every cycle
  logic        free_fill;
  logic [31:0] free_csr_rdata;

  assign lookup_hit_o = 1'b0;
  assign fill_free_o  = free_fill;
  assign supply_o     = '0;
  assign csr_rdata_o  = free_csr_rdata;

endmodule
