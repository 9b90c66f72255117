// TCM arbiter.
// Exactly one requester owns the TCM in a cycle, and the grant is made in the
// request cycle. Priority: initializer, slave port in its slot, core data,
// fetch, slave port outside its slot, scrubber. Hart requests are ignored
// while hart_block_i is high.
module ams_tcm_arb (
    input  logic init_busy_i,
    input  logic slot_i,
    input  logic hart_block_i,
    input  logic fetch_req_i,
    input  logic data_req_i,
    input  logic slave_req_i,
    input  logic scrub_req_i,
    output logic fetch_gnt_o,
    output logic data_gnt_o,
    output logic slave_gnt_o,
    output logic scrub_gnt_o
);

  logic free;
  logic slave_slot;
  logic fetch_valid;
  logic data_valid;

  assign free        = !init_busy_i;
  assign slave_slot  = slave_req_i && slot_i;
  assign fetch_valid = fetch_req_i && !hart_block_i;
  assign data_valid  = data_req_i && !hart_block_i;

  assign data_gnt_o  = free && !slave_slot && data_valid;
  assign fetch_gnt_o = free && !slave_slot && !data_valid && fetch_valid;
  assign slave_gnt_o = free && slave_req_i && (slot_i || (!data_valid && !fetch_valid));
  assign scrub_gnt_o = free && !slave_req_i && !data_valid && !fetch_valid && scrub_req_i;

endmodule
