// Integer register file: 31 flop registers, x0 reads zero.
// Five combinational read ports serve both pipes' two operands and the third
// operand of a float multiply-add, and two write ports take WB of pipe 0 and
// pipe 1. A write becomes visible the cycle after it, so the back end
// bypasses same-cycle write-back itself. The stacking sequencer reads its
// fixed registers straight from the flops.
module ams_regfile
  import ams_pkg::*;
#(
    parameter int unsigned NUM_READ = 5
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [NUM_READ-1:0][REG_AW-1:0] raddr_i,
    output logic [NUM_READ-1:0][  XLEN-1:0] rdata_o,
    input  logic [         1:0]             we_i,
    input  logic [         1:0][REG_AW-1:0] waddr_i,
    input  logic [         1:0][  XLEN-1:0] wdata_i,
    output logic [NUM_REGS-1:1][  XLEN-1:0] regs_o
);

  localparam int unsigned NUM_WRITE = 2;

  logic [NUM_REGS-1:1][XLEN-1:0] regs_q;
  logic [NUM_REGS-1:1][XLEN-1:0] regs_d;
  logic [NUM_REGS-1:1]           regs_en;
  logic [NUM_REGS-1:0][XLEN-1:0] regs_read;

  // Write decode
  always_comb begin
    for (int unsigned reg_index = 1; reg_index < NUM_REGS; reg_index++) begin
      regs_en[reg_index] = 1'b0;
      regs_d[reg_index]  = wdata_i[0];
      for (int unsigned port = 0; port < NUM_WRITE; port++) begin
        if (we_i[port] && (waddr_i[port] == REG_AW'(reg_index))) begin
          regs_en[reg_index] = 1'b1;
          regs_d[reg_index]  = wdata_i[port];
        end
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      for (int unsigned reg_index = 1; reg_index < NUM_REGS; reg_index++) begin
        if (regs_en[reg_index]) begin
          regs_q[reg_index] <= regs_d[reg_index];
        end
      end
    end
  end

  // Read ports
  assign regs_read = {regs_q, XLEN'(0)};
  assign regs_o    = regs_q;

  for (genvar port = 0; port < NUM_READ; port++) begin : gen_read
    assign rdata_o[port] = regs_read[raddr_i[port]];
  end

endmodule
