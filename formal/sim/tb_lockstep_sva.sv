// Random stimulus for the lockstep compare checker: equal streams two cycles
// apart with single-bit differences, payload noise under a low valid, clears,
// self-tests, both resets and the core reset's block
module tb_lockstep_sva;
  import ams_lockstep_pkg::*;
  import ams_lockstep_ref_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned OUT_W = $bits(core_out_t);
  localparam int unsigned IN_W = $bits(core_in_t);

  logic                   clk;
  logic                   rst_n;
  logic                   hart_rst_n;
  logic                   hart_block;
  logic                   checker_rst_n;
  core_in_t               main_in;
  core_in_t               checker_in;
  core_out_t              main_out;
  core_out_t              checker_out;
  logic                   clear;
  logic                   test;
  logic                   error;
  logic      [GROUPS-1:0] groups;
  logic                   test_fail;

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

  // Random numbers
  int unsigned rng;

  function automatic int unsigned next_random(int unsigned bound);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng % bound;
  endfunction

  function automatic logic [OUT_W-1:0] random_out();
    logic [OUT_W-1:0] value;
    for (int unsigned bit_index = 0; bit_index < OUT_W; bit_index += 16) begin
      value = (value << 16) | OUT_W'(next_random(1 << 16));
    end
    return value;
  endfunction

  function automatic logic [IN_W-1:0] random_in();
    logic [IN_W-1:0] value;
    for (int unsigned bit_index = 0; bit_index < IN_W; bit_index += 16) begin
      value = (value << 16) | IN_W'(next_random(1 << 16));
    end
    return value;
  endfunction

  // Always-compared bits and payload bits
  core_out_t   handshake_bits;
  core_out_t   payload_bits;
  int unsigned handshake_index[$];
  int unsigned payload_index  [$];

  initial begin
    handshake_bits = compared_bits('0);
    payload_bits   = compared_bits('1) & ~handshake_bits;
    for (int unsigned bit_index = 0; bit_index < OUT_W; bit_index++) begin
      if (handshake_bits[bit_index]) handshake_index.push_back(bit_index);
      if (payload_bits[bit_index]) payload_index.push_back(bit_index);
    end
  end

  // Event counts
  int unsigned handshake_flips;
  int unsigned payload_flips;
  int unsigned masked_flips;
  int unsigned compared_pairs;
  int unsigned clears_at_difference;
  int unsigned full_tests;
  int unsigned edge_tests;
  int unsigned short_tests;
  int unsigned failed_tests;
  int unsigned passed_tests;
  int unsigned system_resets;
  int unsigned hart_resets;
  int unsigned unblocked_resets;
  int unsigned block_pulses;
  int unsigned blocked_pairs;
  int unsigned error_rises;

  // One cycle of stimulus, applied after the falling edge
  core_out_t   main_q1;
  core_out_t   main_q2;
  logic        block_q1;
  logic        block_q2;
  int unsigned test_left;
  int unsigned hart_reset_left;
  logic        hart_reset_ahead;
  logic        hart_reset_blocked;
  int unsigned block_left;
  int unsigned clear_after;
  int unsigned mode;

  task automatic drive_cycle();
    core_out_t   flip;
    core_out_t   noise;
    int unsigned pick;

    // Core reset. Most come with the block, which rises a cycle ahead and
    // falls with the release as in the chip. The rest leave it low, so that
    // only the checker hart's reset clears its side.
    if (hart_reset_left != 0) begin
      hart_reset_left--;
    end else if (hart_reset_ahead) begin
      hart_reset_ahead = 1'b0;
      hart_reset_left  = 1 + next_random(6);
    end else if (next_random(400) == 0) begin
      hart_reset_blocked = next_random(4) != 0;
      if (hart_reset_blocked) begin
        hart_reset_ahead = 1'b1;
        hart_resets++;
      end else begin
        hart_reset_left = 1 + next_random(6);
        unblocked_resets++;
      end
    end
    hart_rst_n = hart_reset_left == 0;

    // Block pulses without a reset
    if (block_left != 0) begin
      block_left--;
    end else if (next_random(300) == 0) begin
      block_left = 1 + next_random(4);
      block_pulses++;
    end
    hart_block = block_left != 0 || hart_reset_ahead
              || (hart_reset_left != 0 && hart_reset_blocked);

    main_in = random_in();
    main_out = hart_block ? blocked_outputs() : random_out();

    // Checker side: the main output of two cycles before, its payloads
    // under a low valid replaced, and now and then one bit flipped. Behind
    // the block the checker hart's outputs are anything at all.
    noise = random_out() & ~compared_bits(main_q2);
    flip = '0;
    pick = next_random(100);
    if (block_q2) begin
      noise = random_out();
      if (|((noise ^ blocked_outputs()) & compared_bits(main_q2))) blocked_pairs++;
    end else if (pick < 3) begin
      flip[handshake_index[next_random(handshake_index.size())]] = 1'b1;
      handshake_flips++;
    end else if (pick < 8) begin
      flip[payload_index[next_random(payload_index.size())]] = 1'b1;
      if (|(flip & compared_bits(main_q2))) begin
        payload_flips++;
      end else begin
        masked_flips++;
      end
    end
    checker_out = block_q2 ? noise : (main_q2 & compared_bits(main_q2) | noise) ^ flip;
    if (|(flip & compared_bits(main_q2)) && next_random(3) == 0) clear_after = 2;

    main_q2  = main_q1;
    main_q1  = main_out;
    block_q2 = block_q1;
    block_q1 = hart_block;

    // Clear: random, or at the edge that takes a difference into its flags
    clear   = next_random(100) < 2;
    if (clear_after != 0) begin
      clear_after--;
      if (clear_after == 0) begin
        clear = 1'b1;
        clears_at_difference++;
      end
    end

    // Self-test: full walks, walks of one compare less to one more than
    // complete, and short ones
    if (test_left != 0) begin
      test_left--;
    end else if (next_random(1500) == 0) begin
      pick = next_random(3);
      if (pick == 0) begin
        test_left = WALK_MAX + 4 + next_random(8);
        full_tests++;
      end else if (pick == 1) begin
        test_left = WALK_MAX - 1 + edge_tests % 3;
        edge_tests++;
      end else begin
        test_left = 1 + next_random(WALK_MAX + 2);
        short_tests++;
      end
    end
    test = test_left != 0;

  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.error_o && !$past(u_dut.error_o)) error_rises++;
    if (rst_n && test_fail && !$past(test_fail)) failed_tests++;
    if (rst_n && $past(rst_n) && $past(test, 2) && !$past(test) && !test_fail && &groups) begin
      passed_tests++;
    end
    if (rst_n && u_dut.u_lockstep_compare_checker.compare_armed
        && |u_dut.u_lockstep_compare_checker.compare_diff) begin
      compared_pairs++;
    end
  end

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned wanted;
    bit          enough;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rng = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng == 0) rng = 1;
    $display("lockstep compare checker: seed %0d, %0d cycles", seed, cycles);

    rst_n              = 1'b0;
    hart_rst_n         = 1'b0;
    hart_block         = 1'b1;
    main_in            = '0;
    main_out           = '0;
    checker_out        = '0;
    main_q1            = '0;
    main_q2            = '0;
    block_q1           = 1'b1;
    block_q2           = 1'b1;
    clear              = 1'b0;
    test               = 1'b0;
    test_left          = 0;
    hart_reset_left    = 0;
    hart_reset_ahead   = 1'b0;
    hart_reset_blocked = 1'b1;
    block_left         = 0;
    clear_after        = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      drive_cycle();

      // System reset, asserted inside the cycle and released after an edge
      if (next_random(3000) == 0) begin
        #(CLOCK_PERIOD / 4);
        rst_n      = 1'b0;
        hart_rst_n = 1'b0;
        test_left  = 0;
        system_resets++;
        repeat (1 + next_random(3)) @(negedge clk);
        rst_n = 1'b1;
        drive_cycle();
      end
      @(negedge clk);
    end

    $display("flips: %0d handshake, %0d payload, %0d masked payload; %0d compared differences",
             handshake_flips, payload_flips, masked_flips, compared_pairs);
    $display("clears at a difference %0d, tests %0d full, %0d at the walk's end, %0d short",
             clears_at_difference, full_tests, edge_tests, short_tests);
    $display("tests failed %0d, passed %0d", failed_tests, passed_tests);
    $display("system resets %0d, core resets %0d with the block and %0d without, error rises %0d",
             system_resets, hart_resets, unblocked_resets, error_rises);
    $display("block pulses %0d, blocked pairs with a differing checker side %0d", block_pulses,
             blocked_pairs);

    // Every kind of stimulus must have occurred for the run to count
    wanted = cycles / 20000;
    if (wanted == 0) wanted = 1;
    enough = handshake_flips >= wanted && payload_flips >= wanted && masked_flips >= wanted
          && clears_at_difference >= wanted && full_tests >= wanted && edge_tests >= wanted
          && short_tests >= wanted
          && failed_tests >= wanted && passed_tests >= wanted && system_resets >= wanted
          && hart_resets >= wanted && unblocked_resets >= wanted && block_pulses >= wanted
          && blocked_pairs >= wanted;
    if (enough) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: stimulus too thin");
    end
    $finish;
  end

endmodule
