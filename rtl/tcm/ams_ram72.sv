// 72-bit single-port RAM wrapper.
// Synthesis builds every row of 2048 words from two 39-bit macros side by
// side and picks the row of a read with a select registered on the read.
// Simulation uses a behavioral array that starts from random contents and
// gives testbenches backdoor access.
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

  localparam int unsigned WORD_W = 72;

`ifdef SYNTHESIS

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned MACRO_WORDS = ams_pkg::MACRO_WORDS;
  localparam int unsigned MACRO_AW = ams_pkg::MACRO_AW;
  localparam int unsigned MACRO_BITS = ams_pkg::MACRO_BITS;
  localparam int unsigned ROWS = WORDS / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned HIGH_BITS = WORD_W - MACRO_BITS;
  localparam int unsigned PAD_BITS = 2 * MACRO_BITS - WORD_W;

  if (ROWS * MACRO_WORDS != WORDS || ROWS == 0) begin : g_bad_words
    $error("ams_ram72: WORDS must be a multiple of the macro depth");
  end

  logic [      ROWS-1:0]                 row_en;
  logic [     ROW_W-1:0]                 row;
  logic [     ROW_W-1:0]                 read_row_q;
  logic [      ROWS-1:0][MACRO_BITS-1:0] row_rdata_low;
  logic [      ROWS-1:0][MACRO_BITS-1:0] row_rdata_high;
  logic [MACRO_BITS-1:0]                 macro_wdata_low;
  logic [MACRO_BITS-1:0]                 macro_wdata_high;

  // Row decode
  if (ROWS > 1) begin : g_rows
    assign row = addr_i[ADDR_W-1:MACRO_AW];
  end else begin : g_one_row
    assign row = '0;
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_en[r] = en_i && (row == ROW_W'(r));
    end
  end

  // The select follows reads only, like the macro outputs, and needs no
  // reset because nothing reads rdata_o before a read.
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      read_row_q <= row;
    end
  end

  assign macro_wdata_low  = wdata_i[MACRO_BITS-1:0];
  assign macro_wdata_high = {{PAD_BITS{1'b0}}, wdata_i[WORD_W-1:MACRO_BITS]};

  // Macros, two per row
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    fakeram7_2048x39 u_macro_low (
        .clk   (clk_i),
        .ce_in (row_en[r]),
        .we_in (we_i),
        .addr_in(addr_i[MACRO_AW-1:0]),
        .wd_in (macro_wdata_low),
        .rd_out(row_rdata_low[r])
    );

    fakeram7_2048x39 u_macro_high (
        .clk   (clk_i),
        .ce_in (row_en[r]),
        .we_in (we_i),
        .addr_in(addr_i[MACRO_AW-1:0]),
        .wd_in (macro_wdata_high),
        .rd_out(row_rdata_high[r])
    );
  end

  // Read row select
  assign rdata_o = {row_rdata_high[read_row_q][HIGH_BITS-1:0], row_rdata_low[read_row_q]};

`else

  logic [WORD_W-1:0] mem[WORDS];
  logic [WORD_W-1:0] rdata_q;

  // Random start, so the simulator seed decides the contents
  initial begin
    for (int unsigned i = 0; i < WORDS; i++) begin
      mem[i] = WORD_W'({$urandom(), $urandom(), $urandom()});
    end
  end

  // Plain always rather than always_ff, because the backdoor functions write
  // mem as well.
  always @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // Backdoor access, indices wider than the array
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void backdoor_write(int unsigned index, logic [WORD_W-1:0] word);
    mem[index] = word;
  endfunction

  function automatic logic [WORD_W-1:0] backdoor_read(int unsigned index);
    return mem[index];
  endfunction

  function automatic void flip_bit(int unsigned index, int unsigned bit_index);
    mem[index][bit_index] = !mem[index][bit_index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
