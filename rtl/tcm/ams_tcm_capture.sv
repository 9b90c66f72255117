// ECC error capture of one TCM.
// The first report after a clear fills the capture register, and any report
// that finds it full, or loses to a higher one in the same cycle, sets
// overflow. Reports are ranked by their index, 0 highest. A report in the
// clear cycle counts as the first after the clear.
module ams_tcm_capture
  import ams_pkg::*;
#(
    parameter int unsigned NUM_REPORTS = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  tcm_ecc_report_t  reports_i  [NUM_REPORTS],
    input  logic             clear_i,
    output tcm_ecc_capture_t capture_o,
    output logic             corrected_o
);

  tcm_ecc_capture_t                   capture_q;
  tcm_ecc_capture_t                   capture_d;
  tcm_ecc_capture_t                   capture_base;
  // Corrected data is for the scrubber
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_ecc_report_t                    first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [NUM_REPORTS-1:0] report_valid;
  logic             [NUM_REPORTS-1:0] report_corrected;
  logic                               any_report;
  logic                               several_reports;

  always_comb begin
    for (int unsigned i = 0; i < NUM_REPORTS; i++) begin
      report_valid[i]     = reports_i[i].valid;
      report_corrected[i] = reports_i[i].valid && !reports_i[i].uncorrectable;
    end
  end

  // Highest ranked report
  always_comb begin
    first = '0;
    for (int i = NUM_REPORTS - 1; i >= 0; i--) begin
      if (reports_i[i].valid) begin
        first = reports_i[i];
      end
    end
  end

  assign any_report      = |report_valid;
  assign several_reports = !$onehot0(report_valid);

  // Clear, then capture
  always_comb begin
    capture_base = clear_i ? '0 : capture_q;
    capture_d    = capture_base;
    if (any_report) begin
      if (capture_base.valid) begin
        capture_d.overflow = 1'b1;
      end else begin
        capture_d.valid         = 1'b1;
        capture_d.uncorrectable = first.uncorrectable;
        capture_d.overflow      = several_reports;
        capture_d.addr          = first.addr;
        capture_d.syndrome      = first.syndrome;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (clear_i || any_report) begin
      capture_q <= capture_d;
    end
  end

  assign capture_o   = capture_q;
  assign corrected_o = |report_corrected;

endmodule
