// Physical memory protection check of one access.
// Every entry compares the access's word address with its region at once
// (TOR bounds, the NA4 word or the NAPOT prefix), and the lowest-numbered
// matching entry decides through a priority select. M-mode is refused only by
// a locked entry that lacks the permission, and U-mode needs a matching entry.
module ams_pmp
  import ams_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic  [ENTRIES-1:0][ 7:0] cfg_i,
    input logic  [ENTRIES-1:0][31:0] addr_i,
    input priv_e                     priv_i,

    // Access, naturally aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] check_addr_i,
    input logic [ 1:0] check_size_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        check_exec_i,
    input logic        check_read_i,
    input logic        check_write_i,

    output logic allow_o
);

  localparam int unsigned AddrW = 32;

  typedef enum logic [1:0] {
    MODE_OFF   = 2'd0,
    MODE_TOR   = 2'd1,
    MODE_NA4   = 2'd2,
    MODE_NAPOT = 2'd3
  } mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    mode_e      mode;
    logic       exec;
    logic       write;
    logic       read;
  } entry_cfg_t;

  // The grain is one word and every access is naturally aligned and at most a
  // word wide, so an access lies in one word. It is then either wholly inside
  // or wholly outside every region, which is why the size and the two low
  // address bits take no part and no partial match can occur.
  logic [AddrW-1:0] word_addr;
  assign word_addr = {2'b00, check_addr_i[31:2]};

  logic               priv_m;
  logic [ENTRIES-1:0] below_top;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] entry_allow;

  assign priv_m = priv_i == PRIV_M;

  // Region compares, all entries in parallel
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    // Bits 6:5 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    entry_cfg_t             cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   above_base;
    logic                   tor_match;
    logic                   na4_match;
    logic                   napot_match;
    logic       [AddrW-1:0] napot_ignore;
    logic                   permitted;

    assign cfg = entry_cfg_t'(cfg_i[i]);

    assign below_top[i] = word_addr < addr_i[i];

    // The base of a TOR entry is the top of the entry below, 0 for entry 0
    if (i == 0) begin : g_base_zero
      assign above_base = 1'b1;
    end else begin : g_base_below
      assign above_base = !below_top[i-1];
    end
    assign tor_match = above_base && below_top[i];

    assign na4_match = word_addr == addr_i[i];

    // NAPOT ignores the trailing ones of pmpaddr and the zero above them
    assign napot_ignore[0] = 1'b1;
    for (genvar b = 1; b < AddrW; b++) begin : g_napot_bit
      assign napot_ignore[b] = &addr_i[i][b-1:0];
    end
    assign napot_match = &((word_addr ~^ addr_i[i]) | napot_ignore);

    always_comb begin
      unique case (cfg.mode)
        MODE_TOR:   match[i] = tor_match;
        MODE_NA4:   match[i] = na4_match;
        MODE_NAPOT: match[i] = napot_match;
        default:    match[i] = 1'b0;
      endcase
    end

    // Permission of the entry, ready before the compares settle
    assign permitted = (!check_exec_i || cfg.exec)
                    && (!check_read_i || cfg.read)
                    && (!check_write_i || cfg.write);
    assign entry_allow[i] = permitted || (priv_m && !cfg.lock);
  end

  // Lowest-numbered match wins
  logic [ENTRIES-1:0] winner;
  logic               any_match;

  assign winner[0] = match[0];
  for (genvar i = 1; i < ENTRIES; i++) begin : g_priority
    assign winner[i] = match[i] && !(|match[i-1:0]);
  end
  assign any_match = |match;

  assign allow_o   = any_match ? |(winner & entry_allow) : priv_m;

endmodule
