// Interrupt controller unit test
// A cycle model of the controller's rules predicts every output in every
// cycle. Directed checks cover the pin-to-request latency, ties, threshold,
// level and chaining; then random pins, CSR programming and a small pipeline
// stand-in (takes, nesting, exceptions, mret and chains) run with hart resets
// in mid-traffic.
module tb_irq_bench #(
    parameter int unsigned NUM_IRQ = 64
);
  import ams_pkg::*;
  import ams_irq_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned STACK_LIMIT = 6;
  localparam logic [11:0] CSR_RANGE_FIRST = 12'hBC0;
  localparam int unsigned CSR_RANGE_SIZE = 32;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic [NUM_IRQ-1:0] irq;
  logic [NUM_IRQ-1:0] irq_sync;
  logic               csr_valid;
  logic [       11:0] csr_addr;
  logic               csr_write;
  logic [       31:0] csr_wdata;
  logic [       31:0] csr_rdata;
  logic               csr_hit;
  logic               req;
  logic [        5:0] req_id;
  logic [        3:0] req_prio;
  logic               take;
  logic               mret;
  logic               exception;
  logic               chain;
  logic [        5:0] chain_id;
  logic               chain_take;
  logic [       31:0] req_vector;
  logic [       31:0] chain_vector;
  logic [        3:0] level;
  logic               wake;

  // The synchronizers sit in ams_top, on the hart reset like the controller
  ams_sync #(
      .WIDTH(NUM_IRQ)
  ) u_sync (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .async_i(irq),
      .sync_o (irq_sync)
  );

  ams_irq #(
      .NUM_IRQ(NUM_IRQ)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .irq_i         (irq_sync),
      .csr_valid_i   (csr_valid),
      .csr_addr_i    (csr_addr),
      .csr_write_i   (csr_write),
      .csr_wdata_i   (csr_wdata),
      .csr_rdata_o   (csr_rdata),
      .csr_hit_o     (csr_hit),
      .req_o         (req),
      .req_id_o      (req_id),
      .req_prio_o    (req_prio),
      .take_i        (take),
      .mret_i        (mret),
      .exception_i   (exception),
      .chain_o       (chain),
      .chain_id_o    (chain_id),
      .chain_take_i  (chain_take),
      .req_vector_o  (req_vector),
      .chain_vector_o(chain_vector),
      .level_o       (level),
      .wake_o        (wake)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // Random numbers, one stream per process so that the order in which a
  // simulator runs them does not change the stimulus
  // ---------------------------------------------------------------------------

  int unsigned pin_rng;
  int unsigned bench_rng;
  int unsigned test_rng;

  function automatic int unsigned xorshift(int unsigned state);
    int unsigned x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic int unsigned pin_random(int unsigned bound);
    pin_rng = xorshift(pin_rng);
    return pin_rng % bound;
  endfunction

  function automatic int unsigned bench_random(int unsigned bound);
    bench_rng = xorshift(bench_rng);
    return bench_rng % bound;
  endfunction

  function automatic int unsigned test_random(int unsigned bound);
    test_rng = xorshift(test_rng);
    return test_rng % bound;
  endfunction

  function automatic logic [31:0] bench_word();
    bench_rng = xorshift(bench_rng);
    return bench_rng;
  endfunction

  // ---------------------------------------------------------------------------
  // Failure count
  // ---------------------------------------------------------------------------

  int errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%0t: %s", $time, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Input drivers: random traffic or the directed sequences
  // ---------------------------------------------------------------------------

  logic               directed;
  logic [NUM_IRQ-1:0] pins_random;
  logic [NUM_IRQ-1:0] pins_directed;

  typedef struct packed {
    logic        take;
    logic        mret;
    logic        exception;
    logic        chain_take;
    logic        csr_valid;
    logic        csr_write;
    logic [11:0] csr_addr;
    logic [31:0] csr_wdata;
  } drive_t;

  drive_t drive_random;
  drive_t drive_directed;
  drive_t drive;

  assign irq        = directed ? pins_directed : pins_random;
  assign drive      = directed ? drive_directed : drive_random;
  assign take       = drive.take;
  assign mret       = drive.mret;
  assign exception  = drive.exception;
  assign chain_take = drive.chain_take;
  assign csr_valid  = drive.csr_valid;
  assign csr_write  = drive.csr_write;
  assign csr_addr   = drive.csr_addr;
  assign csr_wdata  = drive.csr_wdata;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Programming and level state
  logic [NUM_IRQ-1:0] m_enable;
  logic [NUM_IRQ-1:0] m_trig;
  logic [        3:0] m_prio         [NUM_IRQ];
  logic [        3:0] m_thresh;
  logic [        3:0] m_level;
  logic [        3:0] m_saved;
  logic [       29:0] m_vec;
  logic [        5:0] m_last_id;
  logic [NUM_IRQ-1:0] m_edge_pending;

  // The model's own copy of the two synchronizer flops and the edge flop
  logic [NUM_IRQ-1:0] m_pin_first;
  logic [NUM_IRQ-1:0] m_pin_seen;
  logic [NUM_IRQ-1:0] m_pin_before;

  // What the model decided in one cycle, kept for two cycles
  typedef struct packed {
    logic        flush;
    logic        found;
    logic [5:0]  id;
    logic [3:0]  prio;
    logic [3:0]  level;
    logic [3:0]  saved;
    logic [29:0] vec;
    logic        any_pending;
  } history_t;

  history_t history_1;  // previous cycle
  history_t history_2;  // the cycle before

  localparam history_t HISTORY_RESET = '{flush: 1'b1, default: '0};

  function automatic logic model_pending(int source);
    if (m_trig[source])
      return m_edge_pending[source] || (m_pin_seen[source] && !m_pin_before[source]);
    return m_pin_seen[source];
  endfunction

  function automatic logic [63:0] widen(logic [NUM_IRQ-1:0] bits);
    logic [63:0] wide;
    wide = '0;
    for (int source = 0; source < NUM_IRQ; source++) wide[source] = bits[source];
    return wide;
  endfunction

  function automatic logic edge_source(logic [5:0] id);
    logic [63:0] trig_wide;
    trig_wide = widen(m_trig);
    return trig_wide[id];
  endfunction

  function automatic logic [NUM_IRQ-1:0] model_pending_vector();
    logic [NUM_IRQ-1:0] bits;
    for (int source = 0; source < NUM_IRQ; source++) bits[source] = model_pending(source);
    return bits;
  endfunction

  // Highest priority above the threshold, lowest number first
  function automatic void model_winner(output logic found, output logic [5:0] id,
                                       output logic [3:0] prio, output int contenders);
    found = 1'b0;
    id = '0;
    prio = '0;
    contenders = 0;
    for (int source = 0; source < NUM_IRQ; source++) begin
      if (m_enable[source] && model_pending(source) && m_prio[source] > m_thresh) begin
        if (m_prio[source] > prio) begin
          found = 1'b1;
          id = 6'(source);
          prio = m_prio[source];
          contenders = 1;
        end else if (m_prio[source] == prio) begin
          contenders++;
        end
      end
    end
  endfunction

  function automatic void model_csr_read(logic [11:0] address, output logic hit,
                                         output logic [31:0] data);
    logic [63:0] enable_wide;
    logic [63:0] trig_wide;
    logic [63:0] pending_wide;
    enable_wide = widen(m_enable);
    trig_wide = widen(m_trig);
    pending_wide = widen(model_pending_vector());
    hit = 1'b1;
    data = '0;
    case (address)
      12'hBC0: data = enable_wide[31:0];
      12'hBC1: data = enable_wide[63:32];
      12'hBC2: data = pending_wide[31:0];
      12'hBC3: data = pending_wide[63:32];
      12'hBC4: data = trig_wide[31:0];
      12'hBC5: data = trig_wide[63:32];
      12'hBC6: data = {28'd0, m_thresh};
      12'hBC7: data = {24'd0, m_saved, m_level};
      12'hBC8: data = {m_vec, 2'b00};
      12'hBC9: data = {26'd0, m_last_id};
      default: begin
        if (address >= 12'hBD0 && address <= 12'hBD7) begin
          for (int field = 0; field < 8; field++) begin
            int source;
            source = 8 * (int'(address) - 'hBD0) + field;
            if (source < NUM_IRQ) data[4*field+:4] = m_prio[source];
          end
        end else begin
          hit = 1'b0;
        end
      end
    endcase
  endfunction

  task automatic model_reset();
    m_enable = '0;
    m_trig   = '0;
    foreach (m_prio[source]) m_prio[source] = '0;
    m_thresh = '0;
    m_level = '0;
    m_saved = '0;
    m_vec = '0;
    m_last_id = '0;
    m_edge_pending = '0;
    m_pin_first = '0;
    m_pin_seen = '0;
    m_pin_before = '0;
    history_1 = HISTORY_RESET;
    history_2 = HISTORY_RESET;
  endtask

  // Coverage of what the random run reached
  int cycles_run;
  int takes;
  int takes_edge;
  int takes_level;
  int takes_nested;
  int chains;
  int mrets_plain;
  int mrets_chain_refused;
  int exceptions_thread;
  int exceptions_handler;
  int csr_writes;
  int csr_reads_checked;
  int ties_shown;
  int resets;
  int latencies_measured;
  int requests_shown;

  // Compare the cycle that ends at this edge, then advance the model
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic                   req_expected;
      logic                   chain_expected;
      logic                   hit_expected;
      logic     [       31:0] rdata_expected;
      logic     [       31:0] vector_expected;
      logic                   csr_write_hit;
      logic                   found;
      logic     [        5:0] win_id;
      logic     [        3:0] win_prio;
      int                     contenders;
      logic     [NUM_IRQ-1:0] clear;
      logic     [NUM_IRQ-1:0] rise;
      history_t               now;

      cycles_run++;

      // Outputs of this cycle
      req_expected = !history_1.flush && !history_2.flush && history_2.found
                     && history_2.prio > history_2.level;
      chain_expected = !history_1.flush && !history_2.flush && history_2.found
                       && history_2.prio > history_2.saved;
      vector_expected = {history_2.vec + 30'(history_2.id), 2'b00};

      if (req !== req_expected) fail($sformatf("req_o %b, expected %b", req, req_expected));
      if (chain !== chain_expected) begin
        fail($sformatf("chain_o %b, expected %b", chain, chain_expected));
      end
      if (req_expected || chain_expected) begin
        if (req_id !== history_2.id || req_prio !== history_2.prio) begin
          fail($sformatf(
               "request id %0d prio %0d, expected id %0d prio %0d",
               req_id,
               req_prio,
               history_2.id,
               history_2.prio
               ));
        end
        if (chain_id !== history_2.id) begin
          fail($sformatf("chain id %0d, expected %0d", chain_id, history_2.id));
        end
        if (req_vector !== vector_expected || chain_vector !== vector_expected) begin
          fail($sformatf("vectors %h %h, expected %h", req_vector, chain_vector, vector_expected));
        end
      end
      if (req_expected) requests_shown++;
      if (wake !== history_2.any_pending) begin
        fail($sformatf("wake_o %b, expected %b", wake, history_2.any_pending));
      end
      if (level !== m_level) fail($sformatf("level_o %0d, expected %0d", level, m_level));

      model_csr_read(csr_addr, hit_expected, rdata_expected);
      if (csr_hit !== hit_expected) begin
        fail($sformatf("csr_hit_o %b at %h, expected %b", csr_hit, csr_addr, hit_expected));
      end
      if (hit_expected && csr_rdata !== rdata_expected) begin
        fail($sformatf("csr_rdata_o %h at %h, expected %h", csr_rdata, csr_addr, rdata_expected));
      end
      csr_reads_checked++;

      // Decision of this cycle, shown two cycles later
      csr_write_hit = csr_valid && csr_write && hit_expected;
      model_winner(found, win_id, win_prio, contenders);
      now.flush = take || chain_take || mret || exception || csr_write_hit;
      now.found = found;
      now.id = win_id;
      now.prio = win_prio;
      now.level = m_level;
      now.saved = m_saved;
      now.vec = m_vec;
      now.any_pending = |(m_enable & model_pending_vector());
      if (found && contenders > 1 && win_prio > m_level && !now.flush) ties_shown++;

      // Entry, chain and return
      clear = '0;
      if (take || chain_take) begin
        clear = NUM_IRQ'(64'd1 << req_id);
        m_last_id = req_id;
      end
      if (take) begin
        m_saved = m_level;
        m_level = req_prio;
      end else if (chain_take) begin
        m_level = req_prio;
      end else if (mret) begin
        m_level = m_saved;
      end else if (exception) begin
        m_saved = m_level;
      end

      // Edge pending bits see the trigger mode before any write in this cycle
      rise = m_pin_seen & ~m_pin_before;
      if (csr_write_hit && csr_addr == 12'hBC2) clear |= NUM_IRQ'(csr_wdata);
      if (csr_write_hit && csr_addr == 12'hBC3) clear |= NUM_IRQ'({csr_wdata, 32'd0});
      m_edge_pending = m_trig & ((m_edge_pending & ~clear) | rise);

      // Register writes
      if (csr_write_hit) begin
        logic [63:0] wide;
        csr_writes++;
        case (csr_addr)
          12'hBC0: begin
            wide = widen(m_enable);
            m_enable = NUM_IRQ'({wide[63:32], csr_wdata});
          end
          12'hBC1: begin
            wide = widen(m_enable);
            m_enable = NUM_IRQ'({csr_wdata, wide[31:0]});
          end
          12'hBC4: begin
            wide   = widen(m_trig);
            m_trig = NUM_IRQ'({wide[63:32], csr_wdata});
          end
          12'hBC5: begin
            wide   = widen(m_trig);
            m_trig = NUM_IRQ'({csr_wdata, wide[31:0]});
          end
          12'hBC6: m_thresh = csr_wdata[3:0];
          12'hBC7: begin
            m_level = csr_wdata[3:0];
            m_saved = csr_wdata[7:4];
          end
          12'hBC8: m_vec = csr_wdata[31:2];
          default: begin
            if (csr_addr >= 12'hBD0 && csr_addr <= 12'hBD7) begin
              for (int field = 0; field < 8; field++) begin
                int source;
                source = 8 * (int'(csr_addr) - 'hBD0) + field;
                if (source < NUM_IRQ) m_prio[source] = csr_wdata[4*field+:4];
              end
            end
          end
        endcase
      end

      // Synchronizer
      m_pin_before = m_pin_seen;
      m_pin_seen = m_pin_first;
      m_pin_first = irq;

      history_2 = history_1;
      history_1 = now;
    end
  end

  // ---------------------------------------------------------------------------
  // Random source pins: each source flips at 1 ns points inside the cycle, so
  // a change never meets a clock edge and pulses shorter than a cycle occur
  // ---------------------------------------------------------------------------

  int unsigned flip_per_mille[NUM_IRQ];

  task automatic pick_pin_rates();
    foreach (flip_per_mille[source]) begin
      case (pin_random(
          4
      ))
        0: flip_per_mille[source] = 0;
        1: flip_per_mille[source] = 2;
        2: flip_per_mille[source] = 10;
        default: flip_per_mille[source] = 60;
      endcase
    end
  endtask

  always @(posedge clk) begin
    for (int step = 1; step < 10; step++) begin
      #1ns;
      // The middle of the cycle belongs to the pipeline stand-in
      if (step != 5) begin
        for (int source = 0; source < NUM_IRQ; source++) begin
          if (pin_random(1000) < flip_per_mille[source]) pins_random[source] = !pins_random[source];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline stand-in: takes, nested handlers that save mirqlevel, exception
  // handlers, mret and chains, plus random CSR traffic
  // ---------------------------------------------------------------------------

  typedef enum int {
    FRAME_RUN,
    FRAME_RESTORE,
    FRAME_WAIT,
    FRAME_RETURN
  } frame_phase_e;

  typedef struct {
    logic         mpie;
    logic         interrupt;
    logic         nests;
    logic         reenabled;
    int           run_left;
    int           nest_at;
    int           wait_left;
    logic [31:0]  level_copy;
    frame_phase_e phase;
  } frame_t;

  frame_t        frames       [$];
  logic          mie;
  logic   [11:0] setup_address[$];
  logic   [31:0] setup_writes [$];
  int            take_percent;
  int            csr_percent;

  function automatic frame_t new_frame(logic mpie, logic interrupt);
    frame_t frame;
    frame.mpie = mpie;
    frame.interrupt = interrupt;
    frame.nests = interrupt && frames.size() < STACK_LIMIT && bench_random(100) < 40;
    frame.reenabled = 1'b0;
    frame.run_left = 2 + int'(bench_random(30));
    if (frame.nests) frame.run_left += 6;
    frame.nest_at = frame.run_left - 1 - int'(bench_random(2));
    frame.wait_left = 0;
    frame.level_copy = '0;
    frame.phase = FRAME_RUN;
    return frame;
  endfunction

  // Random value for a controller CSR, shaped so that interrupts keep flowing
  function automatic logic [31:0] random_csr_value(logic [11:0] address);
    logic [31:0] value;
    value = bench_word();
    case (address)
      12'hBC0, 12'hBC1: value = value | bench_word() | bench_word();
      12'hBC6: value = (bench_random(4) == 0) ? value : 32'(bench_random(3));
      12'hBC7: value = (bench_random(2) == 0) ? value : 32'(bench_random(16));
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [11:0] random_csr_address();
    int unsigned pick;
    pick = bench_random(100);
    if (pick < 4) return 12'(bench_random(4096));
    if (pick < 10) return CSR_RANGE_FIRST + 12'(bench_random(CSR_RANGE_SIZE));
    if (pick < 12) return CSR_MIRQLEVEL;
    if (pick < 14) return CSR_MIRQTHRESH;
    if (pick < 40) return CSR_MIRQPRIO0 + 12'(bench_random(8));
    return CSR_MIRQEN0 + 12'(bench_random(10));
  endfunction

  task automatic queue_setup();
    setup_address.delete();
    setup_writes.delete();
    for (int index = 0; index < 8; index++) begin
      setup_address.push_back(CSR_MIRQPRIO0 + 12'(index));
      setup_writes.push_back(bench_word());
    end
    setup_address.push_back(CSR_MIRQTRIG0);
    setup_writes.push_back(bench_word());
    setup_address.push_back(CSR_MIRQTRIG1);
    setup_writes.push_back(bench_word());
    setup_address.push_back(CSR_MIRQVEC);
    setup_writes.push_back(bench_word());
    setup_address.push_back(CSR_MIRQTHRESH);
    setup_writes.push_back(32'(bench_random(3)));
    setup_address.push_back(CSR_MIRQEN0);
    setup_writes.push_back(bench_word() | bench_word());
    setup_address.push_back(CSR_MIRQEN1);
    setup_writes.push_back(bench_word() | bench_word());
  endtask

  task automatic bench_restart();
    frames.delete();
    mie = 1'b1;
    queue_setup();
  endtask

  always @(negedge clk) begin
    drive_t next;
    logic   acted;
    next = '0;
    acted = 1'b0;
    next.csr_addr = random_csr_address();
    next.csr_wdata = bench_word();
    next.csr_write = bench_random(4) == 0;

    if (rst_n && !directed) begin
      // Programming after a reset goes first
      if (setup_address.size() != 0) begin
        next.csr_valid = 1'b1;
        next.csr_write = 1'b1;
        next.csr_addr = setup_address.pop_front();
        next.csr_wdata = setup_writes.pop_front();
        acted = 1'b1;
      end

      // Interrupt entry
      if (!acted && mie && req && bench_random(100) < take_percent) begin
        next.take = 1'b1;
        if (frames.size() != 0) takes_nested++;
        if (edge_source(req_id)) takes_edge++;
        else takes_level++;
        takes++;
        frames.push_back(new_frame(1'b1, 1'b1));
        mie   = 1'b0;
        acted = 1'b1;
      end

      // Exception in thread code, possibly inside a critical section. Its
      // entry saves the level and its mret restores it.
      if (!acted && frames.size() == 0 && bench_random(1000) < 3) begin
        next.exception = 1'b1;
        exceptions_thread++;
        frames.push_back(new_frame(mie, 1'b0));
        mie   = 1'b0;
        acted = 1'b1;
      end

      // Exception inside an interrupt handler (an ecall, say). The entry
      // overwrites the saved level, so the handler keeps a copy of mirqlevel
      // and writes it back before its own mret.
      if (!acted && frames.size() != 0 && frames.size() < STACK_LIMIT
          && frames[$].interrupt && frames[$].phase == FRAME_RUN && bench_random(1000) < 15) begin
        frame_t frame;
        frame = frames[$];
        if (!frame.reenabled) begin
          frame.level_copy = {24'd0, m_saved, m_level};
          frame.reenabled  = 1'b1;
        end
        frames[$] = frame;
        next.exception = 1'b1;
        exceptions_handler++;
        frames.push_back(new_frame(mie, 1'b0));
        mie   = 1'b0;
        acted = 1'b1;
      end

      // Critical sections in thread code
      if (!acted && frames.size() == 0 && bench_random(1000) < 8) mie = !mie;

      // The running handler
      if (!acted && frames.size() != 0) begin
        frame_t frame;
        frame = frames[$];
        case (frame.phase)
          FRAME_RUN: begin
            if (frame.nests && !frame.reenabled && frame.run_left == frame.nest_at) begin
              // Save mirqlevel before opening interrupts again
              next.csr_valid = 1'b1;
              next.csr_write = 1'b0;
              next.csr_addr = CSR_MIRQLEVEL;
              frame.level_copy = {24'd0, m_saved, m_level};
              frame.reenabled = 1'b1;
              mie = 1'b1;
              acted = 1'b1;
            end
            frame.run_left--;
            if (frame.run_left <= 0) begin
              if (frame.reenabled) begin
                mie = 1'b0;
                frame.phase = FRAME_RESTORE;
              end else begin
                frame.phase = FRAME_WAIT;
                frame.wait_left = int'(bench_random(4));
              end
            end
          end
          FRAME_RESTORE: begin
            next.csr_valid = 1'b1;
            next.csr_write = 1'b1;
            next.csr_addr = CSR_MIRQLEVEL;
            next.csr_wdata = frame.level_copy;
            frame.phase = FRAME_WAIT;
            frame.wait_left = int'(bench_random(5));
            acted = 1'b1;
          end
          FRAME_WAIT: begin
            if (frame.wait_left <= 0) frame.phase = FRAME_RETURN;
            else frame.wait_left--;
          end
          default: begin
            next.mret = 1'b1;
            acted = 1'b1;
            if (chain && frame.mpie && bench_random(100) < 85) begin
              next.chain_take = 1'b1;
              chains++;
              if (edge_source(chain_id)) takes_edge++;
              else takes_level++;
              frame = new_frame(frame.mpie, 1'b1);
            end else begin
              if (chain) mrets_chain_refused++;
              mrets_plain++;
              mie = frame.mpie;
            end
          end
        endcase
        if (next.mret && !next.chain_take) void'(frames.pop_back());
        else frames[$] = frame;
      end

      // Random CSR traffic in otherwise quiet cycles
      if (!acted && bench_random(100) < csr_percent) begin
        next.csr_valid = 1'b1;
        if (next.csr_write) next.csr_wdata = random_csr_value(next.csr_addr);
      end
    end
    drive_random <= next;
  end

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------

  task automatic directed_drive(drive_t value);
    @(negedge clk);
    drive_directed <= value;
  endtask

  task automatic directed_idle(int cycles);
    repeat (cycles) directed_drive('0);
  endtask

  task automatic directed_write(logic [11:0] address, logic [31:0] value);
    drive_t access;
    access = '0;
    access.csr_valid = 1'b1;
    access.csr_write = 1'b1;
    access.csr_addr = address;
    access.csr_wdata = value;
    directed_drive(access);
  endtask

  task automatic directed_read(logic [11:0] address, output logic [31:0] value);
    drive_t access;
    access = '0;
    access.csr_valid = 1'b1;
    access.csr_addr = address;
    directed_drive(access);
    #1ns;
    value = csr_rdata;
  endtask

  // Take the request shown in this cycle, or return with or without a chain
  task automatic directed_take();
    drive_t action;
    action = '0;
    action.take = 1'b1;
    directed_drive(action);
  endtask

  task automatic directed_mret(logic chain_now);
    drive_t action;
    action = '0;
    action.mret = 1'b1;
    action.chain_take = chain_now;
    directed_drive(action);
  endtask

  // Everything off: no enables, level sources, zero priorities, empty pending
  task automatic directed_clear();
    pins_directed = '0;
    directed_write(CSR_MIRQEN0, '0);
    directed_write(CSR_MIRQEN1, '0);
    for (int index = 0; index < 8; index++) directed_write(CSR_MIRQPRIO0 + 12'(index), '0);
    directed_write(CSR_MIRQTRIG0, '1);
    directed_write(CSR_MIRQTRIG1, '1);
    directed_write(CSR_MIRQPEND0, '1);
    directed_write(CSR_MIRQPEND1, '1);
    directed_write(CSR_MIRQTRIG0, '0);
    directed_write(CSR_MIRQTRIG1, '0);
    directed_write(CSR_MIRQTHRESH, '0);
    directed_write(CSR_MIRQLEVEL, '0);
    directed_idle(3);
  endtask

  // Priority CSRs from a table of four sources, all others zero
  task automatic directed_program(int sources[4], int priorities[4], logic edge_mode);
    logic [31:0] prio_words[8];
    logic [63:0] enables;
    foreach (prio_words[index]) prio_words[index] = '0;
    enables = '0;
    foreach (sources[index]) begin
      prio_words[sources[index]/8][4*(sources[index]%8)+:4] = 4'(priorities[index]);
      enables[sources[index]] = 1'b1;
    end
    for (int index = 0; index < 8; index++) begin
      directed_write(CSR_MIRQPRIO0 + 12'(index), prio_words[index]);
    end
    directed_write(CSR_MIRQTRIG0, edge_mode ? enables[31:0] : '0);
    directed_write(CSR_MIRQTRIG1, edge_mode ? enables[63:32] : '0);
    directed_write(CSR_MIRQEN0, enables[31:0]);
    directed_write(CSR_MIRQEN1, enables[63:32]);
    directed_idle(3);
  endtask

  task automatic wait_request(int limit, output logic seen);
    seen = 1'b0;
    for (int cycle = 0; cycle < limit && !seen; cycle++) begin
      directed_drive('0);
      seen = req;
    end
  endtask

  // Cycle 0 is the first cycle in which the synchronizer's output flop holds
  // the pin. req_o must rise exactly two cycles later.
  task automatic check_latency(int source, logic edge_mode, int arrival_ns);
    int sources[4];
    int priorities[4];
    sources = '{source, source, source, source};
    priorities = '{5, 5, 5, 5};
    directed_clear();
    directed_program(sources, priorities, edge_mode);
    directed_write(CSR_MIRQVEC, 32'h8000_1000);
    directed_idle(4);

    @(posedge clk);
    repeat (arrival_ns) #1ns;
    pins_directed[source] = 1'b1;
    @(posedge clk);
    #1ns;
    if (irq_sync[source] !== 1'b0) fail("synchronizer output rose one cycle early");
    @(posedge clk);
    #1ns;
    if (irq_sync[source] !== 1'b1) fail("synchronizer output not set in cycle 0");
    if (req !== 1'b0) fail("req_o in cycle 0");
    @(posedge clk);
    #1ns;
    if (req !== 1'b0) fail("req_o in cycle 1");
    if (wake !== 1'b0) fail("wake_o set in cycle 1");
    @(posedge clk);
    #1ns;
    if (wake !== 1'b1) fail("wake_o not set in cycle 2");
    if (req !== 1'b1 || req_id !== 6'(source) || req_prio !== 4'd5) begin
      fail($sformatf(
           "cycle 2: req_o %b id %0d prio %0d, expected source %0d prio 5",
           req,
           req_id,
           req_prio,
           source
           ));
    end
    if (req_vector !== 32'h8000_1000 + 32'(4 * source)) fail("vector address in cycle 2");
    latencies_measured++;
    pins_directed[source] = 1'b0;
    directed_idle(2);
  endtask

  // Equal priorities go lowest number first, then the lower priority
  task automatic check_ties();
    int sources[4];
    int priorities[4];
    int top_prio;
    logic seen;
    int picks[4];
    // Four different sources in ascending order
    for (int index = 0; index < 4; index++) begin
      logic fresh;
      do begin
        picks[index] = int'(test_random(NUM_IRQ));
        fresh = 1'b1;
        for (int other = 0; other < index; other++) if (picks[other] == picks[index]) fresh = 1'b0;
      end while (!fresh);
    end
    for (int pass = 0; pass < 3; pass++) begin
      for (int index = 0; index < 3; index++) begin
        if (picks[index] > picks[index+1]) begin
          int swap;
          swap = picks[index];
          picks[index] = picks[index+1];
          picks[index+1] = swap;
        end
      end
    end
    top_prio = 2 + int'(test_random(13));
    // The lowest priority sits on the highest number so that it cannot win a tie
    sources = '{picks[0], picks[1], picks[2], picks[3]};
    priorities = '{top_prio, top_prio, top_prio, top_prio - 1};
    directed_clear();
    directed_program(sources, priorities, 1'b1);
    directed_write(CSR_MIRQPEND0, '1);
    directed_write(CSR_MIRQPEND1, '1);
    directed_idle(2);
    @(posedge clk);
    #3ns;
    foreach (sources[index]) pins_directed[sources[index]] = 1'b1;
    foreach (sources[index]) begin
      wait_request(8, seen);
      if (!seen || req_id !== 6'(sources[index]) || req_prio !== 4'(priorities[index])) begin
        fail($sformatf(
             "tie order: got %b id %0d prio %0d, expected id %0d prio %0d",
             seen,
             req_id,
             req_prio,
             sources[index],
             priorities[index]
             ));
      end
      directed_take();
      directed_idle(3);
      if (level !== 4'(priorities[index])) fail("level after entry is not the source priority");
      if (index < 3 && (!chain || chain_id !== 6'(sources[index+1]))) begin
        fail($sformatf(
             "chain candidate %b id %0d, expected id %0d", chain, chain_id, sources[index+1]));
      end
      directed_mret(1'b0);
      directed_idle(1);
      if (level !== 4'd0) fail("level after mret is not the saved level");
    end
    directed_idle(4);
    if (req || chain) fail("request left after every edge was taken");
    foreach (sources[index]) pins_directed[sources[index]] = 1'b0;
  endtask

  // A request needs a priority above both the threshold and the level
  task automatic check_threshold_level();
    int sources[4];
    int priorities[4];
    int source;
    int prio;
    logic seen;
    source = int'(test_random(NUM_IRQ));
    prio = 1 + int'(test_random(14));
    sources = '{source, source, source, source};
    priorities = '{prio, prio, prio, prio};
    directed_clear();
    directed_program(sources, priorities, 1'b0);
    pins_directed[source] = 1'b1;

    directed_write(CSR_MIRQTHRESH, 32'(prio));
    wait_request(8, seen);
    if (seen) fail("request at a priority equal to the threshold");
    directed_write(CSR_MIRQTHRESH, 32'(prio - 1));
    wait_request(4, seen);
    if (!seen) fail("no request one step above the threshold");

    directed_write(CSR_MIRQTHRESH, 32'd0);
    directed_write(CSR_MIRQLEVEL, 32'(prio));
    wait_request(8, seen);
    if (seen) fail("request at a priority equal to the level");
    directed_write(CSR_MIRQLEVEL, 32'(prio - 1));
    wait_request(4, seen);
    if (!seen) fail("no request one step above the level");

    // The chain candidate compares with the saved level instead
    directed_write(CSR_MIRQLEVEL, 32'h0F | (32'(prio) << 4));
    directed_idle(4);
    if (req || chain) fail("request or chain at a priority equal to the saved level");
    directed_write(CSR_MIRQLEVEL, 32'h0F | (32'(prio - 1) << 4));
    directed_idle(4);
    if (req || !chain || chain_id !== 6'(source)) fail("no chain one step above the saved level");

    directed_write(CSR_MIRQPRIO0, '0);
    directed_write(CSR_MIRQLEVEL, '0);
    pins_directed[source] = 1'b0;
    directed_idle(4);
  endtask

  // A handler returns straight into a lower source that waited meanwhile
  task automatic check_chain();
    int sources[4];
    int priorities[4];
    int first;
    int second;
    logic seen;
    logic [31:0] value;
    first = int'(test_random(NUM_IRQ));
    do second = int'(test_random(NUM_IRQ)); while (second == first);
    sources = '{first, second, first, second};
    priorities = '{3, 2, 3, 2};
    directed_clear();
    directed_program(sources, priorities, 1'b1);
    directed_write(CSR_MIRQLEVEL, 32'h0000_0001);

    pins_directed[first] = 1'b1;
    wait_request(8, seen);
    if (!seen || req_id !== 6'(first)) fail("first source not requested");
    directed_take();
    pins_directed[second] = 1'b1;
    directed_idle(6);
    if (level !== 4'd3) fail("level after the first entry");
    if (req || !chain || chain_id !== 6'(second)) fail("waiting source not offered for a chain");
    directed_mret(1'b1);
    directed_idle(1);
    directed_read(CSR_MIRQLEVEL, value);
    if (value !== 32'h0000_0012) fail($sformatf("mirqlevel %h after a chain, expected 12", value));
    directed_read(CSR_MIRQID, value);
    if (value !== 32'(second)) fail("mirqid after a chain");
    directed_read(second < 32 ? CSR_MIRQPEND0 : CSR_MIRQPEND1, value);
    if (value[second%32] !== 1'b0) fail("edge pending bit left set by the chain");
    directed_idle(3);
    if (req || chain) fail("request after the chain took the last edge");
    directed_mret(1'b0);
    directed_idle(1);
    if (level !== 4'd1) fail("level after the chained handler's mret");
    pins_directed[first]  = 1'b0;
    pins_directed[second] = 1'b0;
    directed_idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Resets in mid-traffic
  // ---------------------------------------------------------------------------

  task automatic hart_reset(int hold_cycles);
    int offset;
    @(posedge clk);
    offset = (test_random(2) == 0) ? 2 : 7;
    repeat (offset) #1ns;
    rst_n = 1'b0;
    bench_restart();
    repeat (hold_cycles) @(posedge clk);
    #3ns;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int next_reset;
    int next_rates;
    logic coverage_ok;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    pin_rng   = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    bench_rng = 32'h0BAD_F00D ^ (seed * 32'h85EB_CA6B);
    test_rng  = 32'h5EED_0001 ^ (seed * 32'hC2B2_AE35);
    if (pin_rng == 0) pin_rng = 1;
    if (bench_rng == 0) bench_rng = 1;
    if (test_rng == 0) test_rng = 1;
    $display("irq testbench: seed %0d, %0d sources, %0d random cycles", seed, NUM_IRQ, cycles);

    errors = 0;
    directed = 1'b1;
    pins_directed = '0;
    pins_random = '0;
    drive_directed = '0;
    drive_random = '0;
    foreach (flip_per_mille[source]) flip_per_mille[source] = 0;
    take_percent = 60;
    csr_percent  = 3;
    bench_restart();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3ns;
    rst_n = 1'b1;
    directed_idle(2);

    // Directed checks
    for (int trial = 0; trial < 8; trial++) begin
      check_latency(int'(test_random(NUM_IRQ)), trial[0], 1 + int'(test_random(9)));
    end
    check_latency(0, 1'b0, 1);
    check_latency(NUM_IRQ - 1, 1'b1, 9);
    for (int trial = 0; trial < 4; trial++) check_ties();
    for (int trial = 0; trial < 4; trial++) check_threshold_level();
    for (int trial = 0; trial < 4; trial++) check_chain();
    $display("directed checks done with %0d errors", errors);

    // Random traffic with hart resets
    hart_reset(2);
    directed   = 1'b0;
    next_reset = 3000 + int'(test_random(4000));
    next_rates = 0;
    for (int cycle = 0; cycle < int'(cycles); cycle++) begin
      @(posedge clk);
      if (cycle == next_rates) begin
        pick_pin_rates();
        take_percent = 20 + int'(test_random(81));
        csr_percent  = int'(test_random(8));
        next_rates   = cycle + 500 + int'(test_random(1500));
      end
      if (cycle == next_reset) begin
        hart_reset(1 + int'(test_random(3)));
        resets++;
        next_reset = cycle + 3000 + int'(test_random(6000));
      end
    end
    @(posedge clk);
    #2ns;
    directed = 1'b1;
    directed_idle(4);

    $display("cycles %0d, requests shown %0d, takes %0d (nested %0d), entries edge %0d level %0d",
             cycles_run, requests_shown, takes, takes_nested, takes_edge, takes_level);
    $display("chains %0d, plain mrets %0d, chains refused %0d, ties shown %0d", chains,
             mrets_plain, mrets_chain_refused, ties_shown);
    $display("csr writes %0d, csr reads checked %0d, resets %0d, latencies measured %0d",
             csr_writes, csr_reads_checked, resets, latencies_measured);
    $display("exceptions in thread code %0d, in handlers %0d", exceptions_thread,
             exceptions_handler);

    // A run that never reached these cases proves nothing about them
    coverage_ok = takes >= 100 && takes_edge >= 20 && takes_level >= 20 && takes_nested >= 10
                  && chains >= 10 && mrets_chain_refused >= 5 && ties_shown >= 20
                  && resets >= 1 && latencies_measured == 10 && exceptions_thread >= 5
                  && exceptions_handler >= 5;
    if (!coverage_ok) fail("random run did not reach its coverage minimum");

    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "irq testbench failed");
    end
    $finish;
  end

endmodule

module tb_irq;
  tb_irq_bench #(.NUM_IRQ(64)) u_bench ();
endmodule

module tb_irq_small;
  tb_irq_bench #(.NUM_IRQ(8)) u_bench ();
endmodule
