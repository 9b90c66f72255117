// Lockstep unit test
// A cycle model of the interface rules predicts the flags, the error, the
// test fail flag, the checker hart's reset and its inputs in every cycle. The
// checker stream is the main stream two cycles late, with single-bit
// differences, clears, self-tests, core resets, hart blocks and rst_ni laid
// on top.
module tb_lockstep;
  import ams_pkg::*;
  import ams_lockstep_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned WIDE = 512;
  localparam int unsigned OUT_W = $bits(core_out_t);
  localparam int unsigned IN_W = $bits(core_in_t);
  localparam int unsigned WALK_LENGTH = 348;
  localparam logic [GROUPS-1:0] ALL_GROUPS = '1;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  logic              hart_rst_n;
  logic              hart_block;
  logic              checker_rst_n;
  core_in_t          main_in;
  core_in_t          checker_in;
  core_out_t         main_out;
  core_out_t         checker_out;
  logic              clear;
  logic              test;
  logic              error;
  logic [GROUPS-1:0] groups;
  logic              test_fail;

  ams_lockstep u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .hart_rst_ni   (hart_rst_n),
      .hart_block_i  (hart_block),
      .checker_rst_no(checker_rst_n),
      .main_in_i     (main_in),
      .checker_in_o  (checker_in),
      .main_out_i    (main_out),
      .checker_out_i (checker_out),
      .clear_i       (clear),
      .test_i        (test),
      .error_o       (error),
      .groups_o      (groups),
      .test_fail_o   (test_fail)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // Random numbers and failures
  // ---------------------------------------------------------------------------

  // Core resets and blocks draw from a stream of their own, so the data
  // stream stays the same whatever they plan
  int unsigned rng;
  int unsigned core_reset_rng;
  int          errors;

  function automatic int unsigned xorshift(int unsigned state);
    int unsigned x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic int unsigned random_word();
    rng = xorshift(rng);
    return rng;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return random_word() % bound;
  endfunction

  function automatic logic chance(int unsigned percent);
    return random_below(1000) < percent * 10;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%0t: %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Groups as the interface page draws them
  // ---------------------------------------------------------------------------

  function automatic logic [WIDE-1:0] group_vector(core_out_t value, int unsigned group);
    case (group)
      0: return WIDE'(value.fetch);
      1: return WIDE'(value.itcm_data);
      2: return WIDE'(value.dtcm_data);
      3: return WIDE'(value.ecc);
      4: return WIDE'(value.periph);
      5: return WIDE'(value.debug);
      6: return WIDE'(value.status);
      default: return WIDE'(value.regfile);
    endcase
  endfunction

  function automatic int unsigned group_size(int unsigned group);
    core_out_t value;
    value = '0;
    case (group)
      0: return $bits(value.fetch);
      1: return $bits(value.itcm_data);
      2: return $bits(value.dtcm_data);
      3: return $bits(value.ecc);
      4: return $bits(value.periph);
      5: return $bits(value.debug);
      6: return $bits(value.status);
      default: return $bits(value.regfile);
    endcase
  endfunction

  function automatic logic ecc_differs(tcm_ecc_report_t main, tcm_ecc_report_t other);
    if (main.valid !== other.valid) return 1'b1;
    if (!main.valid) return 1'b0;
    return main.uncorrectable !== other.uncorrectable || main.addr !== other.addr
        || main.syndrome !== other.syndrome || main.data !== other.data;
  endfunction

  function automatic logic tcm_differs(tcm_req_t main, tcm_req_t other);
    if (main.req !== other.req || main.we !== other.we) return 1'b1;
    if (main.req && main.addr !== other.addr) return 1'b1;
    return main.req && main.we && main.wdata !== other.wdata;
  endfunction

  // Field by field, the "always compared" and "compared when" columns
  function automatic logic group_differs(core_out_t main, core_out_t other, int unsigned group);
    case (group)
      0: begin
        if (main.fetch.req.req !== other.fetch.req.req) return 1'b1;
        if (main.fetch.req.even_en !== other.fetch.req.even_en) return 1'b1;
        if (main.fetch.req.odd_en !== other.fetch.req.odd_en) return 1'b1;
        if (main.fetch.req.req && main.fetch.req.even_en
            && main.fetch.req.even_addr !== other.fetch.req.even_addr) return 1'b1;
        return main.fetch.req.req && main.fetch.req.odd_en
            && main.fetch.req.odd_addr !== other.fetch.req.odd_addr;
      end
      1: return tcm_differs(main.itcm_data.req, other.itcm_data.req);
      2: return tcm_differs(main.dtcm_data.req, other.dtcm_data.req);
      3: begin
        return ecc_differs(main.ecc.itcm_fetch_even, other.ecc.itcm_fetch_even)
            || ecc_differs(main.ecc.itcm_fetch_odd, other.ecc.itcm_fetch_odd)
            || ecc_differs(main.ecc.itcm_data, other.ecc.itcm_data)
            || ecc_differs(main.ecc.dtcm_data, other.ecc.dtcm_data);
      end
      4: begin
        if (main.periph.req.valid !== other.periph.req.valid) return 1'b1;
        if (main.periph.ack !== other.periph.ack) return 1'b1;
        if (main.periph.req.valid) begin
          if (main.periph.req.write !== other.periph.req.write) return 1'b1;
          if (main.periph.req.addr !== other.periph.req.addr) return 1'b1;
          if (main.periph.req.size !== other.periph.req.size) return 1'b1;
          if (main.periph.req.wstrb !== other.periph.req.wstrb) return 1'b1;
          if (main.periph.req.priv_m !== other.periph.req.priv_m) return 1'b1;
          if (main.periph.req.write && main.periph.req.wdata !== other.periph.req.wdata) begin
            return 1'b1;
          end
        end
        return 1'b0;
      end
      5: begin
        if (main.debug.halted !== other.debug.halted) return 1'b1;
        if (main.debug.havereset !== other.debug.havereset) return 1'b1;
        if (main.debug.reg_done !== other.debug.reg_done) return 1'b1;
        if (main.debug.reg_error !== other.debug.reg_error) return 1'b1;
        return main.debug.reg_done && main.debug.reg_rdata !== other.debug.reg_rdata;
      end
      6: return main.status !== other.status;
      default: begin
        for (int port = 0; port < 2; port++) begin
          if (main.regfile.we[port] !== other.regfile.we[port]) return 1'b1;
          if (main.regfile.we[port] && (main.regfile.waddr[port] !== other.regfile.waddr[port]
              || main.regfile.wdata[port] !== other.regfile.wdata[port])) begin
            return 1'b1;
          end
        end
        return 1'b0;
      end
    endcase
  endfunction

  // A side as the self-test sees it: fields without their condition read 0
  function automatic core_out_t test_view(core_out_t value, core_out_t main);
    core_out_t view;
    view = '0;
    view.fetch.req.req = value.fetch.req.req;
    view.fetch.req.even_en = value.fetch.req.even_en;
    view.fetch.req.odd_en = value.fetch.req.odd_en;
    if (main.fetch.req.req && main.fetch.req.even_en) begin
      view.fetch.req.even_addr = value.fetch.req.even_addr;
    end
    if (main.fetch.req.req && main.fetch.req.odd_en) view.fetch.req.odd_addr = value.fetch.req.odd_addr;
    view.itcm_data.req.req = value.itcm_data.req.req;
    view.itcm_data.req.we = value.itcm_data.req.we;
    if (main.itcm_data.req.req) view.itcm_data.req.addr = value.itcm_data.req.addr;
    if (main.itcm_data.req.req && main.itcm_data.req.we) begin
      view.itcm_data.req.wdata = value.itcm_data.req.wdata;
    end
    view.dtcm_data.req.req = value.dtcm_data.req.req;
    view.dtcm_data.req.we = value.dtcm_data.req.we;
    if (main.dtcm_data.req.req) view.dtcm_data.req.addr = value.dtcm_data.req.addr;
    if (main.dtcm_data.req.req && main.dtcm_data.req.we) begin
      view.dtcm_data.req.wdata = value.dtcm_data.req.wdata;
    end
    view.ecc.itcm_fetch_even.valid = value.ecc.itcm_fetch_even.valid;
    view.ecc.itcm_fetch_odd.valid = value.ecc.itcm_fetch_odd.valid;
    view.ecc.itcm_data.valid = value.ecc.itcm_data.valid;
    view.ecc.dtcm_data.valid = value.ecc.dtcm_data.valid;
    if (main.ecc.itcm_fetch_even.valid) view.ecc.itcm_fetch_even = value.ecc.itcm_fetch_even;
    if (main.ecc.itcm_fetch_odd.valid) view.ecc.itcm_fetch_odd = value.ecc.itcm_fetch_odd;
    if (main.ecc.itcm_data.valid) view.ecc.itcm_data = value.ecc.itcm_data;
    if (main.ecc.dtcm_data.valid) view.ecc.dtcm_data = value.ecc.dtcm_data;
    view.periph.req.valid = value.periph.req.valid;
    view.periph.ack = value.periph.ack;
    if (main.periph.req.valid) begin
      view.periph.req.write = value.periph.req.write;
      view.periph.req.addr = value.periph.req.addr;
      view.periph.req.size = value.periph.req.size;
      view.periph.req.wstrb = value.periph.req.wstrb;
      view.periph.req.priv_m = value.periph.req.priv_m;
      if (main.periph.req.write) view.periph.req.wdata = value.periph.req.wdata;
    end
    view.debug.halted = value.debug.halted;
    view.debug.havereset = value.debug.havereset;
    view.debug.reg_done = value.debug.reg_done;
    view.debug.reg_error = value.debug.reg_error;
    if (main.debug.reg_done) view.debug.reg_rdata = value.debug.reg_rdata;
    view.status = value.status;
    view.regfile.we = value.regfile.we;
    for (int port = 0; port < 2; port++) begin
      if (main.regfile.we[port]) begin
        view.regfile.waddr[port] = value.regfile.waddr[port];
        view.regfile.wdata[port] = value.regfile.wdata[port];
      end
    end
    return view;
  endfunction

  // What a blocked hart drives
  function automatic core_out_t blocked_value();
    core_out_t value;
    value = '0;
    value.debug.havereset = 1'b1;
    return value;
  endfunction

  // Bits compared in every cycle: valids and handshakes
  function automatic core_out_t handshake_bits();
    core_out_t bits;
    bits = '0;
    bits.fetch.req.req = 1'b1;
    bits.fetch.req.even_en = 1'b1;
    bits.fetch.req.odd_en = 1'b1;
    bits.itcm_data.req.req = 1'b1;
    bits.itcm_data.req.we = 1'b1;
    bits.dtcm_data.req.req = 1'b1;
    bits.dtcm_data.req.we = 1'b1;
    bits.ecc.itcm_fetch_even.valid = 1'b1;
    bits.ecc.itcm_fetch_odd.valid = 1'b1;
    bits.ecc.itcm_data.valid = 1'b1;
    bits.ecc.dtcm_data.valid = 1'b1;
    bits.periph.req.valid = 1'b1;
    bits.periph.ack = 1'b1;
    bits.debug.halted = 1'b1;
    bits.debug.havereset = 1'b1;
    bits.debug.reg_done = 1'b1;
    bits.debug.reg_error = 1'b1;
    bits.status = '1;
    bits.regfile.we = '1;
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus values
  // ---------------------------------------------------------------------------

  function automatic logic [OUT_W-1:0] random_bits_out();
    logic [OUT_W-1:0] bits;
    logic [     31:0] word;
    word = '0;
    for (int unsigned index = 0; index < OUT_W; index++) begin
      if (index % 32 == 0) word = random_word();
      bits[index] = word[index%32];
    end
    return bits;
  endfunction

  function automatic logic [IN_W-1:0] random_bits_in();
    logic [IN_W-1:0] bits;
    logic [    31:0] word;
    word = '0;
    for (int unsigned index = 0; index < IN_W; index++) begin
      if (index % 32 == 0) word = random_word();
      bits[index] = word[index%32];
    end
    return bits;
  endfunction

  function automatic int unsigned group_of(core_out_t bits);
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group_vector(bits, group) != '0) return group;
    end
    return GROUPS;
  endfunction

  // Payloads of low valids are undefined in the hart, so some cycles carry X
  function automatic core_out_t blank_payloads(core_out_t value);
    core_out_t blank;
    blank = value;
    if (!value.fetch.req.req || !value.fetch.req.even_en) blank.fetch.req.even_addr = 'x;
    if (!value.fetch.req.req || !value.fetch.req.odd_en) blank.fetch.req.odd_addr = 'x;
    if (!value.itcm_data.req.req) blank.itcm_data.req.addr = 'x;
    if (!value.itcm_data.req.req || !value.itcm_data.req.we) blank.itcm_data.req.wdata = 'x;
    if (!value.dtcm_data.req.req) blank.dtcm_data.req.addr = 'x;
    if (!value.dtcm_data.req.req || !value.dtcm_data.req.we) blank.dtcm_data.req.wdata = 'x;
    if (!value.ecc.dtcm_data.valid) blank.ecc.dtcm_data.data = 'x;
    if (!value.periph.req.valid) blank.periph.req.addr = 'x;
    if (!value.debug.reg_done) blank.debug.reg_rdata = 'x;
    if (!value.regfile.we[1]) blank.regfile.wdata[1] = 'x;
    return blank;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Hart reset and block levels of one cycle
  typedef struct packed {
    logic block;
    logic hart_reset_n;
    logic main_blocked;
  } core_step_t;

  localparam core_step_t IDLE_STEP = '{block: 1'b0, hart_reset_n: 1'b1, main_blocked: 1'b0};

  core_step_t core_plan[$];

  // What was driven in the last cycles, newest first
  core_out_t main_driven     [2];
  logic      block_driven    [2];
  int        released_cycles;  // cycles since the release of rst_n, -1 in reset

  // Knobs of the next cycle
  logic      flip_request;
  logic      flip_handshake;
  logic      main_flip_request;
  logic      main_flip_handshake;
  logic      clear_request;
  logic      quiet;
  core_out_t last_flip;
  core_out_t last_main_flip;

  // Counts of what the run reached
  int        cycles_run;
  int        flips_counted;
  int        flips_masked;
  int        flips_in_test;
  int        clears;
  int        clears_with_difference;
  int        tests_full;
  int        tests_short;
  int        tests_failed;
  int        clears_in_test;
  int        core_resets;
  int        blocks_alone;
  int        resets_alone;
  int        resets_skewed;
  int        window_main_flips;
  int        window_checker_cycles;
  int        block_hidden;
  int        block_flagged;
  int        reset_outside_block;
  int        system_resets;
  int        cycles_unmatched;

  int unsigned handshake_index[$];
  int unsigned payload_index[$];

  function automatic int unsigned pick_bit(logic handshake);
    if (handshake) return handshake_index[random_below(handshake_index.size())];
    return payload_index[random_below(payload_index.size())];
  endfunction

  // Core resets and blocks, planned a whole event ahead
  function automatic int unsigned core_reset_random(int unsigned bound);
    core_reset_rng = xorshift(core_reset_rng);
    return core_reset_rng % bound;
  endfunction

  // As the reset control drives them: the block rises a cycle ahead of the
  // hart reset and falls with its release, and the main side is blocked
  function automatic void plan_chip_reset(int unsigned length);
    core_plan.push_back('{block: 1'b1, hart_reset_n: 1'b1, main_blocked: 1'b1});
    repeat (length) core_plan.push_back('{block: 1'b1, hart_reset_n: 1'b0, main_blocked: 1'b1});
    core_resets++;
  endfunction

  function automatic void plan_core_reset();
    int unsigned kind;
    int unsigned length;
    logic        main_blocked;

    if (core_reset_random(100) != 0) return;
    kind = core_reset_random(20);
    length = 1 + core_reset_random(8);
    main_blocked = core_reset_random(4) != 0;
    if (kind < 12) begin
      plan_chip_reset(length);
    end else if (kind < 15) begin
      repeat (length) begin
        core_plan.push_back('{block: 1'b1, hart_reset_n: 1'b1, main_blocked: main_blocked});
      end
      blocks_alone++;
    end else if (kind < 17) begin
      repeat (length) core_plan.push_back('{block: 1'b0, hart_reset_n: 1'b0, main_blocked: 1'b0});
      resets_alone++;
    end else begin
      int unsigned block_start;
      int unsigned block_end;
      int unsigned reset_start;
      int unsigned reset_end;
      block_start = core_reset_random(6);
      block_end   = block_start + 1 + core_reset_random(8);
      reset_start = core_reset_random(6);
      reset_end   = reset_start + length;
      for (int unsigned cycle = 0; cycle < block_end || cycle < reset_end; cycle++) begin
        core_step_t step;
        step.block        = cycle >= block_start && cycle < block_end;
        step.hart_reset_n = !(cycle >= reset_start && cycle < reset_end);
        step.main_blocked = step.block && main_blocked;
        core_plan.push_back(step);
      end
      resets_skewed++;
    end
  endfunction

  // One cycle of stimulus, applied at the falling edge
  task automatic drive_cycle(input logic test_level);
    core_out_t next_main;
    core_out_t next_checker;
    core_step_t step;
    logic [OUT_W-1:0] flip;

    @(negedge clk);
    if (core_plan.size() == 0 && !quiet) plan_core_reset();
    step = core_plan.size() > 0 ? core_plan.pop_front() : IDLE_STEP;

    next_main = core_out_t'(random_bits_out());
    if (chance(30)) next_main = blank_payloads(next_main);
    if (released_cycles < 0) begin
      if (chance(50)) next_main = 'x;
    end

    // A main hart behind its block, now and then with a bit of its own
    if (step.main_blocked) begin
      next_main = blocked_value();
      if (main_flip_request || (!quiet && chance(3))) begin
        logic [OUT_W-1:0] main_flip;
        main_flip = '0;
        main_flip[pick_bit(main_flip_request ? main_flip_handshake : chance(50))] = 1'b1;
        next_main = core_out_t'(OUT_W'(next_main) ^ main_flip);
        last_main_flip = core_out_t'(main_flip);
        window_main_flips++;
      end
    end

    flip = '0;
    if (released_cycles >= 2) begin
      next_checker = main_driven[1];
      if (flip_request) begin
        int unsigned index;
        index = pick_bit(flip_handshake);
        flip[index] = 1'b1;
        next_checker = core_out_t'(OUT_W'(next_checker) ^ flip);
        last_flip = core_out_t'(flip);
      end
    end else begin
      // Nothing before the release may be compared, so these never match
      next_checker = chance(50) ? core_out_t'(random_bits_out()) : 'x;
      cycles_unmatched++;
    end

    // The unit must ignore the checker hart while the main sample's block
    // was high, so it drives anything then
    if (released_cycles >= 2 && block_driven[1]) begin
      next_checker = chance(50) ? core_out_t'(random_bits_out()) : 'x;
      window_checker_cycles++;
    end

    hart_block  = step.block;
    hart_rst_n  = step.hart_reset_n;
    main_out    = next_main;
    checker_out = next_checker;
    main_in     = core_in_t'(random_bits_in());
    test        = test_level;
    clear       = clear_request || (!quiet && chance(2));
    if (clear) clears++;
    if (clear && test_level) clears_in_test++;

    main_driven[1]  = main_driven[0];
    main_driven[0]  = next_main;
    block_driven[1] = block_driven[0];
    block_driven[0] = step.block;
    if (rst_n) released_cycles++;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, advanced at every rising edge
  // ---------------------------------------------------------------------------

  // Earlier cycles, newest first
  core_out_t         model_main_history   [3];
  core_out_t         model_checker_previous;
  logic              model_block_history  [3];
  core_in_t          model_in_history     [2];
  int                model_in_known;

  logic              model_error;
  logic [GROUPS-1:0] model_groups;
  logic              model_test_fail;
  logic              model_test_active;
  int unsigned       model_test_count;
  int unsigned       model_age;
  logic        [1:0] model_checker_rst;
  logic              model_checker_rst_last;

  task automatic model_reset();
    model_error       = 1'b0;
    model_groups      = '0;
    model_test_fail   = 1'b0;
    model_test_active = 1'b0;
    model_test_count  = 0;
    model_age         = 0;
    model_checker_rst = '0;
    model_checker_rst_last = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end
  end

  always @(posedge clk) begin
    // The input line runs in reset as well
    if (model_in_known >= 2 && checker_in !== model_in_history[1]) begin
      fail($sformatf("checker_in_o differs from main_in_i two cycles earlier"));
    end

    if (!rst_n) begin
      if (error !== 1'b0 || groups !== '0 || test_fail !== 1'b0 || checker_rst_n !== 1'b0) begin
        fail($sformatf(
             "outputs in rst_ni: error %b groups %b test_fail %b checker_rst_no %b",
             error,
             groups,
             test_fail,
             checker_rst_n
             ));
      end
    end else begin
      logic [GROUPS-1:0] compare;
      core_out_t         main_sample;
      core_out_t         checker_sample;
      logic              checker_blocked;
      logic              walk_short;

      cycles_run++;

      // Outputs of the cycle that ends here
      if (error !== model_error) fail($sformatf("error_o %b, expected %b", error, model_error));
      if (groups !== model_groups) begin
        fail($sformatf("groups_o %b, expected %b", groups, model_groups));
      end
      if (test_fail !== model_test_fail) begin
        fail($sformatf("test_fail_o %b, expected %b", test_fail, model_test_fail));
      end
      if (checker_rst_n !== model_checker_rst[1]) begin
        fail($sformatf("checker_rst_no %b, expected %b", checker_rst_n, model_checker_rst[1]));
      end

      // Compare of this cycle: main(c - 3) against checker(c - 1), or
      // against the blocked values when the block was high in c - 3
      main_sample     = model_main_history[2];
      checker_blocked = model_block_history[2];

      // The checker hart's reset clears the checker register to the blocked
      // values at once and holds it through the edge of its release. With
      // the block as the reset control drives it this lies inside the block.
      if (!model_checker_rst[1] || !model_checker_rst_last) begin
        if (!checker_blocked && model_age >= 3) reset_outside_block++;
        checker_blocked = 1'b1;
      end
      checker_sample = checker_blocked ? blocked_value() : model_checker_previous;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        logic armed;
        armed = model_age >= 3;
        if (model_test_active) begin
          logic [WIDE-1:0] main_view;
          logic [WIDE-1:0] checker_view;
          main_view = '0;
          checker_view = '0;
          if (armed) begin
            main_view    = group_vector(test_view(main_sample, main_sample), group);
            checker_view = group_vector(test_view(checker_sample, main_sample), group);
          end
          checker_view[model_test_count%group_size(group)] ^= 1'b1;
          compare[group] = main_view != checker_view;
        end else begin
          compare[group] = armed && group_differs(main_sample, checker_sample, group);
        end
      end

      // Which flips the compare counted, outside tests
      if (!model_test_active && model_age >= 3 && main_sample !== checker_sample) begin
        if (|compare) flips_counted++;
        else flips_masked++;
      end
      if (!model_test_active && model_age >= 3 && checker_blocked) begin
        logic hidden;
        hidden = 1'b0;
        for (int unsigned group = 0; group < GROUPS; group++) begin
          hidden |= group_differs(main_sample, model_checker_previous, group);
        end
        if (hidden) block_hidden++;
        if (|compare) block_flagged++;
      end

      walk_short = model_test_count < WALK_LENGTH - 1;
      if (test && !model_test_active) begin
        model_test_fail = 1'b0;
      end else if (model_test_active && (compare != ALL_GROUPS || (!test && walk_short))) begin
        if (!model_test_fail) tests_failed++;
        model_test_fail = 1'b1;
      end

      if (clear) begin
        model_groups = '0;
        model_error  = 1'b0;
      end
      model_groups |= compare;
      model_error |= |compare;

      model_test_count  = model_test_active ? model_test_count + 1 : 0;
      model_test_active = test;
      model_checker_rst_last = model_checker_rst[1];
      model_checker_rst = {model_checker_rst[0], hart_rst_n};
      if (model_age < 8) model_age++;
    end

    // Histories
    model_main_history[2]  = model_main_history[1];
    model_main_history[1]  = model_main_history[0];
    model_main_history[0]  = main_out;
    model_checker_previous = checker_out;
    model_block_history[2] = model_block_history[1];
    model_block_history[1] = model_block_history[0];
    model_block_history[0] = hart_block;
    model_in_history[1]    = model_in_history[0];
    model_in_history[0]    = main_in;
    if (model_in_known < 2) model_in_known++;
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  // Asserted at a falling edge, released just after a rising one like the
  // synchronized reset
  task automatic system_reset(input int unsigned cycles, input logic test_level);
    @(negedge clk);
    rst_n = 1'b0;
    released_cycles = -1;
    system_resets++;
    repeat (cycles) drive_cycle(test_level);
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    released_cycles = 0;
  endtask

  // A handshake bit of the checker differs in its cycle t + 2. The error and
  // that group's flag must be low in t + 3 and high in t + 4, and a clear in
  // t + 3 leaves that group alone.
  task automatic directed_latency(input logic clear_at_edge);
    int unsigned group;
    flip_request   = 1'b1;
    flip_handshake = 1'b1;
    drive_cycle(1'b0);
    flip_request = 1'b0;
    group = group_of(last_flip);
    @(posedge clk);
    #1ns;
    if (!clear_at_edge && error !== 1'b0) fail("error high before t + 4");
    clear_request = clear_at_edge;
    drive_cycle(1'b0);
    clear_request = 1'b0;
    @(posedge clk);
    #1ns;
    if (error !== 1'b1 || groups[group] !== 1'b1) begin
      fail($sformatf("group %0d difference not flagged at t + 4", group));
    end
    if (clear_at_edge && groups !== GROUPS'(1) << group) begin
      fail($sformatf("clear at the edge of a group %0d difference left %b", group, groups));
    end
  endtask

  task automatic run_test(input int unsigned length, input int block_at = -1);
    for (int unsigned cycle = 0; cycle < length; cycle++) begin
      if (int'(cycle) == block_at) plan_chip_reset(1 + random_below(8));
      flip_request = !quiet && chance(1);
      flip_handshake = chance(40);
      if (flip_request) flips_in_test++;
      drive_cycle(1'b1);
    end
    flip_request = 1'b0;
    if (length >= WALK_LENGTH) tests_full++;
    else tests_short++;
  endtask

  // The safety controller's procedure, with its expectations checked here
  task automatic safety_procedure(input int block_at = -1);
    quiet = 1'b1;
    repeat (4) drive_cycle(1'b0);
    run_test(WALK_LENGTH + 4, block_at);
    drive_cycle(1'b0);
    drive_cycle(1'b0);
    @(posedge clk);
    #1ns;
    if (error !== 1'b1 || groups !== ALL_GROUPS || test_fail !== 1'b0) begin
      fail($sformatf(
           "after a full self-test: error %b groups %b test_fail %b", error, groups, test_fail));
    end
    clear_request = 1'b1;
    drive_cycle(1'b0);
    clear_request = 1'b0;
    drive_cycle(1'b0);
    @(posedge clk);
    #1ns;
    if (error !== 1'b0 || groups !== '0 || test_fail !== 1'b0) begin
      fail($sformatf(
           "after the clear of a self-test: error %b groups %b test_fail %b",
           error,
           groups,
           test_fail
           ));
    end
    quiet = 1'b0;
  endtask

  // A test one compare short of the walk fails, one of exactly the walk passes
  task automatic walk_edges();
    quiet = 1'b1;
    repeat (4) drive_cycle(1'b0);
    run_test(WALK_LENGTH - 1);
    drive_cycle(1'b0);
    drive_cycle(1'b0);
    @(posedge clk);
    #1ns;
    if (test_fail !== 1'b1) fail("a test of W_max - 1 cycles did not fail");
    run_test(WALK_LENGTH);
    drive_cycle(1'b0);
    drive_cycle(1'b0);
    @(posedge clk);
    #1ns;
    if (test_fail !== 1'b0) fail("a test of W_max cycles failed");
    quiet = 1'b0;
  endtask

  // Empty pipeline and flags, checked
  task automatic settle_and_clear();
    repeat (5) drive_cycle(1'b0);
    clear_request = 1'b1;
    drive_cycle(1'b0);
    clear_request = 1'b0;
    drive_cycle(1'b0);
    @(posedge clk);
    #1ns;
    if (error !== 1'b0 || groups !== '0) begin
      fail($sformatf("flags before a directed block: error %b groups %b", error, groups));
    end
  endtask

  // Where a directed core reset carries its one difference
  typedef enum int {
    PLANT_NONE,
    PLANT_BEFORE,
    PLANT_AFTER,
    PLANT_MAIN_HANDSHAKE,
    PLANT_MAIN_PAYLOAD
  } plant_t;

  // A core reset as the reset control drives it, the block high in cycles
  // b to r - 1 and the checker hart random behind it. Offsets count from b.
  // Exactly the planted difference may set a flag, in its cycle t + 4.
  task automatic directed_block(input plant_t plant, input int unsigned length);
    int unsigned release_at;
    int          main_at;
    int          flag_at;
    int unsigned group;

    quiet = 1'b1;
    settle_and_clear();
    release_at = length + 1;
    case (plant)
      PLANT_BEFORE:         main_at = -1;
      PLANT_AFTER:          main_at = release_at;
      PLANT_MAIN_HANDSHAKE: main_at = random_below(release_at);
      PLANT_MAIN_PAYLOAD:   main_at = random_below(release_at);
      default:              main_at = -10;
    endcase
    flag_at = plant inside {PLANT_BEFORE, PLANT_AFTER, PLANT_MAIN_HANDSHAKE} ? main_at + 4 : -1;
    group = GROUPS;

    plan_chip_reset(length);
    for (int offset = 0; offset <= release_at + 6; offset++) begin
      flip_request        = plant inside {PLANT_BEFORE, PLANT_AFTER} && offset == main_at + 2;
      flip_handshake      = 1'b1;
      main_flip_request   = plant inside {PLANT_MAIN_HANDSHAKE, PLANT_MAIN_PAYLOAD}
                            && offset == main_at;
      main_flip_handshake = plant == PLANT_MAIN_HANDSHAKE;
      drive_cycle(1'b0);
      if (flip_request) group = group_of(last_flip);
      if (main_flip_request) group = group_of(last_main_flip);
      flip_request      = 1'b0;
      main_flip_request = 1'b0;

      // Outputs of cycle offset + 1
      @(posedge clk);
      #1ns;
      if (flag_at < 0 || offset + 1 < flag_at) begin
        if (error !== 1'b0 || groups !== '0) begin
          fail($sformatf("block plant %s, cycle b + %0d: error %b groups %b, expected none",
                         plant.name(), offset + 1, error, groups));
        end
      end else if (error !== 1'b1 || groups !== GROUPS'(1) << group) begin
        fail($sformatf("block plant %s, cycle b + %0d: error %b groups %b, expected group %0d",
                       plant.name(), offset + 1, error, groups, group));
      end
    end
    quiet = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned cycles;
    core_out_t   handshake;
    logic        coverage_ok;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    rng = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    core_reset_rng = 32'h0BAD_F00D ^ (seed * 32'h85EB_CA6B);
    $display("lockstep testbench: seed %0d, %0d random cycles", seed, cycles);

    if (group_size(int'(GROUP_ECC)) != WALK_LENGTH) fail("the ECC group is not W_max bits wide");
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group_size(group) > WALK_LENGTH) fail($sformatf("group %0d wider than ECC", group));
    end

    handshake = handshake_bits();
    for (int unsigned index = 0; index < OUT_W; index++) begin
      if (handshake[index]) handshake_index.push_back(index);
      else payload_index.push_back(index);
    end

    // A falling edge on rst_n, so a random start state is reset at once
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    hart_rst_n = 1'b0;
    hart_block = 1'b1;
    clear = 1'b0;
    test = 1'b0;
    main_out = 'x;
    checker_out = 'x;
    main_in = '0;
    flip_request = 1'b0;
    flip_handshake = 1'b0;
    main_flip_request = 1'b0;
    main_flip_handshake = 1'b0;
    clear_request = 1'b0;
    quiet = 1'b1;
    released_cycles = -1;
    foreach (main_driven[index]) main_driven[index] = 'x;
    foreach (block_driven[index]) block_driven[index] = 1'b1;

    repeat (4) core_plan.push_back('{block: 1'b1, hart_reset_n: 1'b0, main_blocked: 1'b1});
    system_reset(4, 1'b0);
    hart_rst_n = 1'b1;
    hart_block = 1'b0;
    repeat (10) drive_cycle(1'b0);

    // Directed: the four cycles, a clear at the edge of a new difference,
    // the safety procedure and the two walk lengths around W_max
    for (int round = 0; round < 40; round++) begin
      directed_latency(round % 2 == 1);
      repeat (3) drive_cycle(1'b0);
      clear_request = 1'b1;
      drive_cycle(1'b0);
      clear_request = 1'b0;
      drive_cycle(1'b0);
    end
    safety_procedure();
    walk_edges();

    // Directed: core resets with the block, and a self-test across one
    for (int round = 0; round < 30; round++) begin
      directed_block(plant_t'(round % 5), 1 + random_below(8));
    end
    directed_block(PLANT_AFTER, 1);
    directed_block(PLANT_BEFORE, 1);
    safety_procedure(0);
    safety_procedure(1 + random_below(WALK_LENGTH));
    safety_procedure(WALK_LENGTH + 1);
    quiet = 1'b0;

    // Random traffic
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (chance(3)) begin
        flip_request = 1'b1;
        flip_handshake = chance(40);
        drive_cycle(1'b0);
        flip_request = 1'b0;
        // A clear at the edge where this difference sets its flag
        if (chance(30)) begin
          clear_request = 1'b1;
          clears_with_difference++;
          drive_cycle(1'b0);
          clear_request = 1'b0;
        end
      end else if (random_below(2000) == 0) begin
        system_reset(1 + random_below(4), 1'b0);
      end else if (random_below(600) == 0) begin
        run_test(chance(50) ? WALK_LENGTH + 4 + random_below(40) : 1 + random_below(WALK_LENGTH));
      end else if (random_below(400) == 0) begin
        // A test request held through rst_ni starts a new test after it
        run_test(1 + random_below(20));
        system_reset(1 + random_below(3), 1'b1);
        run_test(1 + random_below(WALK_LENGTH + 10));
      end else begin
        drive_cycle(1'b0);
      end
    end

    // Settle, then the procedure once more at the end
    quiet = 1'b1;
    repeat (10) drive_cycle(1'b0);
    safety_procedure();

    $display("cycles %0d, flips counted %0d, masked %0d, in tests %0d", cycles_run, flips_counted,
             flips_masked, flips_in_test);
    $display("clears %0d (at a difference's edge %0d), tests full %0d short %0d", clears,
             clears_with_difference, tests_full, tests_short);
    $display("tests failed %0d, clears during tests %0d", tests_failed, clears_in_test);
    $display("core resets %0d, system resets %0d, checker cycles unmatched %0d", core_resets, system_resets,
             cycles_unmatched);
    $display("blocks alone %0d, resets alone %0d, skewed %0d, main flips in a block %0d",
             blocks_alone, resets_alone, resets_skewed, window_main_flips);
    $display("checker cycles behind a block %0d, compares the block hid %0d, flagged %0d",
             window_checker_cycles, block_hidden, block_flagged);
    $display("compares blocked by a checker hart reset outside the block %0d", reset_outside_block);

    coverage_ok = flips_counted >= 200 && flips_masked >= 50 && clears_with_difference >= 50
                  && tests_full >= 10 && tests_short >= 10 && tests_failed >= 10
                  && clears_in_test >= 10 && core_resets >= 50 && system_resets >= 5
                  && flips_in_test >= 5 && blocks_alone >= 20 && resets_alone >= 20
                  && resets_skewed >= 20 && window_main_flips >= 20 && block_hidden >= 200
                  && block_flagged >= 50;
    if (!coverage_ok) fail("random run did not reach its coverage minimum");

    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "lockstep testbench failed");
    end
    $finish;
  end

endmodule
