// Self-checking testbench of the TCM subsystem

// Checks pass values of many widths through one wide compare
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_tcm;

  import ams_pkg::*;
  import tcm_tb_pkg::*;

  localparam int unsigned NUM_TCMS = 2;
  localparam int unsigned ITCM = 0;
  localparam int unsigned DTCM = 1;
  localparam int unsigned DATA = 0;
  localparam int unsigned SLAVE = 1;
  localparam int unsigned NUM_OWNERS = 7;

  // ---------------------------------------------------------------------------
  // Clock, reset and shared inputs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic hart_block = 1'b0;
  logic slot_mode = 1'b0;
  logic itcm_write_pending = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic [3:0] slot_count;
  logic       slot;

  ams_slot_counter u_slot_counter (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .slot_mode_i         (slot_mode),
    .itcm_write_pending_i(itcm_write_pending),
    .count_o             (slot_count),
    .slot_o              (slot)
  );

  // Inputs, driven by the testbench
  itcm_fetch_req_t                   fetch_req;
  tcm_req_t                          data_req        [NUM_TCMS];
  tcm_req_t                          slave_req       [NUM_TCMS];
  tcm_ecc_report_t                   fetch_even_ecc;
  tcm_ecc_report_t                   fetch_odd_ecc;
  tcm_ecc_report_t                   data_ecc        [NUM_TCMS];
  tcm_ecc_report_t                   slave_ecc       [NUM_TCMS];
  logic                              capture_clear   [NUM_TCMS];

  // Outputs of each TCM
  logic                              fetch_gnt;
  logic                              itcm_init_done;
  logic                              itcm_data_gnt;
  logic                              itcm_slave_gnt;
  logic             [TCM_WORD_W-1:0] itcm_even_rdata;
  logic             [TCM_WORD_W-1:0] itcm_odd_rdata;
  tcm_req_t                          itcm_snoop;
  tcm_ecc_capture_t                  itcm_capture;
  logic                              itcm_corrected;
  logic                              dtcm_init_done;
  logic                              dtcm_data_gnt;
  logic                              dtcm_slave_gnt;
  logic             [TCM_WORD_W-1:0] dtcm_rdata;
  tcm_req_t                          dtcm_snoop;
  tcm_ecc_capture_t                  dtcm_capture;
  logic                              dtcm_corrected;

  // The same, indexed by TCM
  logic                              data_gnt        [NUM_TCMS];
  logic                              slave_gnt       [NUM_TCMS];
  logic             [TCM_WORD_W-1:0] rdata           [NUM_TCMS] [2];
  tcm_req_t                          snoop           [NUM_TCMS];
  tcm_ecc_capture_t                  capture         [NUM_TCMS];
  logic                              corrected       [NUM_TCMS];
  logic                              init_done       [NUM_TCMS];

  always_comb begin
    data_gnt[ITCM]  = itcm_data_gnt;
    data_gnt[DTCM]  = dtcm_data_gnt;
    slave_gnt[ITCM] = itcm_slave_gnt;
    slave_gnt[DTCM] = dtcm_slave_gnt;
    rdata[ITCM][0]  = itcm_even_rdata;
    rdata[ITCM][1]  = itcm_odd_rdata;
    rdata[DTCM][0]  = dtcm_rdata;
    rdata[DTCM][1]  = '0;
    snoop[ITCM]     = itcm_snoop;
    snoop[DTCM]     = dtcm_snoop;
    capture[ITCM]   = itcm_capture;
    capture[DTCM]   = dtcm_capture;
    corrected[ITCM] = itcm_corrected;
    corrected[DTCM] = dtcm_corrected;
    init_done[ITCM] = itcm_init_done;
    init_done[DTCM] = dtcm_init_done;
  end

  ams_itcm u_itcm (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .hart_block_i    (hart_block),
    .init_done_o     (itcm_init_done),
    .slot_i          (slot),
    .fetch_req_i     (fetch_req),
    .fetch_gnt_o     (fetch_gnt),
    .data_req_i      (data_req[ITCM]),
    .data_gnt_o      (itcm_data_gnt),
    .slave_req_i     (slave_req[ITCM]),
    .slave_gnt_o     (itcm_slave_gnt),
    .even_rdata_o    (itcm_even_rdata),
    .odd_rdata_o     (itcm_odd_rdata),
    .snoop_o         (itcm_snoop),
    .fetch_even_ecc_i(fetch_even_ecc),
    .fetch_odd_ecc_i (fetch_odd_ecc),
    .data_ecc_i      (data_ecc[ITCM]),
    .slave_ecc_i     (slave_ecc[ITCM]),
    .capture_o       (itcm_capture),
    .capture_clear_i (capture_clear[ITCM]),
    .corrected_o     (itcm_corrected)
  );

  ams_dtcm u_dtcm (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .hart_block_i   (hart_block),
    .init_done_o    (dtcm_init_done),
    .slot_i         (slot),
    .data_req_i     (data_req[DTCM]),
    .data_gnt_o     (dtcm_data_gnt),
    .slave_req_i    (slave_req[DTCM]),
    .slave_gnt_o    (dtcm_slave_gnt),
    .rdata_o        (dtcm_rdata),
    .snoop_o        (dtcm_snoop),
    .data_ecc_i     (data_ecc[DTCM]),
    .slave_ecc_i    (slave_ecc[DTCM]),
    .capture_o      (dtcm_capture),
    .capture_clear_i(capture_clear[DTCM]),
    .corrected_o    (dtcm_corrected)
  );

  // SECDED blocks, checked on their own
  logic [ TCM_DATA_W-1:0] enc_data;
  logic [ TCM_WORD_W-1:0] enc_word;
  logic [ TCM_WORD_W-1:0] dec_word;
  logic [ TCM_DATA_W-1:0] dec_data;
  logic [TCM_CHECK_W-1:0] dec_syndrome;
  logic                   dec_corrected;
  logic                   dec_uncorrectable;
  logic [ TCM_WORD_W-1:0] cor_word;
  logic [TCM_CHECK_W-1:0] cor_syndrome;
  logic [ TCM_DATA_W-1:0] cor_data;
  logic                   cor_corrected;
  logic                   cor_uncorrectable;

  ams_secded_enc u_enc (
    .data_i(enc_data),
    .word_o(enc_word)
  );

  ams_secded_dec u_dec (
    .word_i         (dec_word),
    .data_o         (dec_data),
    .syndrome_o     (dec_syndrome),
    .corrected_o    (dec_corrected),
    .uncorrectable_o(dec_uncorrectable)
  );

  ams_secded_correct u_correct (
    .word_i         (cor_word),
    .syndrome_i     (cor_syndrome),
    .data_o         (cor_data),
    .corrected_o    (cor_corrected),
    .uncorrectable_o(cor_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void expect_equal(string what, logic [127:0] actual, logic [127:0] expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s: got %0h, expected %0h", what, actual, expected));
    end
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------
  // SECDED check against the column table of the testbench
  // ---------------------------------------------------------------------------

  task automatic check_decoder(logic [TCM_WORD_W-1:0] word, string what);
    decode_t expected;
    expected = decode(word);
    dec_word = word;
    #1;
    expect_equal({what, " data"}, dec_data, expected.data);
    expect_equal({what, " syndrome"}, dec_syndrome, expected.syndrome);
    expect_equal({what, " corrected"}, dec_corrected, expected.corrected);
    expect_equal({what, " uncorrectable"}, dec_uncorrectable, expected.uncorrectable);
  endtask

  task automatic secded_test();
    logic        [TCM_DATA_W-1:0] data;
    logic        [TCM_WORD_W-1:0] word;
    int unsigned                  first_bit;
    int unsigned                  second_bit;

    // Columns as the table states them
    expect_equal("column 0", column(0), 8'h07);
    expect_equal("column 4", column(4), 8'h13);
    expect_equal("column 55", column(55), 8'hE0);
    expect_equal("column 56", column(56), 8'h1F);
    expect_equal("column 63", column(63), 8'h57);

    // Every data bit alone, then random data
    for (int unsigned n = 0; n < 64 + 200; n++) begin
      data     = n < 64 ? (64'd1 << n) : (n == 64 ? '0 : (n == 65 ? '1 : random64()));
      enc_data = data;
      #1;
      expect_equal("encoder", enc_word, encode(data));
      check_decoder(enc_word, "clean word");
      if (dec_data !== data || dec_syndrome !== '0) begin
        fail("clean word not returned unchanged");
      end
    end

    // Every single-bit error, on several data words
    for (int unsigned n = 0; n < 24; n++) begin
      data = n == 0 ? '0 : (n == 1 ? '1 : random64());
      for (int unsigned b = 0; b < TCM_WORD_W; b++) begin
        word    = encode(data);
        word[b] = !word[b];
        check_decoder(word, $sformatf("single error at bit %0d", b));
        expect_equal("single error corrected", dec_corrected, 1'b1);
        expect_equal("single error data", dec_data, data);
        expect_equal("single error syndrome", dec_syndrome, b < TCM_DATA_W ? column(b
                     ) : (8'd1 << (b - TCM_DATA_W)));
      end
    end

    // Random double errors
    for (int unsigned n = 0; n < 4000; n++) begin
      data       = random64();
      first_bit  = $urandom_range(TCM_WORD_W - 1);
      second_bit = $urandom_range(TCM_WORD_W - 2);
      if (second_bit >= first_bit) begin
        second_bit++;
      end
      word             = encode(data);
      word[first_bit]  = !word[first_bit];
      word[second_bit] = !word[second_bit];
      check_decoder(word, $sformatf("double error at bits %0d and %0d", first_bit, second_bit));
      expect_equal("double error flagged", dec_uncorrectable, 1'b1);
      expect_equal("double error not corrected", dec_corrected, 1'b0);
    end

    // Every syndrome into the correction block
    for (int unsigned s = 0; s < 256; s++) begin
      int unsigned        flipped;
      logic        [63:0] expected_data;
      bit                 is_column;
      data          = random64();
      expected_data = data;
      is_column     = 0;
      for (int unsigned i = 0; i < TCM_DATA_W; i++) begin
        if (column(i) == s) begin
          expected_data[i] = !expected_data[i];
          is_column        = 1;
        end
      end
      flipped      = popcount8(s);
      cor_word     = {8'($urandom()), data};
      cor_syndrome = 8'(s);
      #1;
      expect_equal("correct data", cor_data, expected_data);
      expect_equal("correct corrected", cor_corrected, is_column || flipped == 1);
      expect_equal("correct uncorrectable", cor_uncorrectable,
                   s != 0 && !is_column && flipped != 1);
    end
    $display("SECDED: %0d checks, %0d errors", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------

  // One-word requester (core data side, slave port): reads, full writes and
  // read-modify-writes that follow the snoop rule
  typedef struct {
    bit                    active;
    tcm_req_t              req;
    bit                    rmw_write;
    bit                    holding;
    int unsigned           addr;
    logic [TCM_DATA_W-1:0] held;
    logic [TCM_DATA_W-1:0] merge_mask;
    logic [TCM_DATA_W-1:0] merge_bits;
    int unsigned           delay;
    bit                    read_pending;
    bit                    read_is_rmw;
  } requester_t;

  typedef struct {
    bit              read_pending;
    bit              read_en[2];
    int unsigned     read_index[2];
    bit              report_next[2];
    tcm_ecc_report_t report_word[2];
  } fetcher_t;

  typedef enum int {
    MODE_RANDOM,
    MODE_STREAM
  } data_mode_e;

  requester_t                   requesters         [NUM_TCMS] [         2];
  fetcher_t                     fetcher;
  tcm_model                     models             [NUM_TCMS];
  int unsigned                  slot_model;
  int unsigned                  cycle_count;

  // Expected read data in the next cycle
  bit                           expect_read        [NUM_TCMS] [         2];
  logic        [TCM_WORD_W-1:0] expect_word        [NUM_TCMS] [         2];

  // Knobs
  int unsigned                  hot_base           [NUM_TCMS];
  int unsigned                  hot_words          [NUM_TCMS];
  int unsigned                  percent_fetch;
  int unsigned                  percent_request;
  int unsigned                  percent_write;
  int unsigned                  percent_rmw;
  int unsigned                  percent_flip;
  int unsigned                  percent_double;
  int unsigned                  percent_clear;
  int unsigned                  percent_block;
  int unsigned                  percent_slot_mode;
  data_mode_e                   data_mode;
  int unsigned                  stream_addr        [NUM_TCMS];
  bit                           reset_assert;
  bit                           hold_unblocked;
  bit                           flip_pending;
  int unsigned                  flip_tcm;
  int unsigned                  flip_addr;
  bit                           hold_slot_mode;
  bit                           reset_release;

  // Coverage
  int unsigned                  pair_hits          [NUM_TCMS] [NUM_OWNERS] [NUM_OWNERS];
  int unsigned                  first_cycle_grants;
  int unsigned                  rmw_snoop_updates;
  int unsigned                  rmw_writes;
  int unsigned                  reports_sent;
  int unsigned                  flips;
  int unsigned                  resets;
  int unsigned                  dr8_runs;
  bit                           pending_first      [NUM_TCMS];

  function automatic int unsigned random_addr(int unsigned t);
    return hot_base[t] + $urandom_range(hot_words[t] - 1);
  endfunction

  function automatic tcm_ecc_report_t make_report(int unsigned addr, logic [TCM_WORD_W-1:0] word);
    tcm_ecc_report_t report;
    decode_t         result;
    result = decode(word);
    report = '0;
    if (result.syndrome != 0) begin
      report.valid         = 1'b1;
      report.uncorrectable = result.uncorrectable;
      report.addr          = TCM_WORD_AW'(addr);
      report.syndrome      = result.syndrome;
      report.data          = result.data;
    end
    return report;
  endfunction

  function automatic requester_t idle_requester();
    requester_t r;
    r.active       = 0;
    r.req          = '0;
    r.rmw_write    = 0;
    r.holding      = 0;
    r.addr         = 0;
    r.held         = '0;
    r.merge_mask   = '0;
    r.merge_bits   = '0;
    r.delay        = 0;
    r.read_pending = 0;
    r.read_is_rmw  = 0;
    return r;
  endfunction

  function automatic void reset_requesters();
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        requesters[t][k] = idle_requester();
      end
      expect_read[t][0] = 0;
      expect_read[t][1] = 0;
    end
    fetcher.read_pending = 0;
    for (int unsigned b = 0; b < 2; b++) begin
      fetcher.read_en[b]     = 0;
      fetcher.read_index[b]  = 0;
      fetcher.report_next[b] = 0;
      fetcher.report_word[b] = '0;
    end
  endfunction

  // Flip a bit in the RAM and in the model together
  task automatic flip(int unsigned t, int unsigned addr, int unsigned bit_index);
    int unsigned bank;
    int unsigned index;
    bank  = models[t].bank_of(addr);
    index = models[t].index_of(addr);
    if (t == ITCM && bank == 0) begin
      u_itcm.u_ram_even.flip_bit(index, bit_index);
    end else if (t == ITCM) begin
      u_itcm.u_ram_odd.flip_bit(index, bit_index);
    end else begin
      u_dtcm.u_ram.flip_bit(index, bit_index);
    end
    models[t].mem[bank][index][bit_index] = !models[t].mem[bank][index][bit_index];
    flips++;
  endtask

  // Preload a word through the backdoor, in the RAM and the model together
  function automatic void preload(int unsigned t, int unsigned addr, logic [TCM_WORD_W-1:0] word);
    int unsigned bank;
    int unsigned index;
    bank  = models[t].bank_of(addr);
    index = models[t].index_of(addr);
    if (t == ITCM && bank == 0) begin
      u_itcm.u_ram_even.backdoor_write(index, word);
    end else if (t == ITCM) begin
      u_itcm.u_ram_odd.backdoor_write(index, word);
    end else begin
      u_dtcm.u_ram.backdoor_write(index, word);
    end
    models[t].mem[bank][index] = word;
  endfunction

  function automatic logic [TCM_WORD_W-1:0] ram_read(int unsigned t, int unsigned bank,
                                                     int unsigned index);
    if (t == ITCM && bank == 0) return u_itcm.u_ram_even.backdoor_read(index);
    if (t == ITCM) return u_itcm.u_ram_odd.backdoor_read(index);
    return u_dtcm.u_ram.backdoor_read(index);
  endfunction

  // Build the write of a read-modify-write from the held copy
  function automatic tcm_req_t rmw_request(input requester_t r);
    tcm_req_t req;
    req       = '0;
    req.req   = 1'b1;
    req.we    = 1'b1;
    req.addr  = TCM_WORD_AW'(r.addr);
    req.wdata = encode((r.held & ~r.merge_mask) | (r.merge_bits & r.merge_mask));
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive step, in the first half of every cycle
  // ---------------------------------------------------------------------------

  task automatic drive();
    logic [TCM_WORD_W-1:0] word;

    // Shared inputs
    if (hold_unblocked) begin
      hart_block = 1'b0;
    end else if (hart_block ? chance(20) : chance(percent_block)) begin
      hart_block = !hart_block;
    end
    if (hold_slot_mode) begin
      slot_mode = 1'b1;
    end else if (chance(percent_slot_mode)) begin
      slot_mode = !slot_mode;
    end
    if (itcm_write_pending ? chance(20) : chance(percent_slot_mode)) begin
      itcm_write_pending = !itcm_write_pending;
    end

    // Read returns and their error reports
    fetch_even_ecc = fetcher.report_next[0] ? fetcher.report_word[0] : '0;
    fetch_odd_ecc = fetcher.report_next[1] ? fetcher.report_word[1] : '0;
    fetcher.report_next = '{0, 0};
    if (fetcher.read_pending) begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (fetcher.read_en[b]) begin
          fetcher.report_next[b] = 1;
          fetcher.report_word[b] = make_report(fetcher.read_index[b] * 2 + b, rdata[ITCM][b]);
          if (fetcher.report_word[b].valid) begin
            reports_sent++;
          end
        end
      end
      fetcher.read_pending = 0;
    end

    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        tcm_ecc_report_t report;
        report = '0;
        if (requesters[t][k].read_pending) begin
          int unsigned bank;
          bank   = models[t].bank_of(requesters[t][k].addr);
          word   = rdata[t][bank];
          report = make_report(requesters[t][k].addr, word);
          if (report.valid) begin
            reports_sent++;
          end
          if (requesters[t][k].read_is_rmw) begin
            if (report.valid && report.uncorrectable) begin
              requesters[t][k].holding = 0;
            end else begin
              requesters[t][k].holding = 1;
              requesters[t][k].held    = decode(word).data;
            end
          end
          requesters[t][k].read_pending = 0;
        end
        if (k == DATA) begin
          data_ecc[t] = report;
        end else begin
          slave_ecc[t] = report;
        end
      end
    end

    // New requests
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (requesters[t][k].holding && !requesters[t][k].active) begin
          if (requesters[t][k].delay == 0) begin
            requesters[t][k].active    = 1;
            requesters[t][k].rmw_write = 1;
          end else begin
            requesters[t][k].delay--;
          end
        end
        if (k == DATA && data_mode == MODE_STREAM) begin
          requesters[t][k].active = 1;
          requesters[t][k].rmw_write = 0;
          requesters[t][k].addr = stream_addr[t];
          requesters[t][k].req = '{
              req: 1'b1,
              we: 1'b1,
              addr: TCM_WORD_AW'(stream_addr[t]),
              wdata: encode(random64())
          };
        end else if (!requesters[t][k].active && !requesters[t][k].holding
                     && !requesters[t][k].read_pending && chance(
                percent_request
            )) begin
          int unsigned addr;
          addr                         = random_addr(t);
          requesters[t][k].active      = 1;
          requesters[t][k].rmw_write   = 0;
          requesters[t][k].addr        = addr;
          requesters[t][k].read_is_rmw = 0;
          requesters[t][k].req         = '0;
          requesters[t][k].req.req     = 1'b1;
          requesters[t][k].req.addr    = TCM_WORD_AW'(addr);
          if (chance(percent_rmw)) begin
            requesters[t][k].read_is_rmw = 1;
            requesters[t][k].merge_mask  = random64() & random64();
            requesters[t][k].merge_bits  = random64();
            requesters[t][k].delay       = $urandom_range(2);
          end else if (chance(percent_write)) begin
            requesters[t][k].req.we    = 1'b1;
            requesters[t][k].req.wdata = encode(random64());
          end
        end
        if (requesters[t][k].rmw_write) begin
          requesters[t][k].req = rmw_request(requesters[t][k]);
        end
      end
    end

    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      data_req[t]      = requesters[t][DATA].active ? requesters[t][DATA].req : '0;
      slave_req[t]     = requesters[t][SLAVE].active ? requesters[t][SLAVE].req : '0;
      capture_clear[t] = chance(percent_clear);
    end

    // Fetch, one or both banks
    fetch_req = '0;
    if (chance(percent_fetch)) begin
      int unsigned even_word;
      int unsigned odd_word;
      int unsigned banks;
      even_word           = random_addr(ITCM);
      odd_word            = random_addr(ITCM);
      banks               = $urandom_range(3);
      fetch_req.req       = 1'b1;
      fetch_req.even_en   = banks != 2;
      fetch_req.odd_en    = banks != 1;
      fetch_req.even_addr = ITCM_BANK_AW'(even_word >> 1);
      fetch_req.odd_addr  = ITCM_BANK_AW'(odd_word >> 1);
    end

    // Requested single error
    if (flip_pending) begin
      flip(flip_tcm, flip_addr, $urandom_range(TCM_WORD_W - 1));
      flip_pending = 0;
    end

    // Error injection, only into clean words so that no word carries more
    // than two flipped bits and every decode is exact
    if (chance(percent_flip)) begin
      int unsigned t;
      int unsigned addr;
      int unsigned first_bit;
      int unsigned second_bit;
      t         = $urandom_range(NUM_TCMS - 1);
      addr      = random_addr(t);
      first_bit = $urandom_range(TCM_WORD_W - 1);
      if (decode(models[t].read_word(addr)).syndrome == 0) begin
        flip(t, addr, first_bit);
        if (chance(percent_double)) begin
          second_bit = (first_bit + 1 + $urandom_range(TCM_WORD_W - 2)) % TCM_WORD_W;
          flip(t, addr, second_bit);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check step, just before the clock edge
  // ---------------------------------------------------------------------------

  // Slot cycle: count 15 in slot mode, or while a slave ITCM write waits
  function automatic bit slot_expected();
    return (slot_mode || itcm_write_pending) && slot_model == 15;
  endfunction

  function automatic cycle_in_t collect(int unsigned t);
    cycle_in_t in;
    in.fetch_req       = t == ITCM && fetch_req.req;
    in.fetch_even_en   = fetch_req.even_en;
    in.fetch_odd_en    = fetch_req.odd_en;
    in.fetch_even_addr = fetch_req.even_addr;
    in.fetch_odd_addr  = fetch_req.odd_addr;
    in.data            = data_req[t];
    in.slave           = slave_req[t];
    in.slot            = slot_expected();
    in.hart_block      = hart_block;
    in.capture_clear   = capture_clear[t];
    if (t == ITCM) begin
      in.reports     = '{data_ecc[t], fetch_even_ecc, fetch_odd_ecc, slave_ecc[t]};
      in.num_reports = 4;
    end else begin
      in.reports     = '{data_ecc[t], slave_ecc[t], '0, '0};
      in.num_reports = 2;
    end
    return in;
  endfunction

  // Requesters that meet on one word in this cycle
  function automatic void cover_pairs(int unsigned t, input cycle_in_t in);
    int unsigned words  [NUM_OWNERS][2];
    bit          present[NUM_OWNERS][2];
    for (int o = 0; o < NUM_OWNERS; o++) begin
      for (int i = 0; i < 2; i++) begin
        present[o][i] = 0;
        words[o][i]   = 0;
      end
    end
    if (in.slave.req) begin
      owner_e owner = in.slot ? OWNER_SLAVE_SLOT : OWNER_SLAVE;
      present[owner][0] = 1;
      words[owner][0]   = models[t].word_of(in.slave.addr);
    end
    if (in.data.req && !in.hart_block) begin
      present[OWNER_DATA][0] = 1;
      words[OWNER_DATA][0]   = models[t].word_of(in.data.addr);
    end
    if (in.fetch_req && !in.hart_block) begin
      present[OWNER_FETCH][0] = in.fetch_even_en;
      words[OWNER_FETCH][0]   = in.fetch_even_addr * 2;
      present[OWNER_FETCH][1] = in.fetch_odd_en;
      words[OWNER_FETCH][1]   = in.fetch_odd_addr * 2 + 1;
    end
    if (models[t].scrub_valid) begin
      present[OWNER_SCRUB][0] = 1;
      words[OWNER_SCRUB][0]   = models[t].scrub_addr;
    end
    for (int a = 0; a < NUM_OWNERS; a++) begin
      for (int b = a + 1; b < NUM_OWNERS; b++) begin
        bit meet = 0;
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            if (present[a][i] && present[b][j] && words[a][i] == words[b][j]) begin
              meet = 1;
            end
          end
        end
        if (meet) begin
          pair_hits[t][a][b]++;
        end
      end
    end
  endfunction

  task automatic check();
    cycle_in_t  in [NUM_TCMS];
    cycle_out_t out[NUM_TCMS];

    if (!rst_n) begin
      for (int unsigned t = 0; t < NUM_TCMS; t++) begin
        models[t].reset();
        expect_equal($sformatf("%s init_done in reset", models[t].name), init_done[t], 1'b0);
        expect_equal($sformatf("%s capture in reset", models[t].name), capture[t], '0);
        expect_equal($sformatf("%s data grant in reset", models[t].name), data_gnt[t], 1'b0);
        expect_equal($sformatf("%s slave grant in reset", models[t].name), slave_gnt[t], 1'b0);
      end
      expect_equal("fetch grant in reset", fetch_gnt, 1'b0);
      expect_equal("slot count in reset", slot_count, 4'd0);
      reset_requesters();
      slot_model = 0;
      return;
    end

    // Slot counter
    expect_equal("slot count", slot_count, 4'(slot_model));
    expect_equal("slot", slot, slot_expected());

    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      owner_e owner;
      string  name;
      name  = models[t].name;
      in[t] = collect(t);

      // State seen at the ports
      expect_equal({name, " init_done"}, init_done[t], !models[t].init_busy());
      expect_equal({name, " capture"}, capture[t], models[t].capture);

      // Read data of last cycle's reads
      for (int unsigned b = 0; b < models[t].num_banks; b++) begin
        if (expect_read[t][b]) begin
          expect_equal($sformatf("%s bank %0d read data", name, b), rdata[t][b], expect_word[t][b]);
        end
      end

      cover_pairs(t, in[t]);
      owner = models[t].winner(in[t]);

      // A read-modify-write holds exactly what memory holds
      for (int unsigned k = 0; k < 2; k++) begin
        bit granted;
        granted = k == DATA ? owner == OWNER_DATA
                            : (owner == OWNER_SLAVE || owner == OWNER_SLAVE_SLOT);
        if (granted && requesters[t][k].rmw_write) begin
          decode_t now;
          now = decode(models[t].read_word(requesters[t][k].addr));
          if (!now.uncorrectable) begin
            expect_equal($sformatf("%s requester %0d held copy", name, k), requesters[t][k].held,
                         now.data);
          end
        end
      end

      out[t] = models[t].step(in[t]);

      // Grants
      expect_equal({name, " data grant"}, data_gnt[t], out[t].owner == OWNER_DATA);
      expect_equal({name, " slave grant"}, slave_gnt[t],
                   out[t].owner == OWNER_SLAVE || out[t].owner == OWNER_SLAVE_SLOT);
      if (t == ITCM) begin
        expect_equal("ITCM fetch grant", fetch_gnt, out[t].owner == OWNER_FETCH);
      end
      // Snoop and corrected flag
      expect_equal({name, " snoop req"}, snoop[t].req, out[t].write);
      expect_equal({name, " snoop we"}, snoop[t].we, out[t].write);
      if (out[t].write) begin
        expect_equal({name, " snoop addr"}, snoop[t].addr, out[t].write_addr);
        expect_equal({name, " snoop wdata"}, snoop[t].wdata, out[t].write_word);
      end
      expect_equal({name, " corrected"}, corrected[t], out[t].corrected);

      // Reads due next cycle
      for (int unsigned b = 0; b < 2; b++) begin
        expect_read[t][b] = out[t].read[b];
        if (out[t].read[b]) begin
          expect_word[t][b] = models[t].mem[b][out[t].read_index[b]];
        end
      end

      // Requester bookkeeping
      for (int unsigned k = 0; k < 2; k++) begin
        bit granted;
        granted = k == DATA ? out[t].owner == OWNER_DATA
                            : (out[t].owner == OWNER_SLAVE || out[t].owner == OWNER_SLAVE_SLOT);
        if (granted) begin
          if (requesters[t][k].req.we) begin
            if (requesters[t][k].rmw_write) begin
              rmw_writes++;
            end
            requesters[t][k].holding   = 0;
            requesters[t][k].rmw_write = 0;
          end else begin
            requesters[t][k].read_pending = 1;
          end
          requesters[t][k].active = 0;
        end else if (requesters[t][k].holding && out[t].write && models[t].word_of(
                out[t].write_addr
            ) == models[t].word_of(
                requesters[t][k].addr
            )) begin
          requesters[t][k].held = out[t].write_word[TCM_DATA_W-1:0];
          rmw_snoop_updates++;
        end
      end
      if (t == ITCM && out[t].owner == OWNER_FETCH) begin
        fetcher.read_pending  = 1;
        fetcher.read_en[0]    = in[t].fetch_even_en;
        fetcher.read_en[1]    = in[t].fetch_odd_en;
        fetcher.read_index[0] = in[t].fetch_even_addr;
        fetcher.read_index[1] = in[t].fetch_odd_addr;
      end

      // Traffic in the first cycle after the initializer
      if (models[t].init_count == INIT_CYCLES && out[t].owner != OWNER_INIT
          && out[t].owner != OWNER_NONE && pending_first[t]) begin
        first_cycle_grants++;
      end
      pending_first[t] = out[t].owner == OWNER_INIT && !models[t].init_busy();
    end

    slot_model = (slot_model + 1) % 16;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  task automatic run_cycle();
    @(negedge clk);
    drive();
    #2;
    if (reset_assert) begin
      rst_n        = 1'b0;
      reset_assert = 0;
      resets++;
    end else if (reset_release) begin
      rst_n         = 1'b1;
      reset_release = 0;
    end
    #2;
    check();
    cycle_count++;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) run_cycle();
  endtask

  task automatic reset_pulse(int unsigned cycles);
    reset_assert = 1;
    run(cycles);
    reset_release = 1;
    run(1);
  endtask

  // Compare every word of every bank with the model
  task automatic check_memory(string when);
    int unsigned mismatches = 0;
    // The model runs ahead of the RAM by the coming clock edge
    @(posedge clk);
    #1;
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned b = 0; b < models[t].num_banks; b++) begin
        for (int unsigned i = 0; i < BANK_WORDS; i++) begin
          checks++;
          if (ram_read(t, b, i) !== models[t].mem[b][i]) begin
            mismatches++;
            if (mismatches < 5) begin
              fail($sformatf(
                   "%s: %s bank %0d word %0d is %0h, expected %0h",
                   when,
                   models[t].name,
                   b,
                   i,
                   ram_read(
                       t, b, i
                   ),
                   models[t].mem[b][i]
                   ));
            end
          end
        end
      end
    end
    if (mismatches != 0) begin
      fail($sformatf("%s: %0d words differ", when, mismatches));
    end
  endtask

  task automatic set_traffic(int unsigned words, int unsigned fetch, int unsigned request,
                             int unsigned flip_rate);
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      hot_words[t] = words;
      hot_base[t]  = $urandom_range((t == ITCM ? 8192 : 4096) - words);
    end
    percent_fetch   = fetch;
    percent_request = request;
    percent_flip    = flip_rate;
  endtask

  // Slot mode with the core storing to one word every cycle: the slave
  // port's read-modify-write on that word must finish within two slots.
  task automatic dr8_test(int unsigned t);
    int unsigned word;
    int unsigned start;
    int unsigned limit;
    word            = $urandom_range(t == ITCM ? 8191 : 4095);
    hot_base[t]     = word;
    hot_words[t]    = 1;
    stream_addr[t]  = word;
    percent_request = 0;
    percent_fetch   = 0;
    percent_flip    = 0;
    hold_unblocked  = 1;
    hold_slot_mode  = 1;
    data_mode       = MODE_STREAM;
    run(20);
    requesters[t][SLAVE]             = idle_requester();
    requesters[t][SLAVE].active      = 1;
    requesters[t][SLAVE].addr        = word;
    requesters[t][SLAVE].read_is_rmw = 1;
    requesters[t][SLAVE].merge_mask  = 64'h0000_0000_FFFF_0000;
    requesters[t][SLAVE].merge_bits  = random64();
    requesters[t][SLAVE].req         = '{req: 1'b1, we: 1'b0, addr: TCM_WORD_AW'(word), wdata: '0};
    start                            = cycle_count;
    limit                            = 2 * 16 + 1;
    while ((requesters[t][SLAVE].active || requesters[t][SLAVE].holding
            || requesters[t][SLAVE].read_pending) && cycle_count - start <= limit) begin
      run(1);
    end
    if (requesters[t][SLAVE].active || requesters[t][SLAVE].holding) begin
      fail($sformatf(
           "%s slave read-modify-write under a store stream did not finish in two slots",
           models[t].name
           ));
    end
    dr8_runs++;
    data_mode = MODE_RANDOM;
    requesters[t][DATA].active = 0;
    hold_unblocked = 0;
    hold_slot_mode = 0;
  endtask

  // Slot mode, the core storing to another word every cycle, and the slave
  // port on a word with a single error: the scrub for that word can only
  // wait, and meets the slave port in every slot.
  task automatic slot_scrub_test(int unsigned t);
    int unsigned word;
    word            = $urandom_range(t == ITCM ? 8189 : 4093);
    hot_base[t]     = word;
    hot_words[t]    = 1;
    stream_addr[t]  = word + 2;
    percent_request = 100;
    percent_fetch   = 0;
    percent_flip    = 0;
    hold_unblocked  = 1;
    hold_slot_mode  = 1;
    data_mode       = MODE_STREAM;
    for (int unsigned period = 0; period < 16; period++) begin
      if (decode(models[t].read_word(word)).syndrome == 0) begin
        flip_pending = 1;
        flip_tcm     = t;
        flip_addr    = word;
      end
      run(16);
    end
    data_mode = MODE_RANDOM;
    requesters[t][DATA].active = 0;
    hold_unblocked = 0;
    hold_slot_mode = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed_cycles;

    models[ITCM] = new("ITCM", 2);
    models[DTCM] = new("DTCM", 1);
    reset_requesters();
    pending_first = '{0, 0};
    for (int t = 0; t < NUM_TCMS; t++) begin
      for (int a = 0; a < NUM_OWNERS; a++) begin
        for (int b = 0; b < NUM_OWNERS; b++) begin
          pair_hits[t][a][b] = 0;
        end
      end
    end
    fetch_req          = '0;
    data_req           = '{'0, '0};
    slave_req          = '{'0, '0};
    data_ecc           = '{'0, '0};
    slave_ecc          = '{'0, '0};
    fetch_even_ecc     = '0;
    fetch_odd_ecc      = '0;
    capture_clear      = '{0, 0};
    data_mode          = MODE_RANDOM;
    reset_assert       = 0;
    flip_pending       = 0;
    hold_unblocked     = 0;
    hold_slot_mode     = 0;
    reset_release      = 0;
    cycle_count        = 0;
    percent_write      = 40;
    percent_rmw        = 30;
    percent_double     = 20;
    percent_clear      = 3;
    percent_block      = 2;
    percent_slot_mode  = 1;
    first_cycle_grants = 0;

    secded_test();

    // Random start: take the RAM contents as they are
    #1;
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned b = 0; b < models[t].num_banks; b++) begin
        for (int unsigned i = 0; i < BANK_WORDS; i++) begin
          models[t].mem[b][i] = ram_read(t, b, i);
        end
      end
    end

    // Requests all through the initializer and in its first free cycle
    set_traffic(16, 90, 90, 0);
    run(3);
    reset_release = 1;
    run(INIT_CYCLES + 2);
    check_memory("after the initializer");

    // Small hot range with errors, preloaded through the backdoor
    set_traffic(8, 50, 40, 8);
    for (int unsigned t = 0; t < NUM_TCMS; t++) begin
      for (int unsigned i = 0; i < hot_words[t]; i++) begin
        preload(t, hot_base[t] + i, encode(random64()));
      end
    end
    run(4000);

    // Reset in mid-traffic, and again inside the initializer
    reset_pulse($urandom_range(1, 3));
    run($urandom_range(100, 3000));
    reset_pulse(1);
    run(INIT_CYCLES + 50);
    check_memory("after a reset in traffic");

    // One word, every requester, for the pair meetings
    set_traffic(1, 60, 50, 6);
    percent_slot_mode = 5;
    run(3000);
    set_traffic(2, 60, 50, 6);
    run(2000);

    // Wide range, fewer errors
    percent_slot_mode = 1;
    set_traffic(512, 50, 50, 2);
    run(4000);

    // Store stream against a slave read-modify-write in slot mode
    dr8_test(ITCM);
    dr8_test(DTCM);

    // Scrub waiting through slave slots
    slot_scrub_test(ITCM);
    slot_scrub_test(DTCM);

    // Reset right after the store stream, traffic into the first free cycle
    set_traffic(16, 90, 90, 0);
    reset_pulse(2);
    run(INIT_CYCLES + 20);
    set_traffic(16, 50, 40, 8);
    run(2000);

    // Drain, so the last scrub lands, then compare all memory
    percent_request = 0;
    percent_fetch   = 0;
    percent_flip    = 0;
    run(20);
    check_memory("at the end");

    // Coverage of the rules
    begin
      automatic
      owner_e
      pairs_itcm[9][2] = '{
          '{OWNER_SLAVE_SLOT, OWNER_DATA},
          '{OWNER_SLAVE_SLOT, OWNER_FETCH},
          '{OWNER_SLAVE_SLOT, OWNER_SCRUB},
          '{OWNER_DATA, OWNER_FETCH},
          '{OWNER_DATA, OWNER_SLAVE},
          '{OWNER_DATA, OWNER_SCRUB},
          '{OWNER_FETCH, OWNER_SLAVE},
          '{OWNER_FETCH, OWNER_SCRUB},
          '{OWNER_SLAVE, OWNER_SCRUB}
      };
      for (int unsigned t = 0; t < NUM_TCMS; t++) begin
        for (int p = 0; p < 9; p++) begin
          automatic owner_e a = pairs_itcm[p][0];
          automatic owner_e b = pairs_itcm[p][1];
          if (t == DTCM && (a == OWNER_FETCH || b == OWNER_FETCH)) continue;
          $display("%s: %s and %s met on one word %0d times", models[t].name, a.name(), b.name(),
                   pair_hits[t][a][b]);
          if (pair_hits[t][a][b] == 0) begin
            fail($sformatf("%s: %s and %s never met on one word", models[t].name, a.name(), b.name()
                 ));
          end
        end
        $display("%s: scrubs written %0d, dropped %0d, skipped %0d", models[t].name,
                 models[t].scrubs_written, models[t].scrubs_dropped, models[t].scrubs_skipped);
        if (models[t].scrubs_written == 0 || models[t].scrubs_dropped == 0) begin
          fail($sformatf("%s: scrub write or drop never seen", models[t].name));
        end
      end
    end
    $display("cycles %0d, flips %0d, reports %0d, resets %0d", cycle_count, flips, reports_sent,
             resets);
    $display("read-modify-writes %0d, snoop updates %0d, grants in the first free cycle %0d",
             rmw_writes, rmw_snoop_updates, first_cycle_grants);
    if (rmw_snoop_updates == 0) fail("no read-modify-write ever saw a snoop");
    if (first_cycle_grants == 0) fail("no grant in the first cycle after the initializer");
    if (dr8_runs != 2) fail("store stream test did not run");
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
