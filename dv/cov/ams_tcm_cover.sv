// Cover points of the TCM subsystem

// ITCM arbitration and reset
module ams_itcm_cover
  import ams_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            hart_block_i,
    input logic            init_done_o,
    input logic            slot_i,
    input itcm_fetch_req_t fetch_req_i,
    input tcm_req_t        data_req_i,
    input tcm_req_t        slave_req_i,
    input tcm_req_t        scrub_req
);
  logic [ITCM_WORD_AW-1:0] data_word;
  logic [ITCM_WORD_AW-1:0] slave_word;
  logic [ITCM_WORD_AW-1:0] scrub_word;
  logic                    any_req;

  assign data_word  = data_req_i.addr[ITCM_WORD_AW-1:0];
  assign slave_word = slave_req_i.addr[ITCM_WORD_AW-1:0];
  assign scrub_word = scrub_req.addr[ITCM_WORD_AW-1:0];
  assign any_req    = fetch_req_i.req || data_req_i.req || slave_req_i.req;

  // A fetch reads an even word, an odd word or both
  function automatic logic fetch_reads(itcm_fetch_req_t fetch, logic [ITCM_WORD_AW-1:0] word);
    return fetch.req && ((fetch.even_en && !word[0] && fetch.even_addr == word[ITCM_WORD_AW-1:1])
        || (fetch.odd_en && word[0] && fetch.odd_addr == word[ITCM_WORD_AW-1:1]));
  endfunction

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Requesters on one word
  fetch_data_same_word :
  cover property (data_req_i.req && fetch_reads(fetch_req_i, data_word));
  fetch_slave_same_word :
  cover property (slave_req_i.req && fetch_reads(fetch_req_i, slave_word));
  fetch_scrub_same_word :
  cover property (scrub_req.req && fetch_reads(fetch_req_i, scrub_word));
  data_slave_same_word :
  cover property (data_req_i.req && slave_req_i.req && data_word == slave_word);
  data_scrub_same_word :
  cover property (data_req_i.req && scrub_req.req && data_word == scrub_word);
  slave_scrub_same_word :
  cover property (slave_req_i.req && scrub_req.req && slave_word == scrub_word);

  // Initializer and reset
  request_first_cycle_after_init : cover property ($rose(init_done_o) && any_req);
  request_during_init : cover property (!init_done_o && any_req);
  hart_request_blocked : cover property (hart_block_i && (fetch_req_i.req || data_req_i.req));

  // Slot cycles
  slot_with_slave_request : cover property (slot_i && slave_req_i.req);
  slot_without_slave_request : cover property (slot_i && !slave_req_i.req);

  // The reset edge itself, so no disable here
  reset_in_traffic :
  cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && $past(rst_ni) && $past(any_req));
endmodule

// DTCM arbitration and reset
module ams_dtcm_cover
  import ams_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     hart_block_i,
    input logic     init_done_o,
    input logic     slot_i,
    input tcm_req_t data_req_i,
    input tcm_req_t slave_req_i,
    input tcm_req_t scrub_req
);
  logic [DTCM_WORD_AW-1:0] data_word;
  logic [DTCM_WORD_AW-1:0] slave_word;
  logic [DTCM_WORD_AW-1:0] scrub_word;
  logic                    any_req;

  assign data_word  = data_req_i.addr[DTCM_WORD_AW-1:0];
  assign slave_word = slave_req_i.addr[DTCM_WORD_AW-1:0];
  assign scrub_word = scrub_req.addr[DTCM_WORD_AW-1:0];
  assign any_req    = data_req_i.req || slave_req_i.req;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Requesters on one word
  data_slave_same_word :
  cover property (data_req_i.req && slave_req_i.req && data_word == slave_word);
  data_scrub_same_word :
  cover property (data_req_i.req && scrub_req.req && data_word == scrub_word);
  slave_scrub_same_word :
  cover property (slave_req_i.req && scrub_req.req && slave_word == scrub_word);

  // Initializer and reset
  request_first_cycle_after_init : cover property ($rose(init_done_o) && any_req);
  request_during_init : cover property (!init_done_o && any_req);
  hart_request_blocked : cover property (hart_block_i && data_req_i.req);

  // Slot cycles
  slot_with_slave_request : cover property (slot_i && slave_req_i.req);
  slot_without_slave_request : cover property (slot_i && !slave_req_i.req);

  reset_in_traffic :
  cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && $past(rst_ni) && $past(any_req));
endmodule

// Error reports of either TCM. Both TCMs bind this module, so its points
// count the reports of both.
module ams_tcm_ecc_cover
  import ams_pkg::*;
  import ams_secded_pkg::*;
#(
    parameter int unsigned NUM_REPORTS = 4
) (
    input logic            clk_i,
    input logic            rst_ni,
    input tcm_ecc_report_t reports[NUM_REPORTS]
);
  localparam int unsigned NO_POSITION = 127;

  // Bit position named by a single-bit syndrome: data bits 0 to 63, then the
  // check bits 64 to 71
  function automatic int unsigned error_position(logic [SECDED_CHECK_W-1:0] syndrome);
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      if (syndrome == SECDED_COLUMN[bit_index]) begin
        return bit_index;
      end
    end
    for (int unsigned bit_index = 0; bit_index < SECDED_CHECK_W; bit_index++) begin
      if (syndrome == SECDED_CHECK_W'(1) << bit_index) begin
        return SECDED_DATA_W + bit_index;
      end
    end
    return NO_POSITION;
  endfunction

  int unsigned position;

  covergroup cg_tcm_single_bit_position;
    corrected_position: coverpoint position {bins position[] = {[0 : SECDED_WORD_W - 1]};}
  endgroup

  cg_tcm_single_bit_position single_bit_position = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned index = 0; index < NUM_REPORTS; index++) begin
        if (reports[index].valid && !reports[index].uncorrectable) begin
          position = error_position(reports[index].syndrome);
          single_bit_position.sample();
        end
      end
    end
  end

  logic any_uncorrectable;

  always_comb begin
    any_uncorrectable = 1'b0;
    for (int unsigned index = 0; index < NUM_REPORTS; index++) begin
      any_uncorrectable |= reports[index].valid && reports[index].uncorrectable;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  double_error_detected : cover property (any_uncorrectable);
endmodule

// Scrubber of either TCM
module ams_tcm_scrub_cover
  import ams_pkg::*;
#(
    parameter int unsigned WORD_AW = TCM_WORD_AW
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               valid_q,
    input logic               gnt_i,
    input logic               write_valid_i,
    input logic [WORD_AW-1:0] write_addr_i,
    input logic [WORD_AW-1:0] addr_q
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  scrub_written : cover property (valid_q && gnt_i);
  scrub_dropped_by_write : cover property (valid_q && !gnt_i && write_valid_i && write_addr_i == addr_q);
endmodule

// Error capture of either TCM
module ams_tcm_capture_cover
  import ams_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             several_reports,
    input logic             clear_i,
    input logic             any_report,
    input tcm_ecc_capture_t capture_q,
    input tcm_ecc_capture_t capture_d
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  two_reports_one_cycle : cover property (several_reports);
  overflow_set : cover property (!capture_q.overflow && capture_d.overflow && (clear_i || any_report));
endmodule

// ITCM writes waiting for a slot, by arbiter mode
module ams_slot_counter_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_mode_i,
    input logic itcm_write_pending_i,
    input logic slot_o
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  itcm_write_waits_in_slot_mode : cover property (itcm_write_pending_i && !slot_o && slot_mode_i);
  itcm_write_waits_in_strict_mode : cover property (itcm_write_pending_i && !slot_o && !slot_mode_i);
endmodule

bind ams_itcm ams_itcm_cover u_itcm_cover (.*);
bind ams_dtcm ams_dtcm_cover u_dtcm_cover (.*);
bind ams_itcm ams_tcm_ecc_cover #(.NUM_REPORTS(4)) u_tcm_ecc_cover (.*);
bind ams_dtcm ams_tcm_ecc_cover #(.NUM_REPORTS(2)) u_tcm_ecc_cover (.*);
bind ams_tcm_scrub ams_tcm_scrub_cover #(.WORD_AW(WORD_AW)) u_tcm_scrub_cover (.*);
bind ams_tcm_capture ams_tcm_capture_cover u_tcm_capture_cover (.*);
bind ams_slot_counter ams_slot_counter_cover u_slot_counter_cover (.*);
