// Multiplier and divider unit test
// Results are compared with the testbench's own arithmetic. Enable gaps are
// random, the divider's done cycle is checked in every cycle, and a divide is
// aborted in each of its cycles before a fresh one runs.
module tb_muldiv;
  import ams_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned DIVIDE_CYCLES = 17;

  logic              clk;
  logic              rst_n;

  logic              mul_en;
  logic              mul_valid_ex;
  muldiv_op_e        mul_op_ex;
  logic       [31:0] mul_a_ex;
  logic       [31:0] mul_b_ex;
  logic              mul_valid_wb;
  logic       [31:0] mul_result_wb;

  logic              div_en;
  logic              div_start;
  muldiv_op_e        div_op;
  logic       [31:0] div_a;
  logic       [31:0] div_b;
  logic              div_abort;
  logic              div_busy;
  logic              div_done;
  logic       [31:0] div_result;

  int                errors;
  int                mul_checked;
  int                div_checked;
  int                enable_percent;

  ams_mul u_mul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .en_i       (mul_en),
      .valid_ex_i (mul_valid_ex),
      .op_ex_i    (mul_op_ex),
      .a_ex_i     (mul_a_ex),
      .b_ex_i     (mul_b_ex),
      .valid_wb_o (mul_valid_wb),
      .result_wb_o(mul_result_wb)
  );

  ams_div u_div (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .en_i    (div_en),
      .start_i (div_start),
      .op_i    (div_op),
      .a_i     (div_a),
      .b_i     (div_b),
      .abort_i (div_abort),
      .busy_o  (div_busy),
      .done_o  (div_done),
      .result_o(div_result)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // Reference arithmetic
  function automatic logic [31:0] reference_mul(muldiv_op_e op, logic [31:0] a, logic [31:0] b);
    logic signed [63:0] signed_a;
    logic signed [63:0] signed_b;
    logic signed [63:0] unsigned_b;
    logic        [63:0] product;
    signed_a   = 64'($signed(a));
    signed_b   = 64'($signed(b));
    unsigned_b = $signed({32'd0, b});
    case (op)
      MD_MUL:    product = 64'(signed_a * signed_b);
      MD_MULH:   product = 64'(signed_a * signed_b);
      MD_MULHSU: product = 64'(signed_a * unsigned_b);
      default:   product = {32'd0, a} * {32'd0, b};
    endcase
    return (op == MD_MUL) ? product[31:0] : product[63:32];
  endfunction

  function automatic logic [31:0] reference_div(muldiv_op_e op, logic [31:0] a, logic [31:0] b);
    logic overflow;
    overflow = (a == 32'h8000_0000) && (b == 32'hffff_ffff);
    case (op)
      MD_DIV: begin
        if (b == 0) return 32'hffff_ffff;
        if (overflow) return 32'h8000_0000;
        return 32'($signed(a) / $signed(b));
      end
      MD_DIVU: begin
        if (b == 0) return 32'hffff_ffff;
        return a / b;
      end
      MD_REM: begin
        if (b == 0) return a;
        if (overflow) return 32'd0;
        return 32'($signed(a) % $signed(b));
      end
      default: begin
        if (b == 0) return a;
        return a % b;
      end
    endcase
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic logic random_enable();
    return $urandom_range(0, 99) < enable_percent;
  endfunction

  // Operand values: corners and powers of two
  logic [31:0] corners[$];

  function automatic void build_corners();
    corners = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0002,
        32'h0000_0003,
        32'h0000_0007,
        32'h0000_000a,
        32'hffff_ffff,
        32'hffff_fffe,
        32'hffff_fffd,
        32'h8000_0000,
        32'h8000_0001,
        32'h7fff_ffff,
        32'h7fff_fffe,
        32'h0000_ffff,
        32'hffff_0000,
        32'h5555_5555,
        32'haaaa_aaaa,
        32'h1234_5678,
        32'hdead_beef
    };
    for (int shift = 2; shift < 31; shift += 3) begin
      corners.push_back(32'd1 << shift);
      corners.push_back(-(32'd1 << shift));
      corners.push_back((32'd1 << shift) - 32'd1);
    end
  endfunction

  function automatic logic [31:0] random_operand();
    unique case ($urandom_range(
        0, 5
    ))
      0: return corners[$urandom_range(0, corners.size()-1)];
      1: return 32'($urandom_range(0, 255));
      2: return -32'($urandom_range(1, 255));
      3: return $urandom() >> $urandom_range(0, 31);
      default: return $urandom();
    endcase
  endfunction

  // Multiplier: a stream with valid and enable gaps against a two-stage model
  typedef struct {
    logic        valid;
    logic [31:0] value;
    muldiv_op_e  op;
    logic [31:0] a;
    logic [31:0] b;
  } mul_slot_t;

  mul_slot_t mul_model_mem;
  mul_slot_t mul_model_wb;

  task automatic mul_cycle(logic valid, muldiv_op_e op, logic [31:0] a, logic [31:0] b,
                           output logic taken);
    @(negedge clk);
    if (mul_valid_wb !== mul_model_wb.valid) begin
      fail($sformatf("mul valid_wb %b, expected %b", mul_valid_wb, mul_model_wb.valid));
    end else if (mul_model_wb.valid) begin
      mul_checked++;
      if (mul_result_wb !== mul_model_wb.value) begin
        fail($sformatf(
             "%s %08h %08h gave %08h, expected %08h",
             mul_model_wb.op.name(),
             mul_model_wb.a,
             mul_model_wb.b,
             mul_result_wb,
             mul_model_wb.value
             ));
      end
    end

    mul_en = random_enable();
    mul_valid_ex = valid;
    mul_op_ex = op;
    mul_a_ex = a;
    mul_b_ex = b;
    taken = mul_en;
    if (mul_en) begin
      mul_model_wb = mul_model_mem;
      mul_model_mem.valid = valid;
      mul_model_mem.value = reference_mul(op, a, b);
      mul_model_mem.op = op;
      mul_model_mem.a = a;
      mul_model_mem.b = b;
    end
  endtask

  task automatic mul_issue(muldiv_op_e op, logic [31:0] a, logic [31:0] b);
    logic taken;
    // Idle slots between multiplies
    while ($urandom_range(
        0, 3
    ) == 0) begin
      mul_cycle(1'b0, muldiv_op_e'($urandom_range(0, 3)), $urandom(), $urandom(), taken);
    end
    do begin
      mul_cycle(1'b1, op, a, b, taken);
    end while (!taken);
  endtask

  task automatic run_mul(int random_count);
    logic taken;
    mul_model_mem = '{valid: 1'b0, value: '0, op: MD_MUL, a: '0, b: '0};
    mul_model_wb  = mul_model_mem;
    for (int op = 0; op < 4; op++) begin
      foreach (corners[index_a]) begin
        foreach (corners[index_b]) begin
          mul_issue(muldiv_op_e'(op), corners[index_a], corners[index_b]);
        end
      end
    end
    for (int iteration = 0; iteration < random_count; iteration++) begin
      mul_issue(muldiv_op_e'($urandom_range(0, 3)), random_operand(), random_operand());
    end
    // Drain
    for (int cycle = 0; cycle < 8; cycle++) begin
      mul_cycle(1'b0, MD_MUL, '0, '0, taken);
    end
    $display("mul: %0d result checks", mul_checked);
  endtask

  // Divider: one divide, optionally aborted in enabled cycle s + abort_at
  task automatic divide(muldiv_op_e op, logic [31:0] a, logic [31:0] b, int abort_at);
    logic [31:0] expected;
    int          enabled_after_start;
    logic        started;
    logic        finished;

    expected = reference_div(op, a, b);

    // Idle cycles, then start in an enabled cycle s
    while ($urandom_range(
        0, 2
    ) == 0) begin
      @(negedge clk);
      div_en = random_enable();
      div_start = 1'b0;
      if (div_busy || div_done) fail("divider not idle between divides");
    end
    started = 1'b0;
    while (!started) begin
      @(negedge clk);
      if (div_busy || div_done) fail("divider not idle at start");
      div_en = random_enable();
      div_start = 1'b1;
      div_op = op;
      div_a = a;
      div_b = b;
      div_abort = 1'b0;
      if (abort_at == 0) begin
        div_en = 1'b1;
        div_abort = 1'b1;
      end
      started = div_en;
    end

    // Cycles s+1 on, until done or aborted
    enabled_after_start = 0;
    finished = (abort_at == 0);
    while (!finished) begin
      @(negedge clk);
      div_start = 1'b0;
      div_abort = 1'b0;
      div_op = muldiv_op_e'($urandom_range(0, 7));
      div_a = $urandom();
      div_b = $urandom();
      div_en = random_enable();
      if (enabled_after_start + 1 == abort_at) begin
        div_en = 1'b1;
        div_abort = 1'b1;
        finished = 1'b1;
      end

      if (!div_busy) fail($sformatf("%s %08h %08h: busy low while running", op.name(), a, b));
      if (div_done !== (enabled_after_start == DIVIDE_CYCLES - 1)) begin
        fail($sformatf(
             "%s %08h %08h: done %b after %0d enabled cycles",
             op.name(),
             a,
             b,
             div_done,
             enabled_after_start
             ));
        finished = 1'b1;
      end else if (div_done && div_en && !div_abort) begin
        div_checked++;
        if (div_result !== expected) begin
          fail($sformatf(
               "%s %08h %08h gave %08h, expected %08h", op.name(), a, b, div_result, expected));
        end
        finished = 1'b1;
      end
      if (div_en) enabled_after_start++;
    end

    @(negedge clk);
    div_abort = 1'b0;
    div_start = 1'b0;
    if (div_busy || div_done) fail($sformatf("%s %08h %08h: divider still busy", op.name(), a, b));
  endtask

  task automatic run_div(int random_count);
    // Every pair of corner values
    for (int op = 4; op < 8; op++) begin
      foreach (corners[index_a]) begin
        foreach (corners[index_b]) begin
          divide(muldiv_op_e'(op), corners[index_a], corners[index_b], -1);
        end
      end
    end

    // Abort in each cycle of a divide, then a fresh divide
    for (int abort_at = 0; abort_at <= DIVIDE_CYCLES; abort_at++) begin
      for (int op = 4; op < 8; op++) begin
        divide(muldiv_op_e'(op), random_operand(), random_operand(), abort_at);
        divide(muldiv_op_e'(op), random_operand(), random_operand(), -1);
      end
    end

    for (int iteration = 0; iteration < random_count; iteration++) begin
      divide(muldiv_op_e'($urandom_range(4, 7)), random_operand(), random_operand(), -1);
    end
    $display("div: %0d results checked", div_checked);
  endtask

  // Reset in the middle of a divide and of a multiply stream
  task automatic reset_under_traffic();
    @(negedge clk);
    div_en = 1'b1;
    div_start = 1'b1;
    div_op = MD_DIV;
    div_a = 32'd1000;
    div_b = 32'd7;
    mul_en = 1'b1;
    mul_valid_ex = 1'b1;
    @(negedge clk);
    div_start = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (div_busy || div_done || mul_valid_wb) fail("reset left a unit active");
    mul_valid_ex = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    mul_model_mem.valid = 1'b0;
    mul_model_wb.valid = 1'b0;
  endtask

  initial begin
    int mul_random;
    int div_random;
    errors = 0;
    mul_checked = 0;
    div_checked = 0;
    if (!$value$plusargs("MUL_RANDOM=%d", mul_random)) mul_random = 20000;
    if (!$value$plusargs("DIV_RANDOM=%d", div_random)) div_random = 2000;
    if (!$value$plusargs("ENABLE_PERCENT=%d", enable_percent)) enable_percent = 75;
    build_corners();

    rst_n = 1'b0;
    mul_en = 1'b0;
    mul_valid_ex = 1'b0;
    mul_op_ex = MD_MUL;
    mul_a_ex = '0;
    mul_b_ex = '0;
    div_en = 1'b0;
    div_start = 1'b0;
    div_op = MD_DIV;
    div_a = '0;
    div_b = '0;
    div_abort = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_mul(mul_random);
    run_div(div_random);
    reset_under_traffic();
    div_checked = 0;
    run_div(100);

    if (errors != 0) $fatal(1, "muldiv test failed: %0d errors", errors);
    $display("muldiv test passed");
    $finish;
  end

endmodule
