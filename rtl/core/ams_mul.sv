// Two-stage 32x32 multiplier for mul, mulh, mulhsu and mulhu.
// Operands are taken at the end of EX with their sign bits, so every op is a
// 33x33 signed product. In MEM each operand is split into a signed high and an
// unsigned low half and four partial products are formed. In WB the partial
// products are summed and the low or high word is selected, combinationally.
module ams_mul
  import ams_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              valid_ex_i,
    input  muldiv_op_e        op_ex_i,
    input  logic       [31:0] a_ex_i,
    input  logic       [31:0] b_ex_i,
    output logic              valid_wb_o,
    output logic       [31:0] result_wb_o
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned HIGH_W = HALF_W + 1;
  localparam int unsigned PRODUCT_W = 64;

  typedef struct packed {
    logic [32:0] a;
    logic [32:0] b;
    logic        high;
  } operands_t;

  typedef struct packed {
    logic [2*HALF_W-1:0] low_low;
    logic [2*HIGH_W-1:0] low_high;
    logic [2*HIGH_W-1:0] high_low;
    logic [2*HIGH_W-1:0] high_high;
    logic                high;
  } partials_t;

  operands_t operands_ex;
  operands_t operands_mem_q;
  partials_t partials_mem;
  partials_t partials_wb_q;
  logic      valid_mem_q;
  logic      valid_wb_q;

  // EX: sign extension by op
  assign operands_ex.a = {(op_ex_i == MD_MULH || op_ex_i == MD_MULHSU) & a_ex_i[31], a_ex_i};
  assign operands_ex.b = {(op_ex_i == MD_MULH) & b_ex_i[31], b_ex_i};
  assign operands_ex.high = op_ex_i != MD_MUL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_mem_q <= 1'b0;
      valid_wb_q  <= 1'b0;
    end else if (en_i) begin
      valid_mem_q <= valid_ex_i;
      valid_wb_q  <= valid_mem_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_ex_i) begin
      operands_mem_q <= operands_ex;
    end
  end

  // MEM: four partial products
  logic signed [HIGH_W-1:0] a_high_mem;
  logic signed [HIGH_W-1:0] b_high_mem;
  logic signed [HIGH_W-1:0] a_low_mem;
  logic signed [HIGH_W-1:0] b_low_mem;

  assign a_high_mem = operands_mem_q.a[32:HALF_W];
  assign b_high_mem = operands_mem_q.b[32:HALF_W];
  assign a_low_mem = {1'b0, operands_mem_q.a[HALF_W-1:0]};
  assign b_low_mem = {1'b0, operands_mem_q.b[HALF_W-1:0]};

  assign partials_mem.low_low = operands_mem_q.a[HALF_W-1:0] * operands_mem_q.b[HALF_W-1:0];
  assign partials_mem.low_high = a_low_mem * b_high_mem;
  assign partials_mem.high_low = a_high_mem * b_low_mem;
  assign partials_mem.high_high = a_high_mem * b_high_mem;
  assign partials_mem.high = operands_mem_q.high;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_mem_q) begin
      partials_wb_q <= partials_mem;
    end
  end

  // WB: final add
  logic [PRODUCT_W-1:0] product_wb;

  assign product_wb = PRODUCT_W'(partials_wb_q.low_low) + (PRODUCT_W'($signed(
      partials_wb_q.low_high
  )) << HALF_W) + (PRODUCT_W'($signed(
      partials_wb_q.high_low
  )) << HALF_W) + (PRODUCT_W'($signed(
      partials_wb_q.high_high
  )) << (2 * HALF_W));

  assign valid_wb_o = valid_wb_q;
  assign result_wb_o = partials_wb_q.high ? product_wb[63:32] : product_wb[31:0];

endmodule
