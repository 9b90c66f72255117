// PMP configuration and address registers with their lock rules.
// A locked entry ignores writes to its configuration and its address, and a
// locked TOR entry also protects the address of the entry below it. Locks
// stay until reset.
module ams_csr_pmp_regs #(
    parameter int unsigned Entries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // One pmpcfg CSR holds four entries
    input logic [Entries/4-1:0] cfg_we_i,
    input logic [  Entries-1:0] addr_we_i,
    input logic [         31:0] wdata_i,

    output logic [Entries-1:0][ 7:0] cfg_o,
    output logic [Entries-1:0][31:0] addr_o
);

  localparam int unsigned CfgR = 0;
  localparam int unsigned CfgW = 1;
  localparam int unsigned CfgX = 2;
  localparam int unsigned CfgALsb = 3;
  localparam int unsigned CfgL = 7;
  localparam logic [1:0] ModeTor = 2'b01;
  localparam int unsigned AddrW = 30;
  localparam int unsigned EntriesPerCsr = 4;

  logic [Entries-1:0][      7:0] cfg_q;
  logic [Entries-1:0][AddrW-1:0] addr_q;
  logic [Entries-1:0]            locked;
  logic [Entries-1:0]            addr_locked;

  // Lock state
  for (genvar i = 0; i < Entries; i++) begin : g_lock
    assign locked[i] = cfg_q[i][CfgL];
    if (i + 1 < Entries) begin : g_tor_above
      assign addr_locked[i] = locked[i] || (locked[i+1] && (cfg_q[i+1][CfgALsb+:2] == ModeTor));
    end else begin : g_last
      assign addr_locked[i] = locked[i];
    end
  end

  // Configuration: W without R is stored as W clear, bits 6:5 stay zero
  for (genvar i = 0; i < Entries; i++) begin : g_cfg
    logic [7:0] cfg_wdata;
    logic [7:0] cfg_legal;

    assign cfg_wdata = wdata_i[8*(i%EntriesPerCsr)+:8];

    always_comb begin
      cfg_legal             = '0;
      cfg_legal[CfgR]       = cfg_wdata[CfgR];
      cfg_legal[CfgW]       = cfg_wdata[CfgW] && cfg_wdata[CfgR];
      cfg_legal[CfgX]       = cfg_wdata[CfgX];
      cfg_legal[CfgALsb+:2] = cfg_wdata[CfgALsb+:2];
      cfg_legal[CfgL]       = cfg_wdata[CfgL];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i] <= '0;
      end else if (cfg_we_i[i/EntriesPerCsr] && !locked[i]) begin
        cfg_q[i] <= cfg_legal;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[i] <= '0;
      end else if (addr_we_i[i] && !addr_locked[i]) begin
        addr_q[i] <= wdata_i[AddrW-1:0];
      end
    end

    assign cfg_o[i]  = cfg_q[i];
    assign addr_o[i] = 32'(addr_q[i]);
  end

endmodule
