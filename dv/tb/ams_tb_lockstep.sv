// Lockstep checks of the top-level testbench, from our own compare of the two harts
module ams_tb_lockstep
  import ams_tb_pkg::*;
#(
    parameter bit LOCKSTEP = 1'b1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          cycle_known_i,
    input  int            cycle_i,
    input  int            epoch_i,
    input  hart_outputs_t main_i,
    input  hart_outputs_t checker_i,
    input  logic          error_i,
    input  logic [  7:0]  groups_i,
    input  logic          test_fail_i,
    output logic          clear_o,
    output logic          test_o
);

  // Widest group (ECC), which the self-test walk must cover
  localparam int unsigned WALK_LENGTH = 348;

  localparam int unsigned MAX_REPORTS = 10;

  int unsigned error_count;
  int unsigned reports;

  // Run options
  int          latency;
  logic  [7:0] ignored_groups;
  string       expect_text;
  logic  [7:0] expected_episodes[$];
  bit          any_groups       [$];
  bit          expect_given;
  logic  [7:0] injected_groups;
  int          injected_epoch;
  int          injected_cycle;
  int          clear_epoch      [$];
  int          clear_cycle      [$];
  int          test_epoch       [$];
  int          test_start       [$];
  int          test_length      [$];

  function automatic void fail(string text);
    error_count++;
    if (reports < MAX_REPORTS) $error("ams_tb_lockstep: %s", text);
    else if (reports == MAX_REPORTS) $display("ams_tb_lockstep: further errors not shown");
    reports++;
  endfunction

  function automatic void split_list(string text, ref string items[$]);
    int start;

    items.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // A cycle is "C" in the first run or "R.C" after R hart restarts
  function automatic void parse_cycle(string item, output int epoch, output int cycle);
    int dot;

    dot = -1;
    foreach (item[i]) if (item[i] == ".") dot = i;
    if (dot < 0) begin
      epoch = 0;
      cycle = item.atoi();
    end else begin
      epoch = item.substr(0, dot - 1).atoi();
      cycle = item.substr(dot + 1, item.len() - 1).atoi();
    end
  endfunction

  initial begin
    string text;
    string items[$];

    error_count = 0;
    reports = 0;

    // Detection latency of the model, changed only to show that the check fails
    latency = 4;
    void'($value$plusargs("lockstep_latency=%d", latency));

    // A fault in the main side of the output delay line is a difference
    // that only the compare sees: GROUPS:CYCLE adds the groups to our
    // compare of the main hart's outputs of CYCLE
    injected_groups = '0;
    injected_epoch = -1;
    injected_cycle = 0;
    if ($value$plusargs("lockstep_compare_fault=%s", text)) begin
      int colon;

      colon = -1;
      foreach (text[j]) if (text[j] == ":") colon = j;
      if (colon < 0) $fatal(1, "ams_tb_lockstep: bad +lockstep_compare_fault '%s'", text);
      injected_groups = 8'(text.substr(0, colon - 1).atohex());
      parse_cycle(text.substr(colon + 1, text.len() - 1), injected_epoch, injected_cycle);
    end

    // Groups left out of our compare, only to show that the error check fails
    ignored_groups = '0;
    if ($value$plusargs("lockstep_ignore=%s", text)) ignored_groups = 8'(text.atohex());

    // Groups of the first difference of every episode, "any" where the fault
    // site does not tell them, or "none"
    expect_given = $value$plusargs("lockstep_expect=%s", expect_text);
    if (expect_given && expect_text != "none") begin
      split_list(expect_text, items);
      foreach (items[i]) begin
        any_groups.push_back(items[i] == "any");
        expected_episodes.push_back(8'(items[i].atohex()));
      end
    end

    if ($value$plusargs("lockstep_clear=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        int epoch;
        int cycle;

        parse_cycle(items[i], epoch, cycle);
        clear_epoch.push_back(epoch);
        clear_cycle.push_back(cycle);
      end
    end

    // START:LENGTH, START as a cycle above
    if ($value$plusargs("lockstep_test=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        string item;
        int    colon;
        int    epoch;
        int    cycle;

        item  = items[i];
        colon = -1;
        foreach (item[j]) if (item[j] == ":") colon = j;
        if (colon < 0) $fatal(1, "ams_tb_lockstep: bad +lockstep_test item '%s'", item);
        parse_cycle(item.substr(0, colon - 1), epoch, cycle);
        test_epoch.push_back(epoch);
        test_start.push_back(cycle);
        test_length.push_back(item.substr(colon + 1, item.len() - 1).atoi());
      end
    end
  end

  // Cycle numbering of the commit check, taken 1 ns after the edge so that
  // it is settled: the testbench counts the cycle at the falling edge
  bit known;
  int cycle;
  int epoch;

  always @(posedge clk_i) begin
    #1;
    known = cycle_known_i;
    cycle = cycle_i + 1;
    epoch = epoch_i;
  end

  function automatic bit scheduled(ref int epochs[$], ref int cycles[$]);
    foreach (cycles[i]) if (epochs[i] == epoch && cycles[i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit test_scheduled();
    foreach (test_start[i]) begin
      if (test_epoch[i] == epoch && cycle >= test_start[i] &&
          cycle < test_start[i] + test_length[i])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drivers change 1 ns after the falling edge, like every other input
  initial begin
    clear_o = 1'b0;
    test_o  = 1'b0;
  end

  always @(negedge clk_i) begin
    #1;
    clear_o = known && scheduled(clear_epoch, clear_cycle);
    test_o  = known && test_scheduled();
  end

  // Edges since the rst_ni release: the cycle that begins at edge k has
  // edges == k, as on the interface page
  int unsigned edges;
  bit          clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk_i) clock_seen <= 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges <= 0;
    else edges <= edges + 1;
  end

  // Clear and test inputs as sampled at the last rising edge
  logic clear_sampled;
  logic test_sampled;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_sampled <= 1'b0;
      test_sampled  <= 1'b0;
    end else begin
      clear_sampled <= clear_o;
      test_sampled  <= test_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Model of the flags, the error and the self-test result, one step a cycle
  // at the falling edge, where every output and input holds its value of the
  // cycle
  // ---------------------------------------------------------------------------

  localparam int unsigned HISTORY = 16;

  hart_outputs_t       main_history    [HISTORY];
  bit                  compared_history[HISTORY];
  logic          [7:0] diff_history    [HISTORY];
  int                  cycle_history   [HISTORY];
  int                  epoch_history   [HISTORY];
  bit                  known_history   [HISTORY];

  logic          [7:0] flags;
  logic                fail_flag;
  bit                  test_seen;
  bit                  test_before;
  int unsigned         test_run;
  bit                  episode_open;
  int unsigned         episodes;
  int unsigned         differing_cycles;
  int unsigned         test_compares;
  int unsigned         test_cycles;
  int unsigned         tests_completed;
  int unsigned         clears;
  int unsigned         step;

  initial begin
    flags = '0;
    fail_flag = 1'b0;
    test_seen = 1'b0;
    test_before = 1'b0;
    test_run = 0;
    episode_open = 1'b0;
    episodes = 0;
    differing_cycles = 0;
    test_compares = 0;
    test_cycles = 0;
    tests_completed = 0;
    clears = 0;
    step = 0;
    foreach (compared_history[i]) begin
      compared_history[i] = 1'b0;
      diff_history[i] = '0;
      known_history[i] = 1'b0;
    end
  end

  function automatic string where(int unsigned back);
    int slot;

    slot = int'((step - back) % HISTORY);
    if (known_history[slot]) begin
      return $sformatf("cycle %0d (run %0d, edge %0d)", cycle_history[slot], epoch_history[slot],
                       edges - back);
    end
    return $sformatf("edge %0d after the rst_ni release", edges - back);
  endfunction

  function automatic void start_episode(logic [7:0] groups);
    string text;

    text = $sformatf("main hart differs from the checker hart in %s, groups %02h", where(2), groups);
    if (episodes < expected_episodes.size()) begin
      if (!any_groups[episodes] && groups !== expected_episodes[episodes]) begin
        fail($sformatf("%s, expected groups %02h", text, expected_episodes[episodes]));
      end else begin
        $display("ams_tb_lockstep: %s as expected", text);
      end
    end else begin
      fail(text);
    end
    episodes++;
  endfunction

  bit reset_before;

  initial reset_before = 1'b1;

  always @(negedge clk_i) begin
    logic [7:0] diff;
    logic [7:0] expected_flags;
    int         now;
    int         back;

    step++;
    now = int'(step % HISTORY);
    known_history[now] = known;
    cycle_history[now] = cycle;
    epoch_history[now] = epoch;

    if (!rst_ni) begin
      flags = '0;
      fail_flag = 1'b0;
      test_seen = 1'b0;
      test_before = 1'b0;
      test_run = 0;
      episode_open = 1'b0;
      foreach (compared_history[i]) begin
        compared_history[i] = 1'b0;
        diff_history[i] = '0;
      end
    end else begin

      // Our compare: the main hart two cycles back against the checker now.
      // The compare starts with the outputs of the cycle that begins at edge 2.
      main_history[now] = main_i;
      compared_history[now] = edges >= 2;
      diff = '0;
      back = int'((step - 2) % HISTORY);
      if (LOCKSTEP && compared_history[back]) begin
        diff = lockstep_differences(main_history[back], checker_i) & ~ignored_groups;
        if (known_history[back] && epoch_history[back] == injected_epoch &&
            cycle_history[back] == injected_cycle)
          diff |= injected_groups;
      end
      diff_history[back] = diff;
      if (diff != '0) begin
        if (differing_cycles < MAX_REPORTS) begin
          $display("ams_tb_lockstep: difference in %s, groups %02h", where(2), diff);
        end
        differing_cycles++;
        if (!episode_open) begin
          episode_open = 1'b1;
          start_episode(diff);
        end
      end

      // Clear and test as the lockstep unit sampled them at the edge that
      // began this cycle
      test_before = test_seen;
      test_seen = test_sampled;
      if (clear_sampled) begin
        clears++;
        episode_open = 1'b0;
      end

      expected_flags = clear_sampled ? '0 : flags;
      expected_flags |= diff_history[int'((step - latency) % HISTORY)];
      if (LOCKSTEP && test_before) begin
        expected_flags |= LOCKSTEP_ALL_GROUPS;
        test_compares++;
      end
      if (!LOCKSTEP) expected_flags = '0;
      flags = expected_flags;

      // Self-test result
      if (!LOCKSTEP) begin
        fail_flag = test_seen;
        if (test_seen) test_cycles++;
      end else begin
        if (test_seen && !test_before) begin
          fail_flag = 1'b0;
          test_run = 0;
        end
        if (test_seen) begin
          test_run++;
          test_cycles++;
        end
        if (!test_seen && test_before) begin
          if (test_run < WALK_LENGTH) fail_flag = 1'b1;
          else tests_completed++;
        end
      end
    end

    // Outputs against the model, from the first full cycle on. rst_ni may
    // fall at this very edge, before the asynchronous reset has reached the
    // outputs, so that step is left out.
    if (clock_seen && (rst_ni || reset_before)) begin
      if (error_i !== (flags != '0) || groups_i !== flags) begin
        fail($sformatf("%s: error %0b groups %02h expected, seen error %0b groups %02h", where(0),
                       flags != '0, flags, error_i, groups_i));
      end
      if (test_fail_i !== fail_flag) begin
        fail($sformatf("%s: lockstep_test_fail_o expected %0b seen %0b", where(0), fail_flag,
                       test_fail_i));
      end
    end
    reset_before = !rst_ni;
  end

  // Every scheduled clear and test must have been applied, and every
  // expected episode seen
  function automatic void report();
    if (expected_episodes.size() != episodes) begin
      fail($sformatf("%0d episodes of difference expected, %0d seen", expected_episodes.size(),
                     episodes));
    end
    if (clear_cycle.size() > clears) begin
      fail($sformatf("%0d clears scheduled, %0d applied", clear_cycle.size(), clears));
    end
    if (test_start.size() > 0 && test_cycles == 0) fail("self-test scheduled but never run");
    $display(
        "ams_tb_lockstep: %0d differing cycles in %0d episodes, %0d cycles of test request, %0d test compares, %0d walks completed, %0d clears",
        differing_cycles, episodes, test_cycles, test_compares, tests_completed, clears);
  endfunction

endmodule
