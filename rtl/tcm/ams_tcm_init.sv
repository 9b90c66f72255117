// TCM initializer: writes one word of every bank a cycle after reset
module ams_tcm_init #(
    parameter int unsigned WORD_AW = ams_pkg::ITCM_BANK_AW
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic               busy_o,
    output logic [WORD_AW-1:0] addr_o,
    output logic               done_o
);

  localparam logic [WORD_AW-1:0] LAST_ADDR = '1;

  logic               busy_q;
  logic [WORD_AW-1:0] addr_q;

  // The initializer holds the banks from reset on, so the first write lands
  // on the first clock edge after rst_ni is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      addr_q <= '0;
    end else if (busy_q) begin
      busy_q <= addr_q != LAST_ADDR;
      addr_q <= addr_q + WORD_AW'(1);
    end
  end

  assign busy_o = busy_q;
  assign addr_o = addr_q;
  assign done_o = !busy_q;

endmodule
