// Unit testbench of the fetch path
module tb_fetch #(
    parameter int unsigned QUEUE_DEPTH  = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
    parameter int unsigned BTIC_ENTRIES = ams_pkg::BTIC_ENTRIES_DEFAULT
);

  import ams_pkg::*;
  import ams_fetch_pkg::*;
  import tb_fetch_pkg::*;

  localparam int unsigned INDEX_W = $clog2(BTIC_ENTRIES);

  localparam int unsigned WORDS = ITCM_WORDS;
  localparam int unsigned CLOCK_PERIOD = 10;

  // Timing guarantees only hold at the full queue depth
  localparam bit TIMING_CHECKS = QUEUE_DEPTH >= FETCH_QUEUE_DEPTH_DEFAULT;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                               clk;
  logic                               rst_n;
  logic                               freeze;
  fetch_redirect_t                    redirect;
  itcm_fetch_req_t                    itcm_req;
  logic                               itcm_gnt;
  logic            [  TCM_WORD_W-1:0] itcm_even_rdata;
  logic            [  TCM_WORD_W-1:0] itcm_odd_rdata;
  tcm_ecc_report_t                    ecc_even;
  tcm_ecc_report_t                    ecc_odd;
  fetch_instr_t    [             1:0] id_instr;
  logic            [             1:0] id_issue_cnt;
  btic_notice_t                       notice;
  logic                               slave_flush;
  logic            [     INDEX_W-1:0] csr_index;
  logic                               csr_we;
  logic            [            31:0] csr_wdata;
  logic            [            31:0] csr_rdata;
  logic            [BTIC_PACKETS-1:0] check_valid;
  packet_addr_t    [BTIC_PACKETS-1:0] check_addr;
  logic            [BTIC_PACKETS-1:0] check_fault;

  ams_fetch #(
      .FETCH_QUEUE_DEPTH(QUEUE_DEPTH),
      .BTIC_ENTRIES     (BTIC_ENTRIES)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .freeze_i          (freeze),
      .redirect_i        (redirect),
      .itcm_req_o        (itcm_req),
      .itcm_gnt_i        (itcm_gnt),
      .itcm_even_rdata_i (itcm_even_rdata),
      .itcm_odd_rdata_i  (itcm_odd_rdata),
      .ecc_even_o        (ecc_even),
      .ecc_odd_o         (ecc_odd),
      .id_instr_o        (id_instr),
      .id_issue_cnt_i    (id_issue_cnt),
      .btic_notice_i     (notice),
      .slave_flush_i     (slave_flush),
      .btic_csr_index_i  (csr_index),
      .btic_csr_we_i     (csr_we),
      .btic_csr_wdata_i  (csr_wdata),
      .btic_csr_rdata_o  (csr_rdata),
      .btic_check_valid_o(check_valid),
      .btic_check_addr_o (check_addr),
      .btic_check_fault_i(check_fault)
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
    // An odd target faults on its first instruction, inside ITCM or not
    if (pc[0]) begin
      result.fault = 1;
      return result;
    end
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
    COV_BTIC_HIT,
    COV_BTIC_MISS,
    COV_BTIC_HIT_TRANSFER,
    COV_BTIC_MERGE,
    COV_BTIC_LOCKED_VICTIM,
    COV_BTIC_NO_VICTIM,
    COV_BTIC_FILLS_FULL,
    COV_BTIC_DISCARD,
    COV_BTIC_FLUSH,
    COV_BTIC_SLAVE_FLUSH,
    COV_BTIC_CSR_WRITE,
    COV_BTIC_CSR_READ,
    COV_BTIC_HIT_AFTER_FLUSH,
    COV_BTIC_EXECUTE_FAULT,
    COV_BTIC_MISS_UNDONE,
    COV_ODD_TARGET,
    COV_ODD_TARGET_OUTSIDE,
    COV_COUNT
  } cover_e;

  int cover_hits[COV_COUNT];

  typedef enum int {
    CONSUME_MAX,    // back end takes all it may, obeying the release rule
    CONSUME_RANDOM  // back end takes 0 to 2 at random once the stream is released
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
    int            flush_percent;       // redirects that also flush the BTIC and change code
    int            csr_percent;         // redirects that write mbtictag
    int            slave_per_mille;     // slot cycles with a slave write into ITCM
    int            lock_percent;        // mbtictag writes that lock their entry
    int            chain_percent;       // redirects to the chain of short jumps
    bit            deny_hits;           // the execute check faults every packet a hit supplies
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
  bit            exp_odd;  // the stream began at an odd target, so it reads nothing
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
  int            stream_kind;  // 0 back end redirect, 1 transfer that missed, 2 hit
  logic   [31:0] stream_target;
  bit            stream_offered;
  int            stream_steals;
  int            stream_bubbles;
  bit            stream_span;
  bit            stream_after_full;
  longint        last_full;
  int            strict_count                                                       [3][5];
  int            strict_max                                                         [3][5];
  int            strict_after_full;
  int            if3_holds;
  int            freeze_captures;
  int            latency_count                                                      [3][5];
  int            latency_max                                                        [3][5];
  int            bubbles_total;
  int            steals_total;
  int            taken_total;
  int            transfers_taken;
  int            redirects_total;

  // BTIC: the program-order table of the timing page, and the predicted-taken
  // transfers from issue until they commit three unfrozen cycles later
  typedef struct {
    bit          valid;
    bit          lock;
    logic [31:1] tag;
  } table_entry_t;

  typedef struct {
    longint      due;
    bit          hit;     // as offered by fetch
    logic [31:0] target;
  } flight_t;

  // The last hot target starts a chain of jumps, one a packet, so that a
  // stalled back end lets fetch open every fill
  localparam int unsigned CHAIN = 7;
  localparam int unsigned CHAIN_LENGTH = 7;

  table_entry_t table_entries[BTIC_ENTRIES];
  int table_pointer;
  flight_t flights[$];
  logic [31:0] hot_targets[8];
  logic [31:0] recent_targets[8];
  int recent_next;
  bit slave_redirect_pending;
  bit phase_redirect_pending;
  longint last_flush_ucycle;
  int btic_hits;
  bit deny_pending;  // the target of this hit stream must come faulted
  logic [31:0] deny_target;
  int btic_misses;
  int misses_undone;

  // A miss counts only once its target has issued. Until then the table as
  // it was before the miss is kept here, for a redirect or a slave flush.
  bit undo_valid;
  table_entry_t undo_entries[BTIC_ENTRIES];
  int undo_pointer;
  int btic_flushes;
  int code_changes;
  int csr_writes;

  // ECC reports due, by bank and unfrozen cycle modulo 4
  bit ecc_due[2][4];
  logic [12:0] ecc_due_addr[2][4];
  logic [7:0] ecc_due_syn[2][4];
  bit ecc_due_unc[2][4];
  logic [63:0] ecc_due_data[2][4];
  int ecc_reports[3];

  // Read data after the next edge
  bit next_even_set;
  bit next_odd_set;
  logic [71:0] next_even;
  logic [71:0] next_odd;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic logic [31:0] random_target();
    int unsigned pick = rng.below(100);
    // Targets that recur, so that their transfers come back and hit
    if (rng.chance(phase.chain_percent)) return hot_targets[CHAIN];
    if (pick < 45) return hot_targets[rng.below(8)];
    if (pick < 86) return ITCM_BASE + (rng.below(ITCM_BYTES) & ~32'h1);
    if (pick < 92) return ITCM_BASE + ITCM_BYTES - 16 + (rng.below(16) & ~32'h1);
    if (pick < 97) return {rng.next()} & ~32'h1;
    // Odd, as only a boot address can be in the hart
    if (pick < 99) return ITCM_BASE + (rng.below(ITCM_BYTES) | 32'h1);
    return {rng.next()} | 32'h1;
  endfunction

  function automatic void clear_models();
    exp_active     = 0;
    exp_odd        = 0;
    halted         = 0;
    trap_countdown = 0;
    stall_left     = 0;
    issue_frozen   = 0;
    redirect_held  = 0;
    stream_open    = 0;
    stream_offered = 1;
    last_full      = -100;
    foreach (ecc_due[b, i]) ecc_due[b][i] = 0;
    foreach (table_entries[e]) table_entries[e] = '{valid: 0, lock: 0, tag: '0};
    deny_pending           = 0;
    undo_valid             = 0;
    table_pointer          = 0;
    flights                = {};
    slave_redirect_pending = 0;
    last_flush_ucycle      = 0;
  endfunction

  // A committed predicted-taken transfer looks up its target: a hit, or a
  // miss that fills a locked entry with the tag or the next unlocked one
  function automatic bit table_access(logic [31:1] tag);
    int chosen = -1;
    foreach (table_entries[e]) begin
      if (table_entries[e].valid && table_entries[e].tag == tag) return 1;
    end
    foreach (table_entries[e]) begin
      if (chosen < 0 && table_entries[e].lock && table_entries[e].tag == tag) chosen = e;
    end
    if (chosen >= 0) begin
      cover_hits[COV_BTIC_LOCKED_VICTIM]++;
    end else begin
      for (int i = 0; i < BTIC_ENTRIES && chosen < 0; i++) begin
        int entry = (table_pointer + i) % BTIC_ENTRIES;
        if (!table_entries[entry].lock) begin
          chosen        = entry;
          table_pointer = (entry + 1) % BTIC_ENTRIES;
        end
      end
    end
    if (chosen >= 0) begin
      table_entries[chosen].valid = 1;
      table_entries[chosen].tag   = tag;
    end else begin
      cover_hits[COV_BTIC_NO_VICTIM]++;
    end
    return 0;
  endfunction

  function automatic void table_flush();
    foreach (table_entries[e]) table_entries[e].valid = 0;
  endfunction

  // A store into ITCM: new code at the start of a hot target, so that a
  // stale BTIC line would show as a wrong instruction
  function automatic void change_code();
    logic [31:0] target = hot_targets[rng.below(CHAIN)];
    int          first = int'(target[15:3]);
    for (int w = first; w < first + 3 && w < int'(WORDS); w++) begin
      logic [31:0] instr;
      int          size;
      logic [15:0] halfwords  [4];
      int          filled = 0;
      // Whole instructions only inside the word, so boundaries stay known
      while (filled < 4) begin
        size = random_instr(rng, instr);
        if (filled == 3 && size == 2) continue;
        halfwords[filled] = instr[15:0];
        if (size == 2) halfwords[filled+1] = instr[31:16];
        filled += size;
      end
      image[w]      = {halfwords[3], halfwords[2], halfwords[1], halfwords[0]};
      stored[w]     = secded_encode(image[w]);
      error_kind[w] = 0;
    end
    code_changes++;
  endfunction

  // The stream of a miss ended before its target issued
  function automatic void table_undo();
    if (undo_valid) begin
      table_entries = undo_entries;
      table_pointer = undo_pointer;
      misses_undone++;
      cover_hits[COV_BTIC_MISS_UNDONE]++;
    end
    undo_valid = 0;
  endfunction

  // With the execute check faulting every packet a hit supplies, the target
  // of a hit stream comes with an instruction access fault of its own
  function automatic expect_t expect_now(logic [31:0] pc);
    expect_t result;
    result = expect_at(pc);
    if (deny_pending && pc == deny_target && !result.fault) begin
      result.fault       = 1;
      result.fault_upper = 0;
      result.fault_ecc   = 0;
      cover_hits[COV_BTIC_EXECUTE_FAULT]++;
    end
    return result;
  endfunction

  function automatic void open_stream(int kind, logic [31:0] target);
    expect_t first;
    stream_open       = 1;
    release_left      = (kind == 2) ? 0 : 2;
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
    if (offered.btic_hit === 1'b1 && !expected.taken) begin
      fail($sformatf("%s: btic_hit set on an instruction that is not a transfer", where));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Back end side of the BTIC: commits, discards, flushes, mbtictag writes and
  // reads, and slave writes in slot cycles
  // ---------------------------------------------------------------------------

  bit          read_check;
  logic [31:0] read_expected;

  task automatic btic_back_end(bit frozen, bit redirect_now);
    notice      = '0;
    slave_flush = 1'b0;
    check_fault = phase.deny_hits ? check_valid : '0;
    csr_we      = 1'b0;
    csr_wdata   = '0;
    csr_index   = INDEX_W'(rng.below(BTIC_ENTRIES));
    read_check  = 0;
    if (frozen) begin
      if (exp_active && rng.chance_per_mille(phase.slave_per_mille)) begin
        slave_flush = 1'b1;
        table_undo();
        table_flush();
        flights                = {};
        slave_redirect_pending = 1;
        last_flush_ucycle      = ucycle;
        btic_flushes++;
        cover_hits[COV_BTIC_SLAVE_FLUSH]++;
      end
      return;
    end

    // Read of the entry before this cycle's changes, once no fill waits
    if (u_dut.u_btic.fill_count_q == '0) begin
      read_check = 1;
      read_expected = {
        table_entries[csr_index].tag[31:2],
        table_entries[csr_index].valid,
        table_entries[csr_index].lock
      };
    end

    // The oldest transfer commits three unfrozen cycles after it issued
    if (flights.size() > 0 && flights[0].due <= ucycle) begin
      flight_t flight;
      bit      expected_hit;
      flight = flights.pop_front();
      if (!flight.hit) begin
        undo_entries = table_entries;
        undo_pointer = table_pointer;
        undo_valid   = 1;
      end
      expected_hit = table_access(flight.target[31:1]);
      if (flight.hit) btic_hits++;
      else btic_misses++;
      if (expected_hit != flight.hit) begin
        fail($sformatf(
             "transfer to %08h offered btic_hit %0b, the program-order table says %0b",
             flight.target,
             flight.hit,
             expected_hit
             ));
      end
      notice.commit = !flight.hit;
    end

    // A redirect drops every transfer that has not committed. A transfer
    // that missed commits before its target issues, so no instruction after
    // it can redirect while it is in flight.
    if (redirect_now) begin
      bit flush;
      bit csr;
      flush = rng.chance(phase.flush_percent);
      csr = !flush && rng.chance(phase.csr_percent);
      notice.discard = 1'b1;
      if (32'(u_dut.u_btic.fill_count_q) > 32'(notice.commit)) begin
        cover_hits[COV_BTIC_DISCARD]++;
      end
      table_undo();
      flights = {};
      if (flush) begin
        notice.flush = 1'b1;
        table_flush();
        change_code();
        last_flush_ucycle = ucycle;
        btic_flushes++;
        cover_hits[COV_BTIC_FLUSH]++;
      end
      if (csr) begin
        logic [31:0] tag;
        bit          lock;
        tag  = rng.chance(70) ? recent_targets[rng.below(8)] : random_target();
        lock = rng.chance(phase.lock_percent);
        csr_we    = 1'b1;
        csr_wdata = {tag[31:1], lock};
        table_entries[csr_index] = '{valid: 0, lock: lock, tag: tag[31:1]};
        csr_writes++;
        cover_hits[COV_BTIC_CSR_WRITE]++;
      end
      slave_redirect_pending = 0;
    end
  endtask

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
    // A phase that turns the execute check on or off begins with a redirect,
    // so that no hit checked under the old setting is taken under the new one
    if (phase_redirect_pending && !frozen && !redirect_now) begin
      redirect_now    = 1;
      redirect_target = random_target();
    end
    if (redirect_now && !frozen) phase_redirect_pending = 0;
    if (slave_redirect_pending && !frozen && !redirect_now) begin
      redirect_now    = 1;
      redirect_target = random_target();
    end
    redirect_held   = redirect_now && frozen;
    freeze          = frozen;
    redirect.valid  = redirect_now;
    redirect.target = redirect_target;
    btic_back_end(frozen, redirect_now);
    #1;
    if (read_check) begin
      checks++;
      cover_hits[COV_BTIC_CSR_READ]++;
      if (csr_rdata !== read_expected) begin
        fail($sformatf(
             "mbtictag of entry %0d reads %08h, expected %08h", csr_index, csr_rdata, read_expected
             ));
      end
    end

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
      end else if (released) begin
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
        if (TIMING_CHECKS && stream_kind == 2 && latency > 1) begin
          fail($sformatf(
               "BTIC hit target %08h offered %0d cycles after the transfer issued",
               stream_target,
               latency
               ));
        end
      end

      // Offered slots against the expected stream
      if (!exp_active && id_instr[0].valid) fail("instruction offered before any redirect");
      if (exp_active && !halted && !redirect_now) begin
        expected0 = expect_now(exp_pc);
        if (id_instr[0].valid) begin
          check_slot(0, id_instr[0], expected0, exp_pc);
          if (exp_pc[0]) cover_hits[in_itcm_tb(exp_pc)?COV_ODD_TARGET : COV_ODD_TARGET_OUTSIDE]++;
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
      if (take != 0) undo_valid = 0;
      for (int s = 0; s < take; s++) begin
        expect_t expected = expect_now(exp_pc);
        taken_total++;
        if (in_itcm_tb(exp_pc) && !exp_odd) word_used[exp_pc[15:3]] = 1;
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
          bit hit = id_instr[s].btic_hit;
          transfers_taken++;
          flights.push_back('{due: ucycle + 3, hit: hit, target: exp_pc});
          recent_targets[recent_next] = exp_pc;
          recent_next = (recent_next + 1) % 8;
          if (hit && btic_flushes != 0 && ucycle - last_flush_ucycle < 100) begin
            cover_hits[COV_BTIC_HIT_AFTER_FLUSH]++;
          end
          open_stream(hit ? 2 : 1, exp_pc);
          deny_pending = phase.deny_hits && hit;
          deny_target  = exp_pc;
          break;
        end
      end

      // Release rule countdown
      if (stream_open && !released && ucycle > stream_anchor && !issue_frozen) begin
        release_left--;
      end

      // New stream from the back end
      if (redirect_now) begin
        deny_pending = 0;
        redirects_total++;
        exp_active = 1;
        exp_odd    = redirect_target[0];
        exp_pc     = redirect_target;
        halted     = 0;
        stall_left = 0;
        // The back end stands still while fetch runs down the chain of jumps,
        // so every fill opens and the next miss has to wait in IF1
        if (phase.chain_percent > 50 && redirect_target == hot_targets[CHAIN]) stall_left = 24;
        open_stream(0, redirect_target);
      end
      if (exp_odd && itcm_req.req) fail("ITCM read in a stream with an odd target");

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
      if (u_dut.queue_count >= QUEUE_DEPTH) last_full = ucycle;
      if (u_dut.btic_hit_take) cover_hits[COV_BTIC_HIT]++;
      if (u_dut.btic_miss_take) cover_hits[COV_BTIC_MISS]++;
      if (u_dut.btic_hit_take && u_dut.btic_supply.transfer) cover_hits[COV_BTIC_HIT_TRANSFER]++;
      if (u_dut.queue_push_merge) cover_hits[COV_BTIC_MERGE]++;
      if (u_dut.btic_lookup_valid && !u_dut.btic_hit && !u_dut.btic_fill_free) begin
        cover_hits[COV_BTIC_FILLS_FULL]++;
      end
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
    phase_redirect_pending = next.deny_hits != phase.deny_hits;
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
    notice       = '0;
    slave_flush  = 1'b0;
    csr_we       = 1'b0;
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
        strict: 1,
        flush_percent: 0,
        csr_percent: 0,
        slave_per_mille: 0,
        lock_percent: 0,
        chain_percent: 0,
        deny_hits: 0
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
    foreach (hot_targets[i]) hot_targets[i] = ITCM_BASE + (rng.below(ITCM_BYTES / 2) & ~32'h1);
    hot_targets[CHAIN] = hot_targets[CHAIN] & ~32'h7;
    for (int j = 0; j < CHAIN_LENGTH; j++) begin
      int          w;
      logic [31:0] jump;
      w             = int'(hot_targets[CHAIN][15:3]) + j;
      jump          = scatter({16'h0, 3'd5, 11'h0, 2'b01}, map_cj(), 8);
      image[w]      = {plain16(rng), plain16(rng), plain16(rng), jump[15:0]};
      stored[w]     = secded_encode(image[w]);
      error_kind[w] = 0;
    end
    foreach (recent_targets[i]) recent_targets[i] = hot_targets[i];
    recent_next = 0;
    $display("planted: %0d single and %0d double errors in %0d words", errors_planted[1],
             errors_planted[2], WORDS);

    rst_n           = 1'b0;
    freeze          = 1'b0;
    redirect        = '0;
    itcm_gnt        = 1'b0;
    id_issue_cnt    = '0;
    itcm_even_rdata = '0;
    itcm_odd_rdata  = '0;
    notice          = '0;
    slave_flush     = 1'b0;
    check_fault     = '0;
    csr_index       = '0;
    csr_we          = 1'b0;
    csr_wdata       = '0;
    clear_models();
    apply_reset(3);
    check_idle(20);

    phases.push_back('{name: "strict", cycles: cycles, mode: CONSUME_MAX, steal_percent: 0,
                     slots: 0, redirect_per_mille: 20, stall_per_mille: 20, strict: 1,
                     flush_percent: 5, csr_percent: 5, slave_per_mille: 0, lock_percent: 70,
                     chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "lost-reads", cycles: cycles, mode: CONSUME_MAX, steal_percent: 10,
                     slots: 1, redirect_per_mille: 20, stall_per_mille: 20, strict: 0,
                     flush_percent: 5, csr_percent: 5, slave_per_mille: 100, lock_percent: 70,
                     chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "random", cycles: cycles, mode: CONSUME_RANDOM, steal_percent: 15,
                     slots: 1, redirect_per_mille: 30, stall_per_mille: 10, strict: 0,
                     flush_percent: 5, csr_percent: 10, slave_per_mille: 100, lock_percent: 70,
                     chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "redirect-all", cycles: cycles / 20, mode: CONSUME_RANDOM,
                     steal_percent: 10, slots: 1, redirect_per_mille: 1000, stall_per_mille: 0,
                     strict: 0, flush_percent: 50, csr_percent: 10, slave_per_mille: 300,
                     lock_percent: 70, chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "redirect-half", cycles: cycles / 3, mode: CONSUME_RANDOM,
                     steal_percent: 10, slots: 1, redirect_per_mille: 300, stall_per_mille: 0,
                     strict: 0, flush_percent: 20, csr_percent: 10, slave_per_mille: 100,
                     lock_percent: 70, chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "locks", cycles: cycles / 3, mode: CONSUME_MAX, steal_percent: 5,
                     slots: 1, redirect_per_mille: 100, stall_per_mille: 20, strict: 0,
                     flush_percent: 2, csr_percent: 60, slave_per_mille: 20, lock_percent: 97,
                     chain_percent: 5, deny_hits: 0});
    phases.push_back('{name: "fills", cycles: cycles / 3, mode: CONSUME_MAX, steal_percent: 0,
                     slots: 0, redirect_per_mille: 30, stall_per_mille: 150, strict: 1,
                     flush_percent: 60, csr_percent: 5, slave_per_mille: 0, lock_percent: 10,
                     chain_percent: 60, deny_hits: 0});
    phases.push_back('{name: "deny-hits", cycles: cycles / 3, mode: CONSUME_MAX,
                     steal_percent: 5, slots: 1, redirect_per_mille: 20, stall_per_mille: 20,
                     strict: 0, flush_percent: 5, csr_percent: 5, slave_per_mille: 20,
                     lock_percent: 70, chain_percent: 5, deny_hits: 1});
    foreach (phases[p]) run_phase(phases[p]);

    // Reset in mid-traffic, then idle and a strict run again
    apply_reset(2);
    check_idle(10);
    run_phase('{name: "after-reset", cycles: cycles / 2, mode: CONSUME_MAX, steal_percent: 0,
              slots: 0, redirect_per_mille: 20, stall_per_mille: 30, strict: 1,
              flush_percent: 5, csr_percent: 5, slave_per_mille: 0, lock_percent: 70,
              chain_percent: 5, deny_hits: 0});

    // Summary
    $display("taken %0d instructions, %0d lookahead transfers, %0d redirects, %0d reads lost",
             taken_total, transfers_taken, redirects_total, steals_total);
    $display("ECC reports: %0d corrected, %0d uncorrectable", ecc_reports[1], ecc_reports[2]);
    $display(
        "BTIC: %0d committed hits, %0d committed misses, %0d flushes, %0d code changes, %0d mbtictag writes",
        btic_hits, btic_misses, btic_flushes, code_changes, csr_writes);
    $display("BTIC misses undone by a redirect or flush before their target issued: %0d",
             misses_undone);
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
    for (int kind = 0; kind < 3; kind++) begin
      for (int bin = 0; bin < 5; bin++) begin
        $display("%-9s %-12s %6d, longest %0d   %6d, longest %0d",
                 kind == 2 ? "BTIC hit" : (kind == 1 ? "miss" : "redirect"),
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
      // Four fills in flight need more run-ahead than the small queue allows
      if (cover_hits[c] == 0 && (TIMING_CHECKS || point != COV_BTIC_FILLS_FULL)) begin
        fail($sformatf("cover point %s never hit", point.name()));
      end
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

// The queue depth and BTIC size that the formal proofs use
module tb_fetch_small;
  tb_fetch #(
      .QUEUE_DEPTH (2),
      .BTIC_ENTRIES(4)
  ) u_tb ();
endmodule
