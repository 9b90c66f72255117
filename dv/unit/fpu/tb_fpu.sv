// FPU unit test against the reference model's float function
// Operands lean hard on special values. The pipelined stream runs back to
// back under random enable gaps, and fdiv.s and fsqrt.s runs are interleaved
// with it and aborted in each of their cycles before a fresh run.
module tb_fpu;
  import ams_fpu_pkg::*;

  import "DPI-C" function int unsigned ams_model_fpu_op(
    input int op,
    input int rm,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    output int unsigned flags
  );

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned ITER_CYCLES = 17;
  localparam int unsigned OP_COUNT = 22;
  localparam int unsigned RM_COUNT = 5;
  localparam int unsigned QUEUE_MARK = 32;
  localparam int unsigned MAX_REPORTS = 30;
  localparam logic [31:0] SIGN_BIT = 32'h8000_0000;

  localparam fpu_op_e UNARY_OPS[5] = '{
      FPU_CLASS,
      FPU_CVT_W_S,
      FPU_CVT_WU_S,
      FPU_CVT_S_W,
      FPU_CVT_S_WU
  };
  localparam fpu_op_e FMA_OPS[4] = '{FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD};
  localparam logic [31:0] ZERO_INF[4] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7f80_0000,
      32'hff80_0000
  };
  localparam logic [31:0] FMA_ADDENDS[9] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'hffc0_1234,
      32'h7f80_0001,
      32'h3f80_0000,
      32'h0000_0001
  };
  localparam fpu_op_e BINARY_OPS[11] = '{
      FPU_ADD,
      FPU_SUB,
      FPU_MUL,
      FPU_SGNJ,
      FPU_SGNJN,
      FPU_SGNJX,
      FPU_MIN,
      FPU_MAX,
      FPU_EQ,
      FPU_LT,
      FPU_LE
  };

  logic              clk;
  logic              rst_n;
  logic              en;

  logic              valid_ex;
  fpu_op_e           op_ex;
  fpu_rm_e           rm_ex;
  logic       [31:0] a_ex;
  logic       [31:0] b_ex;
  logic       [31:0] c_ex;
  logic              valid_wb;
  logic       [31:0] result_wb;
  fpu_flags_t        flags_wb;

  logic              iter_start;
  logic              iter_sqrt;
  fpu_rm_e           iter_rm;
  logic       [31:0] iter_a;
  logic       [31:0] iter_b;
  logic              iter_abort;
  logic              iter_busy;
  logic              iter_done;
  logic       [31:0] iter_result;
  fpu_flags_t        iter_flags;

  ams_fpu u_fpu (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .en_i         (en),
      .valid_ex_i   (valid_ex),
      .op_ex_i      (op_ex),
      .rm_ex_i      (rm_ex),
      .a_ex_i       (a_ex),
      .b_ex_i       (b_ex),
      .c_ex_i       (c_ex),
      .valid_wb_o   (valid_wb),
      .result_wb_o  (result_wb),
      .flags_wb_o   (flags_wb),
      .iter_start_i (iter_start),
      .iter_sqrt_i  (iter_sqrt),
      .iter_rm_i    (iter_rm),
      .iter_a_i     (iter_a),
      .iter_b_i     (iter_b),
      .iter_abort_i (iter_abort),
      .iter_busy_o  (iter_busy),
      .iter_done_o  (iter_done),
      .iter_result_o(iter_result),
      .iter_flags_o (iter_flags)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // Checked cases for the cover points, one a cycle
  logic              checked;
  fpu_op_e           checked_op;
  fpu_rm_e           checked_rm;
  logic       [31:0] checked_a;
  logic       [31:0] checked_b;
  logic       [31:0] checked_c;
  logic       [31:0] checked_result;
  fpu_flags_t        checked_flags;

  ams_fpu_case_cover u_case_cover (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .sample_i(checked),
      .op_i    (checked_op),
      .rm_i    (checked_rm),
      .a_i     (checked_a),
      .b_i     (checked_b),
      .c_i     (checked_c),
      .result_i(checked_result),
      .flags_i (checked_flags)
  );

  // One operation with its expected outcome
  typedef struct {
    fpu_op_e     op;
    fpu_rm_e     rm;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] result;
    fpu_flags_t  flags;
  } fpu_case_t;

  typedef struct {
    logic      valid;
    logic      counted;
    fpu_case_t item;
  } pipe_slot_t;

  // abort_at: enabled cycle after the start that carries the abort, 0 for
  // the start cycle itself, -1 for none. restart: start in the first cycle
  // the unit is idle again.
  typedef struct {
    fpu_case_t item;
    int        abort_at;
    logic      restart;
  } iter_case_t;

  typedef enum logic [1:0] {
    ITER_IDLE,
    ITER_STARTING,
    ITER_RUNNING
  } iter_state_e;

  // Settings
  int          enable_percent;
  int          issue_percent;
  int          iter_gap_percent;
  bit          overlap;

  // Stimulus queues and the model of the unit
  fpu_case_t   pipe_queue       [            $];
  fpu_case_t   cover_queue      [            $];
  iter_case_t  iter_queue       [            $];
  pipe_slot_t  ex_slot;
  pipe_slot_t  mem_slot;
  pipe_slot_t  wb_slot;
  logic        ex_hold;
  iter_state_e iter_state;
  iter_case_t  iter_current;
  int          iter_enabled;
  logic        iter_counted;

  // Results
  int          errors;
  int          case_counts      [     OP_COUNT] [RM_COUNT];
  int          iter_completed;
  int          iter_aborted;
  int          iter_restarts;
  int          abort_positions  [ITER_CYCLES+1];
  int          stall_cycles;
  int          cycles;
  int          cycle_limit;
  string       last_wb;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", message);
  endfunction

  function automatic logic chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Reference model
  function automatic fpu_case_t make_case(fpu_op_e op, fpu_rm_e rm, logic [31:0] a, logic [31:0] b,
                                          logic [31:0] c);
    fpu_case_t   item;
    int unsigned flags;
    item.op = op;
    item.rm = rm;
    item.a = a;
    item.b = b;
    item.c = c;
    item.result = ams_model_fpu_op(int'(op), int'(rm), a, b, c, flags);
    if (flags > 32'h1f) $fatal(1, "model refused %s rm %0d", op.name(), rm);
    item.flags = fpu_flags_t'(flags[4:0]);
    return item;
  endfunction

  function automatic string describe(fpu_case_t item);
    return $sformatf("%s %s a %08h b %08h c %08h", item.op.name(), item.rm.name(), item.a, item.b,
                     item.c);
  endfunction

  function automatic string flag_text(fpu_flags_t flags);
    return $sformatf(
        "%s%s%s%s%s",
        flags.nv ? "NV " : "",
        flags.dz ? "DZ " : "",
        flags.of ? "OF " : "",
        flags.uf ? "UF " : "",
        flags.nx ? "NX " : ""
    );
  endfunction

  // Operand values
  logic [31:0] special_floats  [$];
  logic [31:0] special_integers[$];

  function automatic void build_specials();
    special_floats = '{
        // zeros and infinities
        32'h0000_0000,
        32'h8000_0000,
        32'h7f80_0000,
        32'hff80_0000,
        // quiet NaNs with payloads
        32'h7fc0_0000,
        32'hffc0_0000,
        32'h7fc0_1234,
        32'hffff_ffff,
        // signaling NaNs with payloads
        32'h7f80_0001,
        32'hff80_0001,
        32'h7fa0_5678,
        32'hffbf_ffff,
        // subnormal and normal limits
        32'h0000_0001,
        32'h8000_0001,
        32'h0040_0000,
        32'h007f_ffff,
        32'h807f_ffff,
        32'h0080_0000,
        32'h8080_0000,
        32'h0080_0001,
        32'h7f7f_ffff,
        32'hff7f_ffff,
        32'h7f00_0000,
        // around one
        32'h3f80_0000,
        32'hbf80_0000,
        32'h3f80_0001,
        32'h3f7f_ffff,
        32'h3f7f_fffe,
        32'h4000_0000,
        32'h3f00_0000,
        32'hbf00_0000,
        32'h3fc0_0000,
        32'h4020_0000,
        32'hc020_0000,
        32'h3e99_999a,
        32'hbe99_999a,
        // half and whole ulp of one, integer precision limits
        32'h3380_0000,
        32'h3400_0000,
        32'h4b00_0000,
        32'h4b00_0001,
        32'h4b80_0000,
        // conversion limits
        32'h4f00_0000,
        32'hcf00_0000,
        32'h4eff_ffff,
        32'hceff_ffff,
        32'hcf00_0001,
        32'h4f80_0000,
        32'h4f7f_ffff,
        // far exponents
        32'h5f80_0000,
        32'h1f80_0000
    };
    special_integers = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0002,
        32'h0000_0003,
        32'hffff_ffff,
        32'hffff_fffe,
        32'h7fff_ffff,
        32'h7fff_ffc0,
        32'h7fff_ff80,
        32'h8000_0000,
        32'h8000_0001,
        32'h8000_0040,
        32'h00ff_ffff,
        32'h0100_0000,
        32'h0100_0001,
        32'h0100_0002,
        32'h0100_0003,
        32'h0300_0002,
        32'hfeff_ffff,
        32'hff00_0001,
        32'hffff_ff80,
        32'h1234_5678,
        32'hdead_beef
    };
  endfunction

  function automatic logic [31:0] special_float();
    return special_floats[$urandom_range(0, special_floats.size()-1)];
  endfunction

  function automatic logic [31:0] special_integer();
    return special_integers[$urandom_range(0, special_integers.size()-1)];
  endfunction

  function automatic logic [22:0] random_mantissa();
    unique case ($urandom_range(
        0, 4
    ))
      0: return '0;
      1: return '1;
      2: return 23'($urandom()) & ~((23'd1 << $urandom_range(0, 22)) - 23'd1);
      default: return 23'($urandom());
    endcase
  endfunction

  function automatic logic [31:0] make_float(logic sign, int exponent, logic [22:0] mantissa);
    if (exponent < 0) exponent = 0;
    if (exponent > 254) exponent = 254;
    return {sign, 8'(exponent), mantissa};
  endfunction

  function automatic int exponent_of(logic [31:0] value);
    return int'(value[30:23]);
  endfunction

  function automatic logic [31:0] random_float();
    unique case ($urandom_range(
        0, 9
    ))
      0, 1: return special_float();
      2: return make_float(1'($urandom_range(0, 1)), $urandom_range(0, 24), random_mantissa());
      3: return make_float(1'($urandom_range(0, 1)), $urandom_range(228, 254), random_mantissa());
      4: return make_float(1'($urandom_range(0, 1)), $urandom_range(120, 160), random_mantissa());
      5, 6:
      return make_float(1'($urandom_range(0, 1)), $urandom_range(100, 154), random_mantissa());
      7: return make_float(1'($urandom_range(0, 1)), $urandom_range(1, 254), random_mantissa());
      default: return $urandom();
    endcase
  endfunction

  // Same exponent region, random low bits and sign
  function automatic logic [31:0] nearby(logic [31:0] value);
    logic [22:0] low_bits;
    int          exponent;
    low_bits = 23'($urandom()) & ((23'd1 << $urandom_range(0, 23)) - 23'd1);
    exponent = exponent_of(value) + $urandom_range(0, 4) - 2;
    return make_float(1'($urandom_range(0, 1)), exponent, value[22:0] ^ low_bits);
  endfunction

  // Exponent moved by shift, sign and mantissa kept
  function automatic logic [31:0] scaled(logic [31:0] value, int shift);
    return make_float(value[31], exponent_of(value) + shift, value[22:0]);
  endfunction

  // A value at the rounding position of value: half an ulp, an ulp or a bit either side
  function automatic logic [31:0] rounding_partner(logic [31:0] value);
    logic [22:0] mantissa;
    unique case ($urandom_range(
        0, 3
    ))
      0: mantissa = '0;
      1: mantissa = 23'h40_0000;
      2: mantissa = '1;
      default: mantissa = 23'($urandom());
    endcase
    return make_float(
        1'($urandom_range(0, 1)), exponent_of(value) - $urandom_range(22, 26), mantissa
    );
  endfunction

  function automatic logic [31:0] random_integer();
    logic [31:0] value;
    unique case ($urandom_range(
        0, 5
    ))
      0, 1: return special_integer();
      // Wide values with a tie or a near tie below the kept bits
      2: begin
        value = ($urandom() | 32'h0100_0000) >> $urandom_range(0, 7);
        value = value & ~((32'd1 << $urandom_range(0, 8)) - 32'd1);
        return chance(50) ? -value : value;
      end
      3: return $urandom() >> $urandom_range(0, 31);
      4: return -($urandom() >> $urandom_range(0, 31));
      default: return $urandom();
    endcase
  endfunction

  // Floats for conversion to an integer: near the range limits and halfway points
  function automatic logic [31:0] conversion_operand();
    unique case ($urandom_range(
        0, 5
    ))
      0: return special_float();
      1: return make_float(1'($urandom_range(0, 1)), $urandom_range(127, 160), random_mantissa());
      2: return make_float(1'($urandom_range(0, 1)), $urandom_range(110, 127), random_mantissa());
      3: return special_float() + 32'($urandom_range(0, 6)) - 32'd3;
      4: begin
        logic [31:0] limit;
        unique case ($urandom_range(
            0, 2
        ))
          0: limit = 32'h4f00_0000;
          1: limit = 32'hcf00_0000;
          default: limit = 32'h4f80_0000;
        endcase
        return limit + 32'($urandom_range(0, 6)) - 32'd3;
      end
      default: return random_float();
    endcase
  endfunction

  // Operand sets by operation
  function automatic fpu_case_t random_case(fpu_op_e op, fpu_rm_e rm);
    logic      [31:0] a;
    logic      [31:0] b;
    logic      [31:0] c;
    logic      [31:0] product;
    fpu_case_t        product_case;
    int               product_exponent;
    a = random_float();
    b = random_float();
    c = random_float();
    unique case (op)
      FPU_ADD, FPU_SUB: begin
        unique case ($urandom_range(
            0, 6
        ))
          0: b = nearby(a);
          1: b = rounding_partner(a);
          2: b = a ^ SIGN_BIT;
          3: b = scaled(a, $urandom_range(0, 60) - 30);
          default: ;
        endcase
        if (chance(50)) {a, b} = {b, a};
      end
      FPU_MUL, FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD, FPU_DIV: begin
        // Results near the subnormal range and near overflow
        unique case ($urandom_range(
            0, 4
        ))
          0: begin
            product_exponent = $urandom_range(0, 50) - 25;
            if (op == FPU_DIV)
              b = scaled(b, exponent_of(a) - exponent_of(b) - product_exponent + 127);
            else b = scaled(b, product_exponent - exponent_of(a) + 127 - exponent_of(b));
          end
          1: begin
            product_exponent = $urandom_range(250, 258);
            if (op == FPU_DIV)
              b = scaled(b, exponent_of(a) - exponent_of(b) - product_exponent + 127);
            else b = scaled(b, product_exponent - exponent_of(a) + 127 - exponent_of(b));
          end
          2: if (op == FPU_DIV) b = nearby(a);
          default: ;
        endcase
        if (op inside {FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD}) begin
          product_case = make_case(FPU_MUL, RM_RTZ, a, b, '0);
          product = product_case.result;
          unique case ($urandom_range(
              0, 5
          ))
            0, 1: c = (product ^ (chance(50) ? SIGN_BIT : '0)) ^ 32'($urandom_range(0, 255));
            2: c = scaled(product, $urandom_range(25, 60));
            3: c = scaled(product, -$urandom_range(25, 60));
            4: c = rounding_partner(product);
            default: ;
          endcase
        end
      end
      FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_MIN, FPU_MAX, FPU_EQ, FPU_LT, FPU_LE: begin
        unique case ($urandom_range(
            0, 5
        ))
          0: b = a;
          1: b = a ^ SIGN_BIT;
          2: b = nearby(a);
          default: ;
        endcase
      end
      FPU_CVT_W_S, FPU_CVT_WU_S: a = conversion_operand();
      FPU_CVT_S_W, FPU_CVT_S_WU: a = random_integer();
      FPU_SQRT: if (chance(70)) a[31] = 1'b0;
      default: ;
    endcase
    return make_case(op, rm, a, b, c);
  endfunction

  function automatic fpu_rm_e random_rm();
    return fpu_rm_e'($urandom_range(0, RM_COUNT - 1));
  endfunction

  // Inputs of a cycle without a valid op: random, so that stale values show
  task automatic scramble_ex();
    op_ex = fpu_op_e'($urandom_range(0, OP_COUNT - 1));
    rm_ex = random_rm();
    a_ex  = random_float();
    b_ex  = random_float();
    c_ex  = random_float();
  endtask

  task automatic scramble_iter();
    iter_sqrt = 1'($urandom_range(0, 1));
    iter_rm   = random_rm();
    iter_a    = random_float();
    iter_b    = random_float();
  endtask

  // Checks of the pipelined outputs against the two-stage model
  function automatic void check_wb();
    if (valid_wb !== wb_slot.valid) begin
      fail($sformatf("valid_wb_o %b, expected %b after %s", valid_wb, wb_slot.valid, last_wb));
    end else if (wb_slot.valid) begin
      last_wb = describe(wb_slot.item);
      if (result_wb !== wb_slot.item.result || flags_wb !== wb_slot.item.flags) begin
        fail($sformatf(
             "%s: expected %08h %s, seen %08h %s",
             last_wb,
             wb_slot.item.result,
             flag_text(
                 wb_slot.item.flags
             ),
             result_wb,
             flag_text(
                 flags_wb
             )
             ));
      end
      if (!wb_slot.counted) begin
        wb_slot.counted = 1'b1;
        case_counts[wb_slot.item.op][wb_slot.item.rm]++;
        cover_queue.push_back(wb_slot.item);
      end
    end
  endfunction

  // Checks of the iterative outputs. Returns 1 when the unit has lost step
  // with the model, so that the caller aborts the run to resynchronize.
  function automatic logic check_iter();
    fpu_case_t item;
    string     text;
    item = iter_current.item;
    text = describe(item);
    if (iter_state != ITER_RUNNING) begin
      if (iter_busy !== 1'b0 || iter_done !== 1'b0) begin
        fail($sformatf("iterative unit busy %b done %b while idle", iter_busy, iter_done));
        return 1'b1;
      end
      return 1'b0;
    end
    if (iter_busy !== 1'b1) begin
      fail($sformatf(
           "%s: busy %b with %0d enabled cycles since the start", text, iter_busy, iter_enabled));
      return 1'b1;
    end
    if (iter_done !== (iter_enabled == ITER_CYCLES - 1)) begin
      fail($sformatf(
           "%s: done %b with %0d enabled cycles since the start, done is due after %0d",
           text,
           iter_done,
           iter_enabled,
           ITER_CYCLES - 1
           ));
      return 1'b1;
    end
    if (iter_done) begin
      if (iter_result !== item.result || iter_flags !== item.flags) begin
        fail($sformatf(
             "%s: expected %08h %s, seen %08h %s",
             text,
             item.result,
             flag_text(
                 item.flags
             ),
             iter_result,
             flag_text(
                 iter_flags
             )
             ));
      end
      if (!iter_counted) begin
        iter_counted = 1'b1;
        case_counts[item.op][item.rm]++;
        cover_queue.push_back(item);
      end
    end
    return 1'b0;
  endfunction

  function automatic void show_checked();
    fpu_case_t item;
    checked = cover_queue.size() != 0;
    if (checked) begin
      item = cover_queue.pop_front();
      checked_op = item.op;
      checked_rm = item.rm;
      checked_a = item.a;
      checked_b = item.b;
      checked_c = item.c;
      checked_result = item.result;
      checked_flags = item.flags;
    end
  endfunction

  // One clock cycle: check the outputs at the falling edge, drive the next
  // inputs and advance the model to the coming rising edge
  task automatic step();
    logic lost;
    logic iter_active;
    logic start_now;
    logic abort_now;
    logic resync;
    @(negedge clk);
    cycles++;
    if (cycles > cycle_limit) begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "fpu testbench stopped after %0d cycles without finishing", cycles);
    end

    check_wb();
    lost = check_iter();
    show_checked();

    en = chance(enable_percent);
    start_now = 1'b0;
    abort_now = 1'b0;
    resync = 1'b0;
    iter_start = 1'b0;
    iter_abort = 1'b0;
    scramble_iter();

    // Iterative inputs. An abort puts a unit that lost step back to idle.
    unique case (iter_state)
      ITER_IDLE: begin
        if (lost) begin
          resync = 1'b1;
        end else if (iter_queue.size() != 0 && !ex_hold) begin
          start_now = iter_queue[0].restart || chance(100 - iter_gap_percent);
        end
        if (start_now) begin
          iter_current = iter_queue.pop_front();
          iter_state   = ITER_STARTING;
          if (iter_current.restart) iter_restarts++;
        end
      end
      ITER_RUNNING: begin
        if (lost) resync = 1'b1;
        else if (iter_enabled + 1 == iter_current.abort_at) abort_now = 1'b1;
      end
      default: ;
    endcase
    if (iter_state == ITER_STARTING) begin
      iter_start = 1'b1;
      iter_sqrt = iter_current.item.op == FPU_SQRT;
      iter_rm = iter_current.item.rm;
      iter_a = iter_current.item.a;
      iter_b = iter_current.item.b;
      if (iter_current.abort_at == 0) abort_now = 1'b1;
    end
    if (abort_now || resync) begin
      en = 1'b1;
      iter_abort = 1'b1;
    end

    // Pipelined inputs. Without overlap no float op enters EX from the
    // start of an fdiv.s or fsqrt.s to its end, as in the hart.
    iter_active = iter_state != ITER_IDLE;
    if (!ex_hold) begin
      ex_slot.valid = 1'b0;
      if (pipe_queue.size() != 0 && (overlap || !iter_active) && chance(issue_percent)) begin
        ex_slot.valid = 1'b1;
        ex_slot.counted = 1'b0;
        ex_slot.item = pipe_queue.pop_front();
      end
    end
    valid_ex = ex_slot.valid;
    if (ex_slot.valid) begin
      op_ex = ex_slot.item.op;
      rm_ex = ex_slot.item.rm;
      a_ex  = ex_slot.item.a;
      b_ex  = ex_slot.item.b;
      c_ex  = ex_slot.item.c;
    end else begin
      scramble_ex();
    end
    ex_hold = ex_slot.valid && !en;

    // Model at the coming rising edge
    if (!en) begin
      stall_cycles++;
    end else begin
      wb_slot  = mem_slot;
      mem_slot = ex_slot;
      if (resync) begin
        iter_state = ITER_IDLE;
      end else if (abort_now) begin
        abort_positions[iter_state==ITER_STARTING?0 : iter_enabled+1]++;
        iter_aborted++;
        iter_state = ITER_IDLE;
      end else if (iter_state == ITER_STARTING) begin
        iter_state   = ITER_RUNNING;
        iter_enabled = 0;
        iter_counted = 1'b0;
      end else if (iter_state == ITER_RUNNING) begin
        if (iter_enabled == ITER_CYCLES - 1) begin
          iter_completed++;
          iter_state = ITER_IDLE;
        end else begin
          iter_enabled++;
        end
      end
    end
  endtask

  // Keeps the queues short so that the model's results stay near their checks
  task automatic pump();
    while (pipe_queue.size() > QUEUE_MARK || iter_queue.size() > 2) step();
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (pipe_queue.size() != 0 || iter_queue.size() != 0 || ex_slot.valid || mem_slot.valid ||
           wb_slot.valid || iter_state != ITER_IDLE) begin
      step();
      guard++;
      if (guard > 100000) $fatal(1, "drain did not finish");
    end
    step();
    step();
  endtask

  function automatic void push_iter(fpu_case_t item, int abort_at, logic restart);
    iter_case_t entry;
    entry.item = item;
    entry.abort_at = abort_at;
    entry.restart = restart;
    iter_queue.push_back(entry);
  endfunction

  // Every special value in the one-operand ops and every pair of them in the
  // two-operand ops, with every rounding mode where the op rounds and one
  // random mode elsewhere
  task automatic corner_sweep();
    fpu_op_e op;
    foreach (special_floats[index]) begin
      for (int mode = 0; mode < RM_COUNT; mode++) begin
        foreach (UNARY_OPS[position]) begin
          pipe_queue.push_back(make_case(
                               UNARY_OPS[position],
                               fpu_rm_e'(mode),
                               special_floats[index],
                               random_float(),
                               random_float()
                               ));
        end
        pump();
      end
    end
    foreach (special_integers[index]) begin
      for (int mode = 0; mode < RM_COUNT; mode++) begin
        pipe_queue.push_back(make_case(FPU_CVT_S_W, fpu_rm_e'(mode), special_integers[index], '0, '0
                             ));
        pipe_queue.push_back(make_case(
                             FPU_CVT_S_WU, fpu_rm_e'(mode), special_integers[index], '0, '0));
        pump();
      end
    end

    foreach (special_floats[index_a]) begin
      foreach (special_floats[index_b]) begin
        foreach (BINARY_OPS[position]) begin
          op = BINARY_OPS[position];
          if (op inside {FPU_ADD, FPU_SUB, FPU_MUL}) begin
            for (int mode = 0; mode < RM_COUNT; mode++) begin
              pipe_queue.push_back(make_case(
                                   op,
                                   fpu_rm_e'(mode),
                                   special_floats[index_a],
                                   special_floats[index_b],
                                   random_float()
                                   ));
            end
          end else begin
            pipe_queue.push_back(
                make_case(
                op, random_rm(), special_floats[index_a], special_floats[index_b], random_float()));
          end
        end
        pump();
      end
    end

    // FMAs on zero times infinity with every kind of addend
    foreach (FMA_OPS[position]) begin
      foreach (ZERO_INF[index_a]) begin
        foreach (ZERO_INF[index_b]) begin
          foreach (FMA_ADDENDS[index_c]) begin
            pipe_queue.push_back(make_case(
                                 FMA_OPS[position],
                                 random_rm(),
                                 ZERO_INF[index_a],
                                 ZERO_INF[index_b],
                                 FMA_ADDENDS[index_c]
                                 ));
          end
          pump();
        end
      end
    end

    // FMAs on random triples of special values, iterative ops on every pair
    for (int op = int'(FPU_MADD); op <= int'(FPU_NMADD); op++) begin
      for (int count = 0; count < 20 * special_floats.size(); count++) begin
        pipe_queue.push_back(
            make_case(fpu_op_e'(op), random_rm(), special_float(), special_float(), special_float()
            ));
        pump();
      end
    end
    foreach (special_floats[index_a]) begin
      for (int mode = 0; mode < RM_COUNT; mode++) begin
        push_iter(make_case(FPU_SQRT, fpu_rm_e'(mode), special_floats[index_a], random_float(), '0),
                  -1, 1'b0);
        pump();
      end
      foreach (special_floats[index_b]) begin
        push_iter(make_case(
                  FPU_DIV, random_rm(), special_floats[index_a], special_floats[index_b], '0), -1,
                  1'b0);
        pump();
      end
    end
  endtask

  // Aborts in each cycle of a run, each followed at once by a fresh run
  task automatic abort_sweep(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int abort_at = 0; abort_at <= ITER_CYCLES; abort_at++) begin
        for (int sqrt = 0; sqrt < 2; sqrt++) begin
          fpu_op_e op;
          op = (sqrt != 0) ? FPU_SQRT : FPU_DIV;
          push_iter(random_case(op, random_rm()), abort_at, 1'b0);
          push_iter(random_case(op, random_rm()), -1, 1'b1);
          pump();
        end
      end
    end
  endtask

  // Random traffic: every op and mode, iterative runs mixed in
  task automatic random_traffic(int pipe_count, int iter_count);
    int iter_percent;
    iter_percent = (iter_count * 1000) / (pipe_count + 1);
    for (int index = 0; index < pipe_count; index++) begin
      pipe_queue.push_back(random_case(fpu_op_e'($urandom_range(0, int'(FPU_CVT_S_WU))), random_rm()
                           ));
      if ($urandom_range(0, 999) < iter_percent) begin
        int abort_at;
        abort_at = chance(15) ? $urandom_range(0, ITER_CYCLES) : -1;
        push_iter(random_case(chance(50) ? FPU_SQRT : FPU_DIV, random_rm()), abort_at, chance(30));
      end
      pump();
    end
  endtask

  // Reset under traffic: every output clears at once and the unit starts afresh
  task automatic reset_under_traffic();
    for (int index = 0; index < 40; index++) begin
      pipe_queue.push_back(random_case(fpu_op_e'($urandom_range(0, int'(FPU_CVT_S_WU))), random_rm()
                           ));
    end
    push_iter(random_case(FPU_DIV, random_rm()), -1, 1'b0);
    while (iter_state != ITER_RUNNING || iter_enabled < 5) step();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (valid_wb !== 1'b0 || iter_busy !== 1'b0 || iter_done !== 1'b0) begin
      fail($sformatf(
           "reset left valid_wb_o %b iter_busy_o %b iter_done_o %b", valid_wb, iter_busy, iter_done
           ));
    end
    pipe_queue.delete();
    iter_queue.delete();
    ex_slot.valid = 1'b0;
    mem_slot.valid = 1'b0;
    wb_slot.valid = 1'b0;
    ex_hold = 1'b0;
    valid_ex = 1'b0;
    iter_start = 1'b0;
    iter_abort = 1'b0;
    iter_state = ITER_IDLE;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic string padded(string text, int width);
    while (text.len() < width) text = {text, " "};
    return text;
  endfunction

  function automatic void report();
    int op_total;
    int rm_total[RM_COUNT];
    int pipe_total;
    string line;
    pipe_total = 0;
    foreach (rm_total[mode]) rm_total[mode] = 0;
    $display("%s %9s %9s %9s %9s %9s %9s", padded("op", 14), "RNE", "RTZ", "RDN", "RUP", "RMM",
             "total");
    for (int op = 0; op < OP_COUNT; op++) begin
      fpu_op_e op_name;
      op_name = fpu_op_e'(op);
      op_total = 0;
      line = padded(op_name.name(), 14);
      for (int mode = 0; mode < RM_COUNT; mode++) begin
        line = {line, $sformatf(" %9d", case_counts[op][mode])};
        op_total += case_counts[op][mode];
        rm_total[mode] += case_counts[op][mode];
        if (case_counts[op][mode] == 0) begin
          fail($sformatf("no %s case checked in rounding mode %0d", op_name.name(), mode));
        end
      end
      if (op < int'(FPU_DIV)) pipe_total += op_total;
      $display("%s %9d", line, op_total);
    end
    line = padded("all", 14);
    foreach (rm_total[mode]) line = {line, $sformatf(" %9d", rm_total[mode])};
    $display("%s", line);
    $display("pipelined ops checked: %0d", pipe_total);
    $display("iterative runs: %0d completed and checked, %0d aborted, %0d restarted at once",
             iter_completed, iter_aborted, iter_restarts);
    line = "aborts by enabled cycle after the start:";
    foreach (abort_positions[position]) line = {line, $sformatf(" %0d", abort_positions[position])};
    $display("%s", line);
    foreach (abort_positions[position]) begin
      if (abort_positions[position] == 0)
        fail($sformatf("no abort in cycle %0d of a run", position));
    end
    $display("cycles: %0d, %0d with the enable low", cycles, stall_cycles);
  endfunction

  initial begin
    int pipe_random;
    int iter_random;
    int abort_rounds;
    errors = 0;
    cycles = 0;
    stall_cycles = 0;
    iter_completed = 0;
    iter_aborted = 0;
    iter_restarts = 0;
    foreach (case_counts[op, mode]) case_counts[op][mode] = 0;
    foreach (abort_positions[position]) abort_positions[position] = 0;
    if (!$value$plusargs("PIPE_RANDOM=%d", pipe_random)) pipe_random = 500000;
    if (!$value$plusargs("ITER_RANDOM=%d", iter_random)) iter_random = 5000;
    if (!$value$plusargs("ABORT_ROUNDS=%d", abort_rounds)) abort_rounds = 4;
    if (!$value$plusargs("ENABLE_PERCENT=%d", enable_percent)) enable_percent = 80;
    if (!$value$plusargs("ISSUE_PERCENT=%d", issue_percent)) issue_percent = 90;
    if (!$value$plusargs("ITER_GAP_PERCENT=%d", iter_gap_percent)) iter_gap_percent = 30;
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 4000000;
    overlap = $test$plusargs("OVERLAP");
    build_specials();

    ex_slot = '{valid: 1'b0, counted: 1'b0, item: make_case(FPU_ADD, RM_RNE, '0, '0, '0)};
    mem_slot = ex_slot;
    wb_slot = ex_slot;
    ex_hold = 1'b0;
    iter_state = ITER_IDLE;
    iter_enabled = 0;
    iter_counted = 1'b0;
    checked = 1'b0;

    rst_n = 1'b0;
    en = 1'b0;
    valid_ex = 1'b0;
    iter_start = 1'b0;
    iter_abort = 1'b0;
    scramble_ex();
    scramble_iter();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    corner_sweep();
    abort_sweep(abort_rounds);
    random_traffic(pipe_random, iter_random);
    drain();
    reset_under_traffic();
    random_traffic(2000, 20);
    abort_sweep(1);
    drain();

    report();
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "fpu testbench failed");
    end
    $finish;
  end

endmodule
