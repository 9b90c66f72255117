// Simulation model of the ASAP7 2048x39 SRAM macro for gate-level runs
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  // Contents start unknown, as in silicon
  logic [38:0] mem[2048];

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || $isunknown(addr_in)))) begin
      // A control pin that is unknown corrupts the macro
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int i = 0; i < 2048; i++) mem[i] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
