// Unit testbench of the fetch path
module tb_fetch #(
    parameter int unsigned QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT
);

  import ams_pkg::*;
  import tb_fetch_pkg::*;

  localparam int unsigned WORDS = ITCM_WORDS;
  localparam int unsigned CLOCK_PERIOD = 10;

  // Timing guarantees only hold at the full queue depth
  localparam bit TIMING_CHECKS = QUEUE_DEPTH >= FETCH_QUEUE_DEPTH_DEFAULT;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  logic                             freeze;
  fetch_redirect_t                  redirect;
  itcm_fetch_req_t                  itcm_req;
  logic                             itcm_gnt;
  logic            [TCM_WORD_W-1:0] itcm_even_rdata;
  logic            [TCM_WORD_W-1:0] itcm_odd_rdata;
  tcm_ecc_report_t                  ecc_even;
  tcm_ecc_report_t                  ecc_odd;
  fetch_instr_t    [           1:0] id_instr;
  logic            [           1:0] id_issue_cnt;

  ams_fetch #(
      .FETCH_QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .freeze_i         (freeze),
      .redirect_i       (redirect),
      .itcm_req_o       (itcm_req),
      .itcm_gnt_i       (itcm_gnt),
      .itcm_even_rdata_i(itcm_even_rdata),
      .itcm_odd_rdata_i (itcm_odd_rdata),
      .ecc_even_o       (ecc_even),
      .ecc_odd_o        (ecc_odd),
      .id_instr_o       (id_instr),
      .id_issue_cnt_i   (id_issue_cnt)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------

  tb_random        rng;
  logic     [63:0] image         [WORDS];  // program as written
  logic     [71:0] stored        [WORDS];  // as the RAM holds it, errors included
  int              error_kind    [WORDS];  // 0 none, 1 single, 2 double
  bit              word_used     [WORDS];  // an instruction from it was taken
  bit              word_reported [WORDS];
  int              errors_planted[    3];

  function automatic bit in_itcm_tb(logic [31:0] addr);
    return addr >= ITCM_BASE && addr < ITCM_BASE + ITCM_BYTES;
  endfunction

  function automatic logic [15:0] image_hw(logic [31:0] addr);
    logic [63:0] word = image[addr[15:3]];
    return word[16*addr[2:1]+:16];
  endfunction

  task automatic build_image();
    int          halfword = 0;
    logic [31:0] instr;
    int          size;
    logic [15:0] halfwords    [WORDS*4];
    while (halfword < WORDS * 4) begin
      size = random_instr(rng, instr);
      if (halfword == WORDS * 4 - 1 && size == 2) continue;
      halfwords[halfword] = instr[15:0];
      if (size == 2) halfwords[halfword+1] = instr[31:16];
      halfword += size;
    end
    // A 32-bit instruction whose upper half would lie past the end of ITCM
    instr = plain32(rng);
    halfwords[WORDS*4-1] = instr[15:0];
    for (int w = 0; w < WORDS; w++) begin
      image[w] = {halfwords[4*w+3], halfwords[4*w+2], halfwords[4*w+1], halfwords[4*w]};
      stored[w] = secded_encode(image[w]);
      error_kind[w] = 0;
      if (rng.chance_per_mille(25)) begin
        int flip_bit = rng.below(72);
        stored[w][flip_bit] ^= 1'b1;
        error_kind[w] = 1;
      end else if (rng.chance_per_mille(12)) begin
        int first_bit = rng.below(72);
        int second_bit = (first_bit + 1 + rng.below(71)) % 72;
        stored[w][first_bit] ^= 1'b1;
        stored[w][second_bit] ^= 1'b1;
        error_kind[w] = 2;
      end
      errors_planted[error_kind[w]]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected stream, walked from the image
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          fault;
    bit          fault_upper;
    bit          fault_ecc;
    bit          is32;
    bit          taken;
    logic [31:0] instr;
    logic [31:0] next_pc;
  } expect_t;

  function automatic expect_t expect_at(logic [31:0] pc);
    expect_t        result;
    logic    [15:0] low;
    logic    [31:0] upper_pc;
    int             offset;
    bit             taken;
    result = '{default: 0};
    result.next_pc = pc + 2;
    if (!in_itcm_tb(pc)) begin
      result.fault = 1;
      return result;
    end
    if (error_kind[pc[15:3]] == 2) begin
      result.fault     = 1;
      result.fault_ecc = 1;
      return result;
    end
    low = image_hw(pc);
    result.instr = {16'h0, low};
    if (low[1:0] != 2'b11) begin
      predict({16'h0, low}, taken, offset);
      result.taken   = taken;
      result.next_pc = taken ? pc + offset : pc + 2;
      return result;
    end
    result.is32 = 1;
    upper_pc = pc + 2;
    if (!in_itcm_tb(upper_pc) || error_kind[upper_pc[15:3]] == 2) begin
      result.fault       = 1;
      result.fault_upper = 1;
      result.fault_ecc   = in_itcm_tb(upper_pc);
      return result;
    end
    result.instr = {image_hw(upper_pc), low};
    predict(result.instr, taken, offset);
    result.taken   = taken;
    result.next_pc = taken ? pc + offset : pc + 4;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  // Cover points of the test plan
  typedef enum int {
    COV_TAKEN_HW0,
    COV_TAKEN_HW1,
    COV_TAKEN_HW2,
    COV_TAKEN_HW3,
    COV_TAKEN_SPLIT,
    COV_BOTH_REDIRECTS,
    COV_LOST_FIRST_READ,
    COV_LOST_SEQUENTIAL_READ,
    COV_END_OF_ITCM,
    COV_FAULT_UPPER_ECC,
    COV_FREEZE_IF2,
    COV_FREEZE_IF3,
    COV_FREEZE_QUEUE,
    COV_FREEZE_REDIRECT,
    COV_COUNT
  } cover_e;

  int cover_hits[COV_COUNT];

  typedef enum int {
    CONSUME_MAX,    // back end takes all it may, obeying the release rule
    CONSUME_RANDOM  // back end takes 0 to 2 at random
  } consume_mode_e;

  typedef struct {
    string         name;
    int            cycles;
    consume_mode_e mode;
    int            steal_percent;
    bit            slots;
    int            redirect_per_mille;
    int            stall_per_mille;
    bit            strict;              // no lost ITCM cycle, so no bubble at all
  } phase_t;

  int            errors;
  bit            trace;
  int            checks;
  longint        cycle;
  longint        ucycle;  // unfrozen cycles
  phase_t        phase;

  // Expected stream
  bit            exp_active;
  logic   [31:0] exp_pc;
  bit            halted;
  int            trap_countdown;

  // Back end model
  int            stall_left;
  bit            issue_frozen;  // the previous unfrozen cycle lost the ITCM
  bit            redirect_held;

  // Release rule and the guarantees
  bit            stream_open;  // release not reached yet
  int            release_left;
  longint        stream_anchor;
  int            stream_kind;  // 0 back end redirect, 1 lookahead transfer
  logic   [31:0] stream_target;
  bit            stream_offered;
  int            stream_steals;
  int            stream_bubbles;
  bit            stream_span;
  bit            stream_after_full;
  longint        last_full;
  int            strict_count                                               [2] [5];
  int            strict_max                                                 [2] [5];
  int            strict_after_full;
  int            if3_holds;
  int            freeze_captures;
  int            latency_count                                              [2] [5];
  int            latency_max                                                [2] [5];
  int            bubbles_total;
  int            steals_total;
  int            taken_total;
  int            transfers_taken;
  int            redirects_total;

  // ECC reports due, by bank and unfrozen cycle modulo 4
  bit            ecc_due                                                    [2] [4];
  logic   [12:0] ecc_due_addr                                               [2] [4];
  logic   [ 7:0] ecc_due_syn                                                [2] [4];
  bit            ecc_due_unc                                                [2] [4];
  logic   [63:0] ecc_due_data                                               [2] [4];
  int            ecc_reports                                                [3];

  // Read data after the next edge
  bit            next_even_set;
  bit            next_odd_set;
  logic   [71:0] next_even;
  logic   [71:0] next_odd;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic logic [31:0] random_target();
    int unsigned pick = rng.below(100);
    if (pick < 88) return ITCM_BASE + (rng.below(ITCM_BYTES) & ~32'h1);
    if (pick < 94) return ITCM_BASE + ITCM_BYTES - 16 + (rng.below(16) & ~32'h1);
    return {rng.next()} & ~32'h1;
  endfunction

  function automatic void clear_models();
    exp_active     = 0;
    halted         = 0;
    trap_countdown = 0;
    stall_left     = 0;
    issue_frozen   = 0;
    redirect_held  = 0;
    stream_open    = 0;
    stream_offered = 1;
    last_full      = -100;
    foreach (ecc_due[b, i]) ecc_due[b][i] = 0;
  endfunction

  function automatic void open_stream(int kind, logic [31:0] target);
    expect_t first;
    stream_open       = 1;
    release_left      = 2;
    stream_anchor     = ucycle;
    stream_kind       = kind;
    stream_target     = target;
    stream_offered    = 0;
    stream_steals     = 0;
    stream_bubbles    = 0;
    first             = expect_at(target);
    stream_span       = target[2:1] == 2'd3 && first.is32 && !first.fault;
    stream_after_full = ucycle - last_full <= 6;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the offered slots
  // ---------------------------------------------------------------------------

  function automatic void check_slot(int slot, fetch_instr_t offered, expect_t expected,
                                     logic [31:0] pc);
    string where;
    checks++;
    where = $sformatf("slot %0d pc %08h", slot, pc);
    if (offered.pc !== pc) begin
      fail($sformatf("%s: offered pc %08h", where, offered.pc));
      return;
    end
    if (offered.btic_hit !== 1'b0) fail($sformatf("%s: btic_hit set", where));
    if (offered.fault !== expected.fault || offered.fault_upper !== expected.fault_upper
        || offered.fault_ecc !== expected.fault_ecc) begin
      fail($sformatf(
           "%s: fault %0b upper %0b ecc %0b, expected %0b %0b %0b",
           where,
           offered.fault,
           offered.fault_upper,
           offered.fault_ecc,
           expected.fault,
           expected.fault_upper,
           expected.fault_ecc
           ));
      return;
    end
    if (expected.fault_upper) begin
      if (offered.compressed !== 1'b0 || offered.instr[15:0] !== expected.instr[15:0]) begin
        fail($sformatf(
             "%s: lower half %04h, expected %04h", where, offered.instr[15:0], expected.instr[15:0]
             ));
      end
      return;
    end
    if (expected.fault) return;
    if (offered.instr !== expected.instr || offered.compressed !== !expected.is32) begin
      fail($sformatf(
           "%s: instr %08h compressed %0b, expected %08h",
           where,
           offered.instr,
           offered.compressed,
           expected.instr
           ));
    end
    if (offered.pred_taken !== expected.taken) begin
      fail($sformatf("%s: pred_taken %0b, expected %0b", where, offered.pred_taken, expected.taken
           ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------

  task automatic run_cycle();
    bit             frozen;
    bit             steal;
    bit             redirect_now;
    logic    [31:0] redirect_target;
    expect_t        expected0;
    expect_t        expected1;
    int             available;
    int             take;
    bit             released;
    bit             bubble;

    @(posedge clk);
    cycle++;
    #1;
    if (next_even_set) itcm_even_rdata = next_even;
    if (next_odd_set) itcm_odd_rdata = next_odd;
    next_even_set = 0;
    next_odd_set = 0;

    // Slot cycle, redirect and data access for this cycle
    frozen = phase.slots && (cycle % 16 == 15);
    steal = !frozen && rng.chance(phase.steal_percent);
    if (redirect_held) begin
      redirect_now    = 1;
      redirect_target = redirect.target;
    end else begin
      redirect_now    = 0;
      redirect_target = '0;
      if (halted && !frozen) begin
        if (trap_countdown == 0) begin
          redirect_now    = 1;
          redirect_target = random_target();
        end else begin
          trap_countdown--;
        end
      end else if (rng.chance_per_mille(phase.redirect_per_mille)) begin
        redirect_now    = 1;
        redirect_target = random_target();
      end
    end
    redirect_held   = redirect_now && frozen;
    freeze          = frozen;
    redirect.valid  = redirect_now;
    redirect.target = redirect_target;
    #1;

    // Grant
    if (frozen && itcm_req.req) fail("request in a frozen cycle");
    itcm_gnt  = itcm_req.req && !steal && !frozen;

    // Back end: how many instructions it takes
    released  = !stream_open || release_left == 0;
    available = 0;
    if (id_instr[0].valid) begin
      available = 1;
      if (id_instr[1].valid && !id_instr[0].pred_taken && !id_instr[0].fault) available = 2;
    end
    if (id_instr[1].valid && !id_instr[0].valid) fail("slot 1 valid without slot 0");
    take = 0;
    if (!frozen && !redirect_now && !halted && exp_active && !issue_frozen) begin
      if (stall_left > 0) begin
        stall_left--;
      end else if (rng.chance_per_mille(phase.stall_per_mille)) begin
        stall_left = 1 + rng.below(16);
      end else if (phase.mode == CONSUME_MAX) begin
        if (released) take = available;
      end else begin
        take = rng.below(available + 1);
      end
    end
    id_issue_cnt = take[1:0];
    #1;
    if (trace) begin
      $display(
          "%0d u%0d fz%0b rd%0b %08h req%0b e%0b:%03h o%0b:%03h gnt%0b | s0 %0b %08h %08h t%0b | s1 %0b %08h %08h | take %0d exp %08h",
          cycle, ucycle, frozen, redirect_now, redirect_target, itcm_req.req, itcm_req.even_en,
          itcm_req.even_addr, itcm_req.odd_en, itcm_req.odd_addr, itcm_gnt, id_instr[0].valid,
          id_instr[0].pc, id_instr[0].instr, id_instr[0].pred_taken, id_instr[1].valid,
          id_instr[1].pc, id_instr[1].instr, take, exp_pc);
    end

    if (!frozen) begin
      // Target offered: latency against the guarantee
      if (exp_active && !halted && !stream_offered && id_instr[0].valid
          && exp_pc == stream_target && !redirect_now) begin
        int latency = int'(ucycle - stream_anchor);
        int bin = stream_span ? 4 : stream_target[2:1];
        stream_offered = 1;
        latency_count[stream_kind][bin]++;
        if (latency > latency_max[stream_kind][bin]) latency_max[stream_kind][bin] = latency;
        if (phase.strict) begin
          strict_count[stream_kind][bin]++;
          if (latency > strict_max[stream_kind][bin]) strict_max[stream_kind][bin] = latency;
          if (stream_kind == 1 && stream_after_full) strict_after_full++;
          if (stream_kind == 0 && latency != 3) begin
            fail($sformatf("redirect target %08h offered in cycle t+%0d", stream_target, latency));
          end
        end
        if (TIMING_CHECKS && latency > 3 + stream_steals) begin
          fail($sformatf(
               "%s target %08h offered %0d cycles after its anchor, %0d reads lost",
               stream_kind ? "lookahead" : "redirect",
               stream_target,
               latency,
               stream_steals
               ));
        end
      end

      // Offered slots against the expected stream
      if (!exp_active && id_instr[0].valid) fail("instruction offered before any redirect");
      if (exp_active && !halted && !redirect_now) begin
        expected0 = expect_at(exp_pc);
        if (id_instr[0].valid) begin
          check_slot(0, id_instr[0], expected0, exp_pc);
          if (id_instr[1].valid && !expected0.fault && !expected0.taken) begin
            expected1 = expect_at(expected0.next_pc);
            check_slot(1, id_instr[1], expected1, expected0.next_pc);
          end
        end
      end

      // Bubbles: from the release on, the back end never waits for bytes
      if (TIMING_CHECKS && phase.mode == CONSUME_MAX && exp_active && !halted && !redirect_now
          && !issue_frozen && stall_left == 0 && released) begin
        bubble = !id_instr[0].valid
               || (!id_instr[0].pred_taken && !id_instr[0].fault && !id_instr[1].valid);
        if (bubble) begin
          bubbles_total++;
          stream_bubbles++;
          if (phase.strict || stream_bubbles > stream_steals) begin
            fail($sformatf(
                 "aligner short of bytes at pc %08h, %0d bubbles, %0d reads lost",
                 exp_pc,
                 stream_bubbles,
                 stream_steals
                 ));
          end
        end
      end

      // Instructions taken
      for (int s = 0; s < take; s++) begin
        expect_t expected = expect_at(exp_pc);
        taken_total++;
        if (in_itcm_tb(exp_pc)) word_used[exp_pc[15:3]] = 1;
        if (expected.is32 && in_itcm_tb(exp_pc + 2)) word_used[(exp_pc+2)>>3&13'h1FFF] = 1;
        if (expected.fault) begin
          halted         = 1;
          trap_countdown = rng.below(4);
          if (expected.fault_upper) begin
            cover_hits[expected.fault_ecc?COV_FAULT_UPPER_ECC : COV_END_OF_ITCM]++;
          end
          break;
        end
        if (expected.taken) begin
          if (expected.is32 && exp_pc[2:1] == 2'd3) cover_hits[COV_TAKEN_SPLIT]++;
          else cover_hits[COV_TAKEN_HW0+exp_pc[2:1]]++;
        end
        exp_pc = expected.next_pc;
        if (expected.taken) begin
          transfers_taken++;
          open_stream(1, exp_pc);
          break;
        end
      end

      // Release rule countdown
      if (stream_open && !released && ucycle > stream_anchor && !issue_frozen) begin
        release_left--;
      end

      // New stream from the back end
      if (redirect_now) begin
        redirects_total++;
        exp_active = 1;
        exp_pc     = redirect_target;
        halted     = 0;
        stall_left = 0;
        open_stream(0, redirect_target);
      end

      // ECC reports due now
      check_ecc(0, ecc_even);
      check_ecc(1, ecc_odd);

      // Reads granted now report two unfrozen cycles later
      if (itcm_gnt) begin
        if (itcm_req.even_en) schedule_read(0, itcm_req.even_addr);
        if (itcm_req.odd_en) schedule_read(1, itcm_req.odd_addr);
      end
      if (steal) begin
        steals_total++;
        if (stream_open || exp_active) stream_steals++;
        next_even_set = 1;
        next_odd_set  = 1;
        next_even     = {rng.next(), rng.next(), rng.next()};
        next_odd      = {rng.next(), rng.next(), rng.next()};
      end
      issue_frozen = steal;
      if (redirect_now && u_dut.lookahead_valid) cover_hits[COV_BOTH_REDIRECTS]++;
      if (itcm_req.req && !itcm_gnt) begin
        cover_hits[u_dut.if1_first?COV_LOST_FIRST_READ : COV_LOST_SEQUENTIAL_READ]++;
      end
      if (u_dut.queue_count == QUEUE_DEPTH) last_full = ucycle;
      if (u_dut.if3_hold) if3_holds++;
      ucycle++;
    end else begin
      if (u_dut.if2_hold_capture) freeze_captures++;
      if (u_dut.if2_lane_q[0].read) cover_hits[COV_FREEZE_IF2]++;
      if (u_dut.if3_lane_q[0].live) cover_hits[COV_FREEZE_IF3]++;
      if (id_instr[0].valid) cover_hits[COV_FREEZE_QUEUE]++;
      if (redirect_now) cover_hits[COV_FREEZE_REDIRECT]++;
      if (ecc_even.valid || ecc_odd.valid) fail("ECC report in a frozen cycle");
      if (rng.chance(50)) begin
        next_even_set = 1;
        next_odd_set  = 1;
        next_even     = {rng.next(), rng.next(), rng.next()};
        next_odd      = {rng.next(), rng.next(), rng.next()};
      end
    end
  endtask

  function automatic void schedule_read(int bank, logic [11:0] bank_addr);
    int         word = {bank_addr, bank[0]};
    int         due = int'((ucycle + 2) % 4);
    logic [7:0] syndrome = secded_syndrome(stored[word]);
    if (bank == 0) begin
      next_even_set = 1;
      next_even     = stored[word];
    end else begin
      next_odd_set = 1;
      next_odd     = stored[word];
    end
    if (ecc_due[bank][due]) fail("two reads due on one bank");
    ecc_due[bank][due] = syndrome != 0;
    ecc_due_addr[bank][due] = word[12:0];
    ecc_due_syn[bank][due] = syndrome;
    ecc_due_unc[bank][due] = error_kind[word] == 2;
    ecc_due_data[bank][due] = image[word];
    if ((syndrome != 0) != (error_kind[word] != 0))
      fail("testbench code does not see a planted error");
  endfunction

  function automatic void check_ecc(int bank, tcm_ecc_report_t report);
    int due = int'(ucycle % 4);
    checks++;
    if (report.valid !== ecc_due[bank][due]) begin
      fail($sformatf(
           "bank %0d ECC report valid %0b, expected %0b", bank, report.valid, ecc_due[bank][due]));
    end else if (report.valid) begin
      ecc_reports[ecc_due_unc[bank][due]?2 : 1]++;
      word_reported[report.addr] = 1;
      if (report.addr !== ecc_due_addr[bank][due] || report.syndrome !== ecc_due_syn[bank][due]
          || report.uncorrectable !== ecc_due_unc[bank][due]) begin
        fail($sformatf(
             "bank %0d ECC report addr %04h syndrome %02h unc %0b, expected %04h %02h %0b",
             bank,
             report.addr,
             report.syndrome,
             report.uncorrectable,
             ecc_due_addr[bank][due],
             ecc_due_syn[bank][due],
             ecc_due_unc[bank][due]
             ));
      end else if (!report.uncorrectable && report.data !== ecc_due_data[bank][due]) begin
        fail($sformatf(
             "bank %0d ECC report data %016h, expected %016h",
             bank,
             report.data,
             ecc_due_data[bank][due]
             ));
      end
    end
    ecc_due[bank][due] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic run_phase(phase_t next);
    int bubbles_before = bubbles_total;
    phase = next;
    for (int c = 0; c < phase.cycles; c++) run_cycle();
    $display("phase %-12s %6d cycles, bubbles %0d", phase.name, phase.cycles,
             bubbles_total - bubbles_before);
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n        = 1'b0;
    redirect     = '0;
    freeze       = 1'b0;
    id_issue_cnt = '0;
    itcm_gnt     = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    clear_models();
  endtask

  // Idle after reset: nothing is read or offered before the first redirect
  task automatic check_idle(int cycles);
    phase_t idle = '{
        name: "idle",
        cycles: 0,
        mode: CONSUME_MAX,
        steal_percent: 0,
        slots: 0,
        redirect_per_mille: 0,
        stall_per_mille: 0,
        strict: 1
    };
    phase = idle;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      #2;
      if (itcm_req.req) fail("request before the first redirect");
      if (id_instr[0].valid) fail("instruction offered before the first redirect");
    end
  endtask

  initial begin
    int unsigned seed;
    int          cycles;
    int          missing;
    phase_t      phases  [$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    trace = $test$plusargs("trace");
    rng   = new(seed);
    $display("fetch testbench: seed %0d, queue depth %0d", seed, QUEUE_DEPTH);

    build_image();
    $display("planted: %0d single and %0d double errors in %0d words", errors_planted[1],
             errors_planted[2], WORDS);

    rst_n           = 1'b0;
    freeze          = 1'b0;
    redirect        = '0;
    itcm_gnt        = 1'b0;
    id_issue_cnt    = '0;
    itcm_even_rdata = '0;
    itcm_odd_rdata  = '0;
    clear_models();
    apply_reset(3);
    check_idle(20);

    phases.push_back('{name: "strict", cycles: cycles, mode: CONSUME_MAX, steal_percent: 0,
                     slots: 0, redirect_per_mille: 20, stall_per_mille: 20, strict: 1});
    phases.push_back('{name: "lost-reads", cycles: cycles, mode: CONSUME_MAX, steal_percent: 10,
                     slots: 1, redirect_per_mille: 20, stall_per_mille: 20, strict: 0});
    phases.push_back('{name: "random", cycles: cycles, mode: CONSUME_RANDOM, steal_percent: 15,
                     slots: 1, redirect_per_mille: 30, stall_per_mille: 10, strict: 0});
    phases.push_back('{name: "redirect-all", cycles: cycles / 20, mode: CONSUME_RANDOM,
                     steal_percent: 10, slots: 1, redirect_per_mille: 1000, stall_per_mille: 0,
                     strict: 0});
    phases.push_back('{name: "redirect-half", cycles: cycles / 3, mode: CONSUME_RANDOM,
                     steal_percent: 10, slots: 1, redirect_per_mille: 300, stall_per_mille: 0,
                     strict: 0});
    foreach (phases[p]) run_phase(phases[p]);

    // Reset in mid-traffic, then idle and a strict run again
    apply_reset(2);
    check_idle(10);
    run_phase('{name: "after-reset", cycles: cycles / 2, mode: CONSUME_MAX, steal_percent: 0,
              slots: 0, redirect_per_mille: 20, stall_per_mille: 30, strict: 1});

    // Summary
    $display("taken %0d instructions, %0d lookahead transfers, %0d redirects, %0d reads lost",
             taken_total, transfers_taken, redirects_total, steals_total);
    $display("ECC reports: %0d corrected, %0d uncorrectable", ecc_reports[1], ecc_reports[2]);
    begin
      int used_kind[3][2];
      foreach (used_kind[k, u]) used_kind[k][u] = 0;
      for (int w = 0; w < WORDS; w++) begin
        if (word_reported[w]) used_kind[error_kind[w]][word_used[w]]++;
      end
      $display(
          "words with errors read: single %0d used / %0d never used, double %0d used / %0d never used",
          used_kind[1][1], used_kind[1][0], used_kind[2][1], used_kind[2][0]);
      if (used_kind[1][1] == 0 || used_kind[1][0] == 0 || used_kind[2][1] == 0
          || used_kind[2][0] == 0) begin
        fail("an error class was not exercised");
      end
    end
    // Target offered, counted from the redirect cycle or the cycle the
    // transfer was taken: all phases, then the phases without lost reads
    missing = 0;
    $display("target offered         all phases          no lost reads");
    for (int kind = 0; kind < 2; kind++) begin
      for (int bin = 0; bin < 5; bin++) begin
        $display("%-9s %-12s %6d, longest %0d   %6d, longest %0d", kind ? "lookahead" : "redirect",
                 bin == 4 ? "32-bit at 6" : $sformatf("offset %0d", 2 * bin),
                 latency_count[kind][bin], latency_max[kind][bin], strict_count[kind][bin],
                 strict_max[kind][bin]);
        if (latency_count[kind][bin] == 0) missing++;
        if (TIMING_CHECKS && strict_count[kind][bin] == 0) missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d target bins never measured", missing));
    $display(
        "lookahead targets after a full queue %0d, IF3 holds %0d, read data kept in a slot cycle %0d",
        strict_after_full, if3_holds, freeze_captures);
    if (TIMING_CHECKS && strict_after_full == 0) fail("no lookahead transfer after a full queue");
    if (if3_holds == 0 || freeze_captures == 0) fail("IF3 hold or slot-cycle capture never seen");
    for (int c = 0; c < COV_COUNT; c++) begin
      cover_e point;
      point = cover_e'(c);
      $display("cover %-26s %0d", point.name(), cover_hits[c]);
      if (cover_hits[c] == 0) fail($sformatf("cover point %s never hit", point.name()));
    end
    if (taken_total == 0 || checks == 0) fail("nothing was checked");

    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "fetch testbench failed");
    end
    $finish;
  end

endmodule

// The queue depth that the formal proofs use
module tb_fetch_small;
  tb_fetch #(.QUEUE_DEPTH(2)) u_tb ();
endmodule
