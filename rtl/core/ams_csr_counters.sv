// Cycle, retired-instruction and event counters.
// mcycle counts every cycle from the one in which run_i rises, frozen cycles
// included. minstret and the commit events count only in enabled cycles,
// while the TCM-side events (corrected errors, slave slots) count whenever
// they occur because they mostly fall in frozen cycles.
module ams_csr_counters
  import ams_pkg::*;
#(
    parameter int unsigned HpmCount = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic run_i,

    // mcountinhibit: CY bit 0, IR bit 2, HPM3 to HPM6 bits 3 to 6
    input logic         [6:0] inhibit_i,
    input logic         [1:0] retire_cnt_i,
    input perf_events_t       events_i,

    // Writes of one half, applied at the end of the cycle
    input logic [         1:0]      mcycle_we_i,
    input logic [         1:0]      minstret_we_i,
    input logic [HpmCount-1:0][1:0] hpm_we_i,
    input logic [        31:0]      wdata_i,

    output logic [        63:0]       mcycle_o,
    output logic [        63:0]       minstret_o,
    output logic [HpmCount-1:0][63:0] hpm_o
);

  localparam int unsigned InhibitCy = 0;
  localparam int unsigned InhibitIr = 2;
  localparam int unsigned InhibitHpm = 3;
  localparam int unsigned Lo = 0;
  localparam int unsigned Hi = 1;

  // Next value of a counter: the written half takes the written value, the
  // other half takes the counted one
  function automatic logic [63:0] next_count(logic [63:0] count, logic [63:0] increment,
                                             logic [1:0] write, logic [31:0] wdata);
    logic [63:0] counted;
    counted = count + increment;
    return {write[Hi] ? wdata : counted[63:32], write[Lo] ? wdata : counted[31:0]};
  endfunction

  // Cycle counter
  logic [63:0] mcycle_q;
  logic [63:0] mcycle_step;

  assign mcycle_step = 64'(run_i && !inhibit_i[InhibitCy]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q <= '0;
    end else if (run_i || (|mcycle_we_i)) begin
      mcycle_q <= next_count(mcycle_q, mcycle_step, mcycle_we_i, wdata_i);
    end
  end

  // Retired instructions; the writing instruction itself is not counted
  logic [63:0] minstret_q;
  logic [63:0] minstret_step;

  assign minstret_step = (en_i && !inhibit_i[InhibitIr] && !(|minstret_we_i))
                         ? 64'(retire_cnt_i) : 64'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minstret_q <= '0;
    end else if (en_i) begin
      minstret_q <= next_count(minstret_q, minstret_step, minstret_we_i, wdata_i);
    end
  end

  // Events
  logic [HpmCount-1:0][63:0] hpm_event;
  logic [HpmCount-1:0][63:0] hpm_step;
  logic [HpmCount-1:0][63:0] hpm_q;

  assign hpm_event[0] = 64'(en_i && events_i.btic_miss);
  assign hpm_event[1] = en_i ? 64'(events_i.ex_redirect) : 64'd0;
  assign hpm_event[2] = 64'(events_i.ecc_corrected);
  assign hpm_event[3] = 64'(events_i.slot_used);

  for (genvar i = 0; i < HpmCount; i++) begin : g_hpm
    assign hpm_step[i] = inhibit_i[InhibitHpm+i] ? 64'd0 : hpm_event[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hpm_q[i] <= '0;
      end else begin
        hpm_q[i] <= next_count(hpm_q[i], hpm_step[i], hpm_we_i[i], wdata_i);
      end
    end
  end

  assign mcycle_o   = mcycle_q;
  assign minstret_o = minstret_q;
  assign hpm_o      = hpm_q;

endmodule
