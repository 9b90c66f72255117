// Unit testbench of the AXI4 slave port
module tb_axi_slave;

  import ams_pkg::*;
  import tb_axi_slave_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned EPISODE_TIMEOUT = 200000;
  localparam int unsigned SLOT_PERIOD = 16;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  logic                       tcm_ready;

  logic                       awvalid;
  logic                       awready;
  logic            [ID_W-1:0] awid;
  logic            [    31:0] awaddr;
  logic            [     7:0] awlen;
  logic            [     2:0] awsize;
  logic            [     1:0] awburst;
  logic                       awlock;
  logic            [     3:0] awcache;
  logic            [     2:0] awprot;
  logic                       wvalid;
  logic                       wready;
  logic            [    63:0] wdata;
  logic            [     7:0] wstrb;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic            [ID_W-1:0] bid;
  logic            [     1:0] bresp;
  logic                       arvalid;
  logic                       arready;
  logic            [ID_W-1:0] arid;
  logic            [    31:0] araddr;
  logic            [     7:0] arlen;
  logic            [     2:0] arsize;
  logic            [     1:0] arburst;
  logic                       arlock;
  logic            [     3:0] arcache;
  logic            [     2:0] arprot;
  logic                       rvalid;
  logic                       rready;
  logic            [ID_W-1:0] rid;
  logic            [    63:0] rdata;
  logic            [     1:0] rresp;
  logic                       rlast;

  tcm_req_t                   itcm_req;
  logic                       itcm_gnt;
  logic            [    71:0] itcm_even_rdata;
  logic            [    71:0] itcm_odd_rdata;
  tcm_req_t                   itcm_snoop;
  tcm_ecc_report_t            itcm_ecc;
  logic                       slot;
  logic                       itcm_write_pending;
  logic                       itcm_write_done;
  tcm_req_t                   dtcm_req;
  logic                       dtcm_gnt;
  logic            [    71:0] dtcm_rdata;
  tcm_req_t                   dtcm_snoop;
  tcm_ecc_report_t            dtcm_ecc;

  ams_axi_slave #(
      .ID_W(ID_W)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .tcm_ready_i         (tcm_ready),
    .s_axi_awvalid_i     (awvalid),
    .s_axi_awready_o     (awready),
    .s_axi_awid_i        (awid),
    .s_axi_awaddr_i      (awaddr),
    .s_axi_awlen_i       (awlen),
    .s_axi_awsize_i      (awsize),
    .s_axi_awburst_i     (awburst),
    .s_axi_awlock_i      (awlock),
    .s_axi_awcache_i     (awcache),
    .s_axi_awprot_i      (awprot),
    .s_axi_wvalid_i      (wvalid),
    .s_axi_wready_o      (wready),
    .s_axi_wdata_i       (wdata),
    .s_axi_wstrb_i       (wstrb),
    .s_axi_wlast_i       (wlast),
    .s_axi_bvalid_o      (bvalid),
    .s_axi_bready_i      (bready),
    .s_axi_bid_o         (bid),
    .s_axi_bresp_o       (bresp),
    .s_axi_arvalid_i     (arvalid),
    .s_axi_arready_o     (arready),
    .s_axi_arid_i        (arid),
    .s_axi_araddr_i      (araddr),
    .s_axi_arlen_i       (arlen),
    .s_axi_arsize_i      (arsize),
    .s_axi_arburst_i     (arburst),
    .s_axi_arlock_i      (arlock),
    .s_axi_arcache_i     (arcache),
    .s_axi_arprot_i      (arprot),
    .s_axi_rvalid_o      (rvalid),
    .s_axi_rready_i      (rready),
    .s_axi_rid_o         (rid),
    .s_axi_rdata_o       (rdata),
    .s_axi_rresp_o       (rresp),
    .s_axi_rlast_o       (rlast),
    .itcm_req_o          (itcm_req),
    .itcm_gnt_i          (itcm_gnt),
    .itcm_even_rdata_i   (itcm_even_rdata),
    .itcm_odd_rdata_i    (itcm_odd_rdata),
    .itcm_snoop_i        (itcm_snoop),
    .itcm_ecc_o          (itcm_ecc),
    .slot_i              (slot),
    .itcm_write_pending_o(itcm_write_pending),
    .itcm_write_done_o   (itcm_write_done),
    .dtcm_req_o          (dtcm_req),
    .dtcm_gnt_i          (dtcm_gnt),
    .dtcm_rdata_i        (dtcm_rdata),
    .dtcm_snoop_i        (dtcm_snoop),
    .dtcm_ecc_o          (dtcm_ecc)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Run state and failures
  // ---------------------------------------------------------------------------

  tb_random        rng;
  int unsigned     seed;
  int unsigned     episodes;
  int unsigned     errors;
  longint unsigned cycle;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Settings of the current episode
  int unsigned core_busy_percent;  // the hart takes a TCM cycle
  int unsigned core_write_percent;  // a hart cycle is a write
  int unsigned held_hit_percent;  // a hart write goes to the word held for a merge
  int unsigned free_percent;  // a free cycle is left to the slave port
  int unsigned single_percent;  // injected single error on a slave read
  int unsigned double_percent;  // injected double error on a slave read
  int unsigned valid_percent;  // the master offers a beat in a cycle
  int unsigned ready_percent;  // the master takes a response in a cycle
  int unsigned slot_kind;  // 0 strict, 1 every 16th cycle, 2 random and strict
  bit hot_window;  // bursts and hart writes crowd a few words
  bit hammer;  // the hart writes the held word in every cycle it can
  bit itcm_write_half;  // ITCM half that write bursts use
  bit dtcm_write_half;  // DTCM half that write bursts use

  // Coverage tallies
  int unsigned tally_read_beats;
  int unsigned tally_write_full;
  int unsigned tally_write_partial;
  int unsigned tally_write_empty;
  int unsigned tally_decerr_bursts;
  int unsigned tally_held_updates;
  int unsigned tally_held_update_return;
  int unsigned tally_rmw_double;
  int unsigned tally_read_double;
  int unsigned tally_single;
  int unsigned tally_itcm_writes;
  int unsigned tally_resets;
  int unsigned tally_bursts[3];
  int unsigned tally_sizes[4];
  int unsigned tally_long_bursts;
  int unsigned tally_contests;
  int unsigned tally_hammer_beats;
  int unsigned tally_wrap_as_incr;
  int unsigned tally_wrap_unaligned;

  // ---------------------------------------------------------------------------
  // TCM contents, arbiter stand-in and hart traffic
  // ---------------------------------------------------------------------------

  logic [71:0] itcm_mem[ITCM_WORDS];
  logic [71:0] dtcm_mem[DTCM_WORDS];

  function automatic logic [71:0] mem_read(bit dtcm, int word);
    return dtcm ? dtcm_mem[word] : itcm_mem[word];
  endfunction

  function automatic void mem_write(bit dtcm, int word, logic [71:0] value);
    if (dtcm) begin
      dtcm_mem[word] = value;
    end else begin
      itcm_mem[word] = value;
    end
  endfunction

  // What the initializer and a preload leave: valid words of random data
  function automatic void fill_memories();
    for (int i = 0; i < ITCM_WORDS; i++) begin
      itcm_mem[i] = secded_encode(rng.word64());
    end
    for (int i = 0; i < DTCM_WORDS; i++) begin
      dtcm_mem[i] = secded_encode(rng.word64());
    end
  endfunction

  function automatic bit in_write_half(bit dtcm, int word);
    return dtcm ? (word[11] == dtcm_write_half) : (word[12] == itcm_write_half);
  endfunction

  // Hart use of each TCM in this cycle, drawn at the clock edge before it
  typedef struct packed {
    bit          busy;
    bit          we;
    int          word;
    logic [63:0] data;
    bit          slave_free;
  } hart_cycle_t;

  hart_cycle_t hart_itcm;
  hart_cycle_t hart_dtcm;
  int unsigned strict_wait;
  logic        held_return_itcm;  // the word of a partial beat returns this cycle
  logic        held_return_dtcm;

  always_comb begin
    itcm_gnt = itcm_req.req && tcm_ready && (slot || (!hart_itcm.busy && hart_itcm.slave_free));
    dtcm_gnt = dtcm_req.req && tcm_ready && (slot || (!hart_dtcm.busy && hart_dtcm.slave_free));
  end

  function automatic tcm_req_t hart_snoop(hart_cycle_t hart);
    tcm_req_t snoop = '0;
    if (hart.busy && hart.we && !slot) begin
      snoop.req   = 1'b1;
      snoop.we    = 1'b1;
      snoop.addr  = TCM_WORD_AW'(hart.word);
      snoop.wdata = secded_encode(hart.data);
    end
    return snoop;
  endfunction

  always_comb begin
    if (itcm_gnt && itcm_req.we) begin
      itcm_snoop = itcm_req;
    end else begin
      itcm_snoop = hart_snoop(hart_itcm);
    end
    if (dtcm_gnt && dtcm_req.we) begin
      dtcm_snoop = dtcm_req;
    end else begin
      dtcm_snoop = hart_snoop(hart_dtcm);
    end
  end

  // ---------------------------------------------------------------------------
  // Expected traffic
  // ---------------------------------------------------------------------------

  // A read burst in the order it was sent
  typedef struct {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    int              len;
    int              size;
    logic [1:0]      burst;
    int              beat;
  } read_burst_t;

  // A TCM read made by the read channel, with what the word held then
  typedef struct {
    bit          dtcm;
    int          word;
    logic [63:0] data;
    bit          double_error;
  } read_record_t;

  // A write burst, counting its TCM accesses still to come
  typedef struct {
    logic [ID_W-1:0] id;
    bit              decerr;
    bit              dropped;
    int              ops_left;
  } write_burst_t;

  // One write beat that reaches a TCM
  typedef struct {
    bit          dtcm;
    int          word;
    logic [63:0] data;
    logic [7:0]  strb;
    bit          partial;
    bit          read_done;
    longint      read_cycle;
    int          burst_seq;
  } write_op_t;

  typedef struct packed {
    bit          valid;
    bit          uncorrectable;
    int          word;
    logic [7:0]  syndrome;
    logic [63:0] data;
  } report_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic            lock;
  } address_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } write_beat_t;

  read_burst_t  read_expect    [$];
  read_record_t read_records   [$];
  write_burst_t write_expect   [$];
  int           write_seq_base;
  int           write_seq_next;
  write_op_t    write_ops      [$];
  report_t      report_stage1  [2];
  report_t      report_stage2  [2];

  address_t     ar_send        [$];
  address_t     aw_send        [$];
  write_beat_t  w_send         [$];

  // Everything in flight is abandoned by a reset
  function automatic void flush_traffic();
    read_expect.delete();
    read_records.delete();
    write_expect.delete();
    write_ops.delete();
    ar_send.delete();
    aw_send.delete();
    w_send.delete();
    write_seq_base = write_seq_next;
    report_stage1  = '{'0, '0};
    report_stage2  = '{'0, '0};
  endfunction

  // ---------------------------------------------------------------------------
  // TCM model: grants, writes, returned words and injected errors
  // ---------------------------------------------------------------------------

  function automatic void check_slave_write(bit dtcm, tcm_req_t request);
    write_op_t        op;
    logic      [71:0] stored;
    logic      [63:0] expected;
    int               index;
    if (write_ops.size() == 0) begin
      fail($sformatf("unexpected slave write to %s word %0d", dtcm ? "DTCM" : "ITCM", request.addr
           ));
      return;
    end
    op = write_ops[0];
    if (op.dtcm != dtcm || op.word != int'(request.addr)) begin
      fail($sformatf(
           "slave write to %s word %0d, expected %s word %0d",
           dtcm ? "DTCM" : "ITCM",
           request.addr,
           op.dtcm ? "DTCM" : "ITCM",
           op.word
           ));
      return;
    end
    if (op.partial && !op.read_done) begin
      fail($sformatf("partial beat to word %0d written before its read", op.word));
    end
    // With the hart on the word in every other cycle, two slots must do
    if (hammer && op.partial) begin
      tally_hammer_beats++;
      if (longint'(cycle) - op.read_cycle > 2 * SLOT_PERIOD) begin
        fail($sformatf(
             "partial beat to word %0d written %0d cycles after its read",
             op.word,
             longint'(cycle) - op.read_cycle
             ));
      end
    end
    stored   = mem_read(dtcm, op.word);
    expected = op.partial ? merge(stored[63:0], op.data, op.strb) : op.data;
    if (request.wdata !== secded_encode(expected)) begin
      fail(
          $sformatf(
          "slave wrote %h to word %0d, expected %h", request.wdata, op.word, secded_encode(expected)
          ));
    end
    mem_write(dtcm, op.word, secded_encode(expected));
    if (!dtcm) begin
      tally_itcm_writes++;
      if (!slot) begin
        fail("ITCM write outside a slot cycle");
      end
      if (!itcm_write_done) begin
        fail("ITCM write without itcm_write_done");
      end
    end
    index = op.burst_seq - write_seq_base;
    write_expect[index].ops_left--;
    void'(write_ops.pop_front());
  endfunction

  // Flips zero, one or two bits of the word returned, never the stored word
  function automatic logic [71:0] slave_read(bit dtcm, int word);
    logic         [71:0] stored = mem_read(dtcm, word);
    logic         [71:0] returned = stored;
    int                  first;
    int                  second;
    int                  kind = 0;
    read_record_t        record;
    report_t             report;
    int                  index = dtcm ? 1 : 0;

    if (rng.chance(single_percent)) begin
      kind = 1;
    end else if (rng.chance(double_percent)) begin
      kind = 2;
    end
    if (kind > 0) begin
      first = rng.below(72);
      returned[first] = !returned[first];
      if (kind == 2) begin
        second = (first + 1 + rng.below(71)) % 72;
        returned[second] = !returned[second];
      end
      report.valid         = 1'b1;
      report.uncorrectable = kind == 2;
      report.word          = word;
      report.syndrome      = secded_syndrome(returned);
      report.data          = stored[63:0];
      report_stage1[index] = report;
      if (kind == 1) begin
        tally_single++;
      end
    end

    if (in_write_half(dtcm, word)) begin
      // The read of a partial write beat
      if (write_ops.size() == 0 || !write_ops[0].partial || write_ops[0].read_done
          || write_ops[0].dtcm != dtcm || write_ops[0].word != word) begin
        fail($sformatf(
             "unexpected slave read of %s word %0d in the write half", dtcm ? "DTCM" : "ITCM", word
             ));
      end else if (kind == 2) begin
        write_expect[write_ops[0].burst_seq-write_seq_base].dropped = 1'b1;
        write_expect[write_ops[0].burst_seq-write_seq_base].ops_left--;
        void'(write_ops.pop_front());
        tally_rmw_double++;
      end else begin
        write_ops[0].read_done  = 1'b1;
        write_ops[0].read_cycle = longint'(cycle);
      end
    end else begin
      record.dtcm         = dtcm;
      record.word         = word;
      record.data         = stored[63:0];
      record.double_error = kind == 2;
      read_records.push_back(record);
      if (kind == 2) begin
        tally_read_double++;
      end
    end
    return returned;
  endfunction

  function automatic void check_report(int index, tcm_ecc_report_t actual);
    report_t expected = report_stage2[index];
    string   name = index == 1 ? "DTCM" : "ITCM";
    if (actual.valid !== expected.valid) begin
      fail($sformatf("%s report valid %b, expected %b", name, actual.valid, expected.valid));
      return;
    end
    if (!expected.valid) begin
      return;
    end
    if (actual.uncorrectable !== expected.uncorrectable
        || int'(actual.addr) != expected.word || actual.syndrome !== expected.syndrome) begin
      fail($sformatf(
           "%s report {unc %b word %0d syndrome %h}, expected {%b %0d %h}",
           name,
           actual.uncorrectable,
           actual.addr,
           actual.syndrome,
           expected.uncorrectable,
           expected.word,
           expected.syndrome
           ));
    end
    if (!expected.uncorrectable && actual.data !== expected.data) begin
      fail($sformatf("%s report data %h, expected %h", name, actual.data, expected.data));
    end
  endfunction

  // Word the write channel holds for a merge, if any
  function automatic int held_word(bit dtcm);
    if (write_ops.size() != 0 && write_ops[0].partial && write_ops[0].read_done
        && write_ops[0].dtcm == dtcm) begin
      return write_ops[0].word;
    end
    return -1;
  endfunction

  function automatic hart_cycle_t draw_hart(bit dtcm);
    hart_cycle_t hart;
    int          words = dtcm ? DTCM_WORDS : ITCM_WORDS;
    int          held = held_word(dtcm);
    hart.busy       = tcm_ready && rng.chance(core_busy_percent);
    hart.we         = hart.busy && rng.chance(core_write_percent);
    hart.slave_free = rng.chance(free_percent);
    hart.data       = rng.word64();
    if (held >= 0 && rng.chance(held_hit_percent)) begin
      hart.word = held;
    end else if (hot_window) begin
      hart.word = rng.below(32) + (rng.chance(50) ? words / 2 : 0);
    end else begin
      hart.word = rng.below(words);
    end
    return hart;
  endfunction

  function automatic void apply_hart(bit dtcm, hart_cycle_t hart);
    if (hart.busy && hart.we && !slot) begin
      if (hart.word == held_word(dtcm)) begin
        tally_held_updates++;
      end
      mem_write(dtcm, hart.word, secded_encode(hart.data));
    end
  endfunction

  always @(posedge clk) begin
    logic [71:0] itcm_word;
    logic [71:0] dtcm_word;
    bit          itcm_read;
    bit          dtcm_read;
    bit          next_slot;

    cycle++;
    itcm_read = 1'b0;
    dtcm_read = 1'b0;

    if (!rst_n) begin
      if (itcm_req.req || dtcm_req.req) begin
        fail("TCM request in reset");
      end
    end else begin
      // Reports of reads made two cycles ago
      check_report(0, itcm_ecc);
      check_report(1, dtcm_ecc);
      report_stage2 = report_stage1;
      report_stage1 = '{'0, '0};

      if (!tcm_ready && (itcm_req.req || dtcm_req.req)) begin
        fail("TCM request before the TCMs are ready");
      end
      if (itcm_req.req && itcm_req.we && !slot) begin
        fail("ITCM write requested outside a slot cycle");
      end
      // A partial beat's read takes a slot too
      if (itcm_req.req && !itcm_req.we && in_write_half(1'b0, int'(itcm_req.addr)) && !slot) begin
        fail("ITCM read of a partial beat requested outside a slot cycle");
      end
      if (itcm_write_pending) begin
        if (write_ops.size() == 0 || write_ops[0].dtcm) begin
          fail("itcm_write_pending without an ITCM write waiting");
        end
      end
      if (itcm_req.req && dtcm_req.req) begin
        tally_contests++;
      end

      if (itcm_gnt) begin
        if (itcm_req.we) begin
          check_slave_write(1'b0, itcm_req);
        end else begin
          itcm_word = slave_read(1'b0, int'(itcm_req.addr));
          itcm_read = 1'b1;
        end
      end else begin
        if (hart_itcm.busy && hart_itcm.we && !slot && write_ops.size() != 0
            && write_ops[0].partial && write_ops[0].read_done && !write_ops[0].dtcm
            && write_ops[0].word == hart_itcm.word && held_return_itcm) begin
          tally_held_update_return++;
        end
        apply_hart(1'b0, hart_itcm);
      end
      if (dtcm_gnt) begin
        if (dtcm_req.we) begin
          check_slave_write(1'b1, dtcm_req);
        end else begin
          dtcm_word = slave_read(1'b1, int'(dtcm_req.addr));
          dtcm_read = 1'b1;
        end
      end else begin
        if (hart_dtcm.busy && hart_dtcm.we && !slot && write_ops.size() != 0
            && write_ops[0].partial && write_ops[0].read_done && write_ops[0].dtcm
            && write_ops[0].word == hart_dtcm.word && held_return_dtcm) begin
          tally_held_update_return++;
        end
        apply_hart(1'b1, hart_dtcm);
      end
    end

    // Returned words, other lanes carry whatever another requester read
    held_return_itcm <= itcm_read && in_write_half(1'b0, int'(itcm_req.addr));
    held_return_dtcm <= dtcm_read && in_write_half(1'b1, int'(dtcm_req.addr));
    itcm_even_rdata <= (itcm_read && !itcm_req.addr[0]) ? itcm_word : {8'(rng.below(
        256
    )), rng.word64()};
    itcm_odd_rdata <= (itcm_read && itcm_req.addr[0]) ? itcm_word : {8'(rng.below(
        256
    )), rng.word64()};
    dtcm_rdata <= dtcm_read ? dtcm_word : {8'(rng.below(256)), rng.word64()};

    // Next cycle's hart use and slot
    hart_itcm <= draw_hart(1'b0);
    hart_dtcm <= draw_hart(1'b1);
    next_slot = 1'b0;
    if (rst_n) begin
      if (slot_kind == 1) begin
        next_slot = (cycle % SLOT_PERIOD) == SLOT_PERIOD - 1;
      end else begin
        if (slot_kind == 2 && rng.chance(5)) begin
          next_slot = 1'b1;
        end
        // Strict mode opens a slot for a waiting ITCM write
        if (itcm_write_pending && !slot) begin
          if (strict_wait == 0) begin
            next_slot   = 1'b1;
            strict_wait = rng.below(4);
          end else begin
            strict_wait--;
          end
        end
      end
    end
    slot <= next_slot;
  end

  // ---------------------------------------------------------------------------
  // AXI master: address, data and response channels
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (!tcm_ready && (awready || wready || arready)) begin
        fail("ready before the TCMs are ready");
      end

      // Write address
      if (awvalid && awready) begin
        void'(aw_send.pop_front());
      end
      if ((!awvalid || awready) && aw_send.size() != 0 && rng.chance(valid_percent)) begin
        awvalid <= 1'b1;
        awid    <= aw_send[0].id;
        awaddr  <= aw_send[0].addr;
        awlen   <= aw_send[0].len;
        awsize  <= aw_send[0].size;
        awburst <= aw_send[0].burst;
        awlock  <= aw_send[0].lock;
        awcache <= 4'(rng.below(16));
        awprot  <= 3'(rng.below(8));
      end else if (awvalid && awready) begin
        awvalid <= 1'b0;
      end

      // Write data, offered before its address at times
      if (wvalid && wready) begin
        void'(w_send.pop_front());
      end
      if ((!wvalid || wready) && w_send.size() != 0 && rng.chance(valid_percent)) begin
        wvalid <= 1'b1;
        wdata  <= w_send[0].data;
        wstrb  <= w_send[0].strb;
        wlast  <= w_send[0].last;
      end else if (wvalid && wready) begin
        wvalid <= 1'b0;
      end

      // Read address
      if (arvalid && arready) begin
        void'(ar_send.pop_front());
      end
      if ((!arvalid || arready) && ar_send.size() != 0 && rng.chance(valid_percent)) begin
        arvalid <= 1'b1;
        arid    <= ar_send[0].id;
        araddr  <= ar_send[0].addr;
        arlen   <= ar_send[0].len;
        arsize  <= ar_send[0].size;
        arburst <= ar_send[0].burst;
        arlock  <= ar_send[0].lock;
        arcache <= 4'(rng.below(16));
        arprot  <= 3'(rng.below(8));
      end else if (arvalid && arready) begin
        arvalid <= 1'b0;
      end

      // Responses
      if (bvalid && bready) begin
        check_write_response();
      end
      if (rvalid && rready) begin
        check_read_beat();
      end
      bready <= rng.chance(ready_percent);
      rready <= rng.chance(ready_percent);
    end
  end

  function automatic void check_write_response();
    write_burst_t burst;
    logic [1:0] expected;
    if (write_expect.size() == 0) begin
      fail("B response without a write burst");
      return;
    end
    burst = write_expect[0];
    expected = burst.decerr ? RESP_DECERR : (burst.dropped ? RESP_SLVERR : RESP_OKAY);
    if (burst.ops_left != 0) begin
      fail($sformatf("B response with %0d TCM accesses of the burst still to come", burst.ops_left
           ));
    end
    if (bid !== burst.id || bresp !== expected) begin
      fail($sformatf("B id %0d resp %0d, expected id %0d resp %0d", bid, bresp, burst.id, expected
           ));
    end
    void'(write_expect.pop_front());
    write_seq_base++;
  endfunction

  function automatic void check_read_beat();
    read_burst_t           burst;
    longint unsigned       address;
    logic            [7:0] lanes;
    int                    tcm;
    read_record_t          record;
    if (read_expect.size() == 0) begin
      fail("R beat without a read burst");
      return;
    end
    burst   = read_expect[0];
    address = beat_address(64'(burst.addr), burst.len, burst.size, burst.burst, burst.beat);
    lanes   = beat_lanes(address, burst.size);
    tcm     = tcm_of(address);
    tally_read_beats++;
    if (rid !== burst.id || rlast !== (burst.beat == burst.len)) begin
      fail(
          $sformatf(
          "R id %0d last %b, expected id %0d last %b", rid, rlast, burst.id, burst.beat == burst.len
          ));
    end
    if (tcm == TCM_NONE) begin
      if (rresp !== RESP_DECERR || rdata !== '0) begin
        fail($sformatf(
             "R beat at %h resp %0d data %h, expected DECERR and zero", address, rresp, rdata));
      end
    end else if (read_records.size() == 0) begin
      fail($sformatf("R beat at %h without a TCM read", address));
    end else begin
      record = read_records.pop_front();
      if (record.dtcm != (tcm == TCM_DTCM) || record.word != word_of(address)) begin
        fail($sformatf(
             "R beat at %h, but the TCM read was %s word %0d",
             address,
             record.dtcm ? "DTCM" : "ITCM",
             record.word
             ));
      end else if (record.double_error) begin
        if (rresp !== RESP_SLVERR) begin
          fail($sformatf("R beat at %h with a double error gave resp %0d", address, rresp));
        end
      end else begin
        if (rresp !== RESP_OKAY) begin
          fail($sformatf("R beat at %h resp %0d, expected OKAY", address, rresp));
        end
        for (int b = 0; b < 8; b++) begin
          if (lanes[b] && rdata[8*b+:8] !== record.data[8*b+:8]) begin
            fail($sformatf(
                 "R beat at %h data %h, expected %h in lanes %b", address, rdata, record.data, lanes
                 ));
            break;
          end
        end
      end
    end
    if (burst.beat == burst.len) begin
      void'(read_expect.pop_front());
    end else begin
      read_expect[0].beat++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Burst generation
  // ---------------------------------------------------------------------------

  function automatic address_t new_address(bit is_write);
    address_t        a;
    int              where = rng.below(100);
    int              bytes;
    int              total;
    longint unsigned page;
    int              offset;
    int              half_pages;
    bit              dtcm;
    bit              half;
    int              kind = rng.below(100);

    a.id   = ID_W'(rng.below(1 << ID_W));
    a.lock = rng.chance(10);
    a.size = rng.chance(40) ? 3'd3 : 3'(rng.below(4));
    bytes  = 1 << a.size;
    if (kind < 50) begin
      a.burst = BURST_INCR;
      if (rng.chance(75)) begin
        a.len = 8'(rng.below(16));
      end else if (rng.chance(70)) begin
        a.len = 8'(rng.range(16, 63));
      end else begin
        a.len = 8'(rng.range(64, 255));
      end
    end else if (kind < 75) begin
      a.burst = BURST_WRAP;
      if (rng.chance(75)) begin
        a.len = 8'((2 << rng.below(4)) - 1);
      end else begin
        // Lengths outside AXI for WRAP, 1 beat included
        do begin
          a.len = rng.chance(80) ? 8'(rng.below(32)) : 8'(rng.range(32, 255));
        end while (wrap_length_legal(int'(a.len)));
      end
    end else begin
      a.burst = BURST_FIXED;
      a.len   = 8'(rng.below(16));
    end
    total = bytes * (int'(a.len) + 1);

    // Page: a TCM half or a place outside the map
    if (where < 10) begin
      case (rng.below(
          7
      ))
        0: page = 64'h0000_0000;
        1: page = 64'h4000_0000 + 64'(rng.below(16)) * 4096;
        2: page = 64'h8001_0000;
        3: page = 64'h8010_8000;
        4: page = 64'h800F_F000;
        5: page = 64'h7FFF_F000;
        default: page = 64'hFFFF_F000;
      endcase
    end else begin
      dtcm       = where >= 55;
      half_pages = dtcm ? 4 : 8;
      half       = dtcm ? dtcm_write_half : itcm_write_half;
      if (!is_write) begin
        half = !half;
      end
      page = (dtcm ? 64'h8010_0000 : 64'h8000_0000) + 64'(int'(half) * half_pages * 4096);
      if (!hot_window) begin
        page += 64'(rng.below(half_pages)) * 4096;
      end
    end

    // Offset inside the page. A WRAP burst of an illegal length must stay
    // in its page like INCR.
    if (a.burst == BURST_INCR || (a.burst == BURST_WRAP && !wrap_length_legal(int'(a.len)))) begin
      offset = rng.below((4096 - total) / bytes + 1) * bytes;
      if (hot_window && offset > 256 && total <= 256) begin
        offset = offset % 256;
      end
      if (rng.chance(30)) begin
        offset += rng.below(bytes);
      end
      if (offset + total > 4096) begin
        offset = ((4096 - total) / bytes) * bytes;
      end
    end else begin
      offset = rng.below(hot_window ? 256 : 4096);
      if (a.burst == BURST_WRAP || rng.chance(70)) begin
        offset = (offset / bytes) * bytes;
      end
      if (a.burst == BURST_WRAP && rng.chance(30)) begin
        offset += rng.below(bytes);
      end
    end
    a.addr = 32'(page + 64'(offset));

    if (a.burst == BURST_WRAP && !wrap_length_legal(int'(a.len))) begin
      tally_wrap_as_incr++;
    end else if (a.burst == BURST_WRAP && offset % bytes != 0) begin
      tally_wrap_unaligned++;
    end

    tally_bursts[a.burst]++;
    tally_sizes[a.size[1:0]]++;
    if (a.len >= 64) begin
      tally_long_bursts++;
    end
    return a;
  endfunction

  function automatic void new_read_burst();
    address_t    a = new_address(1'b0);
    read_burst_t burst;
    burst.id    = a.id;
    burst.addr  = a.addr;
    burst.len   = int'(a.len);
    burst.size  = int'(a.size);
    burst.burst = a.burst;
    burst.beat  = 0;
    if (tcm_of(64'(a.addr)) == TCM_NONE) begin
      tally_decerr_bursts++;
    end
    ar_send.push_back(a);
    read_expect.push_back(burst);
  endfunction

  function automatic void new_write_burst();
    address_t              a = new_address(1'b1);
    write_burst_t          burst;
    write_op_t             op;
    write_beat_t           beat;
    longint unsigned       address;
    logic            [7:0] lanes;
    int                    tcm;
    int                    strobe_kind;

    burst.id       = a.id;
    burst.decerr   = tcm_of(64'(a.addr)) == TCM_NONE;
    burst.dropped  = 1'b0;
    burst.ops_left = 0;
    if (burst.decerr) begin
      tally_decerr_bursts++;
    end
    strobe_kind = rng.below(3);
    for (int n = 0; n <= int'(a.len); n++) begin
      address   = beat_address(64'(a.addr), int'(a.len), int'(a.size), a.burst, n);
      lanes     = beat_lanes(address, int'(a.size));
      beat.data = rng.word64();
      beat.last = n == int'(a.len);
      if (rng.chance(8)) begin
        beat.strb = '0;
      end else if (strobe_kind == 0 || rng.chance(50)) begin
        beat.strb = lanes;
      end else begin
        beat.strb = lanes & 8'(rng.below(256));
      end
      w_send.push_back(beat);

      tcm = tcm_of(address);
      if (tcm != TCM_NONE && beat.strb != '0) begin
        op.dtcm       = tcm == TCM_DTCM;
        op.word       = word_of(address);
        op.data       = beat.data;
        op.strb       = beat.strb;
        op.partial    = beat.strb != 8'hFF;
        op.read_done  = 1'b0;
        op.read_cycle = 0;
        op.burst_seq  = write_seq_next;
        write_ops.push_back(op);
        burst.ops_left++;
        if (op.partial) begin
          tally_write_partial++;
        end else begin
          tally_write_full++;
        end
      end else if (tcm != TCM_NONE) begin
        tally_write_empty++;
      end
    end
    aw_send.push_back(a);
    write_expect.push_back(burst);
    write_seq_next++;
  endfunction

  // ---------------------------------------------------------------------------
  // Episodes
  // ---------------------------------------------------------------------------

  function automatic void new_settings();
    int style = rng.below(6);
    core_busy_percent  = rng.below(70);
    core_write_percent = rng.range(10, 80);
    held_hit_percent   = rng.range(20, 90);
    free_percent       = rng.range(40, 100);
    single_percent     = rng.chance(30) ? 0 : rng.range(1, 8);
    double_percent     = rng.chance(30) ? 0 : rng.range(1, 5);
    valid_percent      = rng.chance(30) ? 100 : rng.range(20, 95);
    ready_percent      = rng.chance(30) ? 100 : rng.range(20, 95);
    slot_kind          = rng.below(3);
    hot_window         = rng.chance(40);
    itcm_write_half    = rng.chance(50);
    dtcm_write_half    = rng.chance(50);
    // The hart hammers the held word and the port gets its slots only
    hammer             = style == 0;
    if (hammer) begin
      core_busy_percent  = 100;
      core_write_percent = 100;
      held_hit_percent   = 100;
      slot_kind          = 1;
      hot_window         = 1'b1;
    end
  endfunction

  task automatic apply_reset(int unsigned low_cycles);
    // Assert between clock edges, the reset is asynchronous
    #(1 + rng.below(CLOCK_PERIOD - 2));
    rst_n     = 1'b0;
    tcm_ready = 1'b0;
    flush_traffic();
    repeat (low_cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // The initializer runs after reset, then the contents are preloaded
  initial begin
    tcm_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && !tcm_ready) begin
        repeat (rng.range(1, 40)) @(posedge clk);
        if (rst_n) begin
          fill_memories();
          tcm_ready <= 1'b1;
        end
      end
    end
  end

  function automatic bit traffic_done();
    return read_expect.size() == 0 && write_expect.size() == 0;
  endfunction

  initial begin
    int unsigned bursts;
    int unsigned waited;
    int unsigned reset_at;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("episodes=%d", episodes)) begin
      episodes = 60;
    end
    rng = new(64'(seed));
    secded_init();
    errors         = 0;
    cycle          = 0;
    write_seq_base = 0;
    write_seq_next = 0;
    strict_wait    = 0;
    slot           = 1'b0;
    hart_itcm      = '0;
    hart_dtcm      = '0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b0;
    rready         = 1'b0;
    fill_memories();
    new_settings();
    flush_traffic();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned episode = 0; episode < episodes; episode++) begin
      new_settings();
      bursts = rng.range(2, 14);
      for (int unsigned i = 0; i < bursts; i++) begin
        if (rng.chance(85)) begin
          new_read_burst();
        end
        if (rng.chance(85)) begin
          new_write_burst();
        end
      end

      // Some episodes end in a reset at a random point
      reset_at = rng.chance(20) ? rng.range(1, 600) : 0;
      waited   = 0;
      while (!traffic_done() && waited < EPISODE_TIMEOUT) begin
        @(posedge clk);
        waited++;
        if (waited == reset_at) begin
          break;
        end
      end
      if (waited == reset_at) begin
        tally_resets++;
        apply_reset(rng.range(1, 5));
      end else if (!traffic_done()) begin
        fail($sformatf(
             "episode %0d did not finish in %0d cycles: %0d reads and %0d writes open",
             episode,
             EPISODE_TIMEOUT,
             read_expect.size(),
             write_expect.size()
             ));
        break;
      end else if (write_ops.size() != 0 || read_records.size() != 0) begin
        fail("TCM accesses left over after the episode");
        flush_traffic();
      end
    end
    repeat (5) @(posedge clk);

    // Every case the test is meant to reach must have been reached
    $display("read beats %0d, write beats full %0d partial %0d empty %0d, DECERR bursts %0d",
             tally_read_beats, tally_write_full, tally_write_partial, tally_write_empty,
             tally_decerr_bursts);
    $display("bursts FIXED %0d INCR %0d WRAP %0d, long %0d, sizes %0d %0d %0d %0d",
             tally_bursts[0], tally_bursts[1], tally_bursts[2], tally_long_bursts, tally_sizes[0],
             tally_sizes[1], tally_sizes[2], tally_sizes[3]);
    $display("held word rewritten %0d, in its return cycle %0d, merges under a hammering hart %0d",
             tally_held_updates, tally_held_update_return, tally_hammer_beats);
    $display("double errors on merge reads %0d, on reads %0d, single errors %0d", tally_rmw_double,
             tally_read_double, tally_single);
    $display("ITCM writes %0d, cycles with both TCMs requested %0d, resets %0d", tally_itcm_writes,
             tally_contests, tally_resets);
    $display("WRAP bursts run as INCR %0d, unaligned WRAP bursts %0d", tally_wrap_as_incr,
             tally_wrap_unaligned);
    if (tally_held_updates == 0 || tally_rmw_double == 0 || tally_read_double == 0
        || tally_single == 0 || tally_itcm_writes == 0 || tally_resets == 0
        || tally_decerr_bursts == 0 || tally_write_partial == 0 || tally_long_bursts == 0
        || tally_hammer_beats == 0 || tally_wrap_as_incr == 0 || tally_wrap_unaligned == 0) begin
      fail("a case the test must reach was not reached");
    end

    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
