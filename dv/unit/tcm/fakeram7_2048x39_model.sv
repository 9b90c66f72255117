// Simulation model of the 2048x39 SRAM macro: one port, synchronous read,
// read data held until the next read, random start contents
module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  localparam int unsigned WORDS = 2048;

  logic [38:0] mem  [WORDS];
  logic [38:0] rd_q;

  initial begin
    for (int unsigned i = 0; i < WORDS; i++) begin
      mem[i] = 39'({$urandom(), $urandom()});
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_q <= mem[addr_in];
      end
    end
  end

  assign rd_out = rd_q;

endmodule
