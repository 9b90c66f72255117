// DMA master on the AXI4 slave port, checked against its own copy of both TCMs
module ams_tb_dma #(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Cycle numbering of the commit check, for scheduled ITCM writes
    input logic cycle_known_i,
    input int   cycle_i,

    output logic            awvalid_o,
    input  logic            awready_i,
    output logic [ID_W-1:0] awid_o,
    output logic [    31:0] awaddr_o,
    output logic [     7:0] awlen_o,
    output logic [     2:0] awsize_o,
    output logic [     1:0] awburst_o,
    output logic            awlock_o,
    output logic [     3:0] awcache_o,
    output logic [     2:0] awprot_o,
    output logic            wvalid_o,
    input  logic            wready_i,
    output logic [    63:0] wdata_o,
    output logic [     7:0] wstrb_o,
    output logic            wlast_o,
    input  logic            bvalid_i,
    output logic            bready_o,
    input  logic [ID_W-1:0] bid_i,
    input  logic [     1:0] bresp_i,
    output logic            arvalid_o,
    input  logic            arready_i,
    output logic [ID_W-1:0] arid_o,
    output logic [    31:0] araddr_o,
    output logic [     7:0] arlen_o,
    output logic [     2:0] arsize_o,
    output logic [     1:0] arburst_o,
    output logic            arlock_o,
    output logic [     3:0] arcache_o,
    output logic [     2:0] arprot_o,
    input  logic            rvalid_i,
    output logic            rready_o,
    input  logic [ID_W-1:0] rid_i,
    input  logic [    63:0] rdata_i,
    input  logic [     1:0] rresp_i,
    input  logic            rlast_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned PAGE_BYTES = 4096;

  // A handshake that has not come after this many cycles is an error
  localparam int unsigned HANDSHAKE_LIMIT = 20000;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic            lock;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Settings, written by the testbench
  // ---------------------------------------------------------------------------

  int unsigned        dtcm_base;
  int unsigned        dtcm_bytes;
  int unsigned        itcm_base;
  int unsigned        itcm_bytes;
  bit                 decerr_on;
  bit                 itcm_write_ok;
  int unsigned        max_delay;
  int unsigned        ready_percent;
  bit                 traffic_on;
  bit                 itcm_schedule_on;

  // Merge word: single partial beats into a word that the hart stores to,
  // on lanes the hart leaves alone
  bit                 merge_on;
  logic        [31:0] merge_addr;
  logic        [ 7:0] merge_lanes;
  int unsigned        merge_limit;
  int unsigned        merge_count;
  int unsigned        merge_longest;
  bit                 b_always_ready;

  // Pages outside the map. Several would alias the DMA regions if the decode
  // ignored high address bits, and the final memory compare would see that.
  localparam logic [31:0] DECERR_PAGES[10] = '{
      32'h8010_8000,
      32'h8010_C000,
      32'h8030_4000,
      32'h0010_4000,
      32'h8001_0000,
      32'h8002_8000,
      32'h0000_8000,
      32'hC000_8000,
      32'h4000_0000,
      32'hFFFF_F000
  };

  // ---------------------------------------------------------------------------
  // Reference of both TCMs, one entry a TCM word (byte address / 8). A word
  // that is not present holds zero, as the initializer leaves it.
  // ---------------------------------------------------------------------------

  // Values a word held before a write burst changed it, with the time of
  // the change, for reads that overlap the write (+dma_overlap)
  typedef struct {
    logic [63:0] data;
    bit          bad;
    time         replaced;
  } version_t;

  logic        [63:0] ref_data       [int unsigned];
  bit                 ref_bad        [int unsigned];
  bit                 ref_skip       [int unsigned];
  version_t           ref_old        [int unsigned] [$];
  bit                 overlap_on;
  int unsigned        overlap_reads;
  burst_t             open_write;
  logic        [63:0] open_write_data[$];
  logic        [ 7:0] open_write_strb[$];

  int unsigned        error_count;
  int unsigned        write_bursts;
  int unsigned        read_bursts;
  int unsigned        write_beats;
  int unsigned        read_beats;
  int unsigned        okay_count;
  int unsigned        slverr_count;
  int unsigned        decerr_count;
  int unsigned        kind_count     [4]            [8];
  int unsigned        locked_count;

  function automatic void fail(string text);
    error_count++;
    $error("ams_tb_dma: %s", text);
  endfunction

  function automatic bit in_tcm(logic [31:0] addr);
    return ams_pkg::in_itcm(addr) || ams_pkg::in_dtcm(addr);
  endfunction

  function automatic void ref_clear();
    ref_data.delete();
    ref_bad.delete();
    ref_skip.delete();
    ref_old.delete();
  endfunction

  function automatic void remember(logic [31:0] addr);
    version_t old;

    if (!overlap_on) return;
    old.data = ref_word(addr);
    old.bad = is_bad(addr);
    old.replaced = $time;
    ref_old[addr>>3].push_back(old);
  endfunction

  function automatic bit version_matches(version_t version, logic [1:0] resp, logic [63:0] data);
    if (version.bad) return resp === RESP_SLVERR && data === '0;
    return resp === RESP_OKAY && data === version.data;
  endfunction


  function automatic logic [63:0] ref_word(logic [31:0] addr);
    if (ref_data.exists(addr >> 3)) return ref_data[addr>>3];
    return '0;
  endfunction

  function automatic void ref_set_word(logic [31:0] addr, logic [63:0] data);
    ref_data[addr>>3] = data;
  endfunction

  // A committed store of the hart: lanes of the aligned 32-bit word
  function automatic void ref_store(logic [31:0] addr, logic [3:0] strb, logic [31:0] data);
    logic [63:0] word;
    int unsigned half;

    if (!in_tcm(addr)) return;
    word = ref_word(addr);
    half = addr[2] ? 4 : 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) word[8*(half+lane)+:8] = data[8*lane+:8];
    end
    ref_set_word(addr, word);
  endfunction

  // Words with an injected error: bad ones answer SLVERR until fully
  // written, and both kinds stay out of the final compare
  function automatic void mark_bad(logic [31:0] addr);
    ref_bad[addr>>3]  = 1'b1;
    ref_skip[addr>>3] = 1'b1;
  endfunction

  function automatic void mark_skip(logic [31:0] addr);
    ref_skip[addr>>3] = 1'b1;
  endfunction

  function automatic bit is_bad(logic [31:0] addr);
    return ref_bad.exists(addr >> 3);
  endfunction

  function automatic bit is_skipped(logic [31:0] addr);
    return ref_skip.exists(addr >> 3);
  endfunction

  // A random word address in the DMA regions, for fault injection
  function automatic logic [31:0] random_region_word(bit itcm);
    if (itcm && itcm_bytes > 0) return itcm_base + 8 * $urandom_range(itcm_bytes / 8 - 1);
    return dtcm_base + 8 * $urandom_range(dtcm_bytes / 8 - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Burst arithmetic
  // ---------------------------------------------------------------------------

  // Outside the protocol, a size above 8 bytes runs as 8 bytes and the
  // reserved burst type as INCR
  function automatic int unsigned beat_bytes(burst_t b);
    return (b.size > 3'd3) ? 8 : 1 << b.size;
  endfunction

  function automatic logic [31:0] beat_address(burst_t b, int unsigned beat);
    int unsigned bytes;
    int unsigned span;

    bytes = beat_bytes(b);
    case (b.burst)
      BURST_FIXED: return b.addr;
      BURST_WRAP: begin
        span = bytes * (int'(b.len) + 1);
        return (b.addr & ~(span - 1)) + ((b.addr + beat * bytes) & (span - 1));
      end
      default: return (beat == 0) ? b.addr : (b.addr & ~(bytes - 1)) + beat * bytes;
    endcase
  endfunction

  // Byte lanes a beat may use: from its address to the end of its transfer
  function automatic logic [7:0] beat_lanes(burst_t b, int unsigned beat);
    logic [31:0] addr;
    int unsigned first;
    int unsigned last;
    logic [7:0] lanes;

    addr  = beat_address(b, beat);
    first = 32'(addr[2:0]);
    last  = ((addr & ~(beat_bytes(b) - 1)) + beat_bytes(b) - 1) & 7;
    lanes = '0;
    for (int lane = first; lane <= last; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // First and last TCM word a burst touches
  function automatic void burst_words(burst_t b, output int unsigned first,
                                      output int unsigned last);
    int unsigned bytes;
    int unsigned span;
    logic [31:0] low;
    logic [31:0] high;

    bytes = beat_bytes(b);
    span  = bytes * (int'(b.len) + 1);
    case (b.burst)
      BURST_FIXED: begin
        low  = b.addr;
        high = (b.addr & ~(bytes - 1)) + bytes - 1;
      end
      BURST_WRAP: begin
        low  = b.addr & ~(span - 1);
        high = low + span - 1;
      end
      default: begin
        low  = b.addr;
        high = (b.addr & ~(bytes - 1)) + span - 1;
      end
    endcase
    first = low >> 3;
    last  = high >> 3;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus signals. Outputs change 1 ns after a rising edge and are held low in
  // reset. A reset bumps the epoch, which ends every burst in progress.
  // ---------------------------------------------------------------------------

  logic        awvalid_q;
  logic        wvalid_q;
  logic        bready_q;
  logic        arvalid_q;
  logic        rready_q;
  int unsigned epoch;
  bit          write_busy;
  bit          read_busy;
  bit          write_expect;
  bit          read_expect;
  bit          write_open;
  bit          read_open;
  int unsigned write_first;
  int unsigned write_last;
  int unsigned read_first;
  int unsigned read_last;

  assign awvalid_o = awvalid_q && rst_ni;
  assign wvalid_o  = wvalid_q && rst_ni;
  assign bready_o  = bready_q;
  assign arvalid_o = arvalid_q && rst_ni;
  assign rready_o  = rready_q;
  assign awcache_o = 4'b0011;
  assign awprot_o  = 3'b000;
  assign arcache_o = 4'b0011;
  assign arprot_o  = 3'b000;

  initial begin
    awvalid_q = 1'b0;
    wvalid_q = 1'b0;
    bready_q = 1'b0;
    arvalid_q = 1'b0;
    rready_q = 1'b0;
    awid_o = '0;
    awaddr_o = '0;
    awlen_o = '0;
    awsize_o = '0;
    awburst_o = BURST_INCR;
    awlock_o = 1'b0;
    wdata_o = '0;
    wstrb_o = '0;
    wlast_o = 1'b0;
    arid_o = '0;
    araddr_o = '0;
    arlen_o = '0;
    arsize_o = '0;
    arburst_o = BURST_INCR;
    arlock_o = 1'b0;
    epoch = 0;
    write_busy = 1'b0;
    read_busy = 1'b0;
    write_expect = 1'b0;
    read_expect = 1'b0;
    write_open = 1'b0;
    read_open = 1'b0;
    error_count = 0;
    write_bursts = 0;
    read_bursts = 0;
    write_beats = 0;
    read_beats = 0;
    okay_count = 0;
    slverr_count = 0;
    decerr_count = 0;
    dtcm_base = 32'h8010_4000;
    dtcm_bytes = 32'h2000;
    itcm_base = 32'h8000_8000;
    itcm_bytes = 32'h8000;
    decerr_on = 1'b0;
    itcm_write_ok = 1'b0;
    max_delay = 0;
    ready_percent = 70;
    traffic_on = 1'b0;
    void'($value$plusargs("dma_delay=%d", max_delay));
    void'($value$plusargs("dma_ready=%d", ready_percent));
    void'($value$plusargs("dma_dtcm_base=%h", dtcm_base));
    void'($value$plusargs("dma_dtcm_bytes=%h", dtcm_bytes));
    void'($value$plusargs("dma_itcm_base=%h", itcm_base));
    void'($value$plusargs("dma_itcm_bytes=%h", itcm_bytes));
    decerr_on = $test$plusargs("dma_decerr");
    overlap_on = $test$plusargs("dma_overlap");
    overlap_reads = 0;
    merge_on = $value$plusargs("dma_merge=%h", merge_addr);
    merge_lanes = 8'hF0;
    void'($value$plusargs("dma_merge_lanes=%h", merge_lanes));
    merge_limit = 4 * 16 + 6;
    merge_count = 0;
    merge_longest = 0;
    b_always_ready = 1'b0;
  end

  // The initializer overwrites every word after a system reset
  always @(negedge rst_ni) begin
    if (write_busy || read_busy) begin
      $display("ams_tb_dma: rst_ni asserted at %0t, write burst %s, read burst %s", $time,
               write_busy ? "open" : "none", read_busy ? "open" : "none");
    end
    epoch++;
    awvalid_q = 1'b0;
    wvalid_q = 1'b0;
    bready_q = 1'b0;
    arvalid_q = 1'b0;
    rready_q = 1'b0;
    write_expect = 1'b0;
    read_expect = 1'b0;
    write_open = 1'b0;
    read_open = 1'b0;
    traffic_on = 1'b0;
    itcm_write_ok = 1'b0;
    ref_clear();
  end

  task automatic random_wait(int unsigned limit);
    if (limit > 0) repeat ($urandom_range(limit, 0)) @(posedge clk_i);
    #1;
  endtask

  function automatic bit random_ready();
    return $urandom_range(99) < ready_percent;
  endfunction

  // A read beat that overlaps a write may show the word before the write
  // burst or after any of its beats, and the order between the channels is
  // free. Values replaced before the read burst began do not count.
  function automatic bit other_version_matches(logic [31:0] addr, logic [1:0] resp,
                                               logic [63:0] data, time since);
    version_t        version;
    version_t        older     [$];
    logic     [31:0] beat_addr;

    if (!overlap_on || !in_tcm(addr)) return 1'b0;
    if (ref_old.exists(addr >> 3)) begin
      older = ref_old[addr>>3];
      foreach (older[i]) begin
        if (older[i].replaced >= since && version_matches(older[i], resp, data)) return 1'b1;
      end
    end
    if (write_open) begin
      version.data = ref_word(addr);
      version.bad  = is_bad(addr);
      for (int beat = 0; beat <= int'(open_write.len); beat++) begin
        beat_addr = beat_address(open_write, beat);
        if ((beat_addr >> 3) != (addr >> 3) || open_write_strb[beat] == 8'h00) continue;
        if (open_write_strb[beat] == 8'hFF) begin
          version.data = open_write_data[beat];
          version.bad  = 1'b0;
        end else if (!version.bad) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (open_write_strb[beat][lane])
              version.data[8*lane+:8] = open_write_data[beat][8*lane+:8];
          end
        end
        if (version_matches(version, resp, data)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One write burst: address and data side by side, then the response. The
  // reference takes the beats when the response comes. Returns the response,
  // or 2'bxx when a reset cut the burst.
  // ---------------------------------------------------------------------------

  task automatic write_burst(input burst_t b, input logic [63:0] data[$], input logic [7:0] strb[$],
                             input int unsigned delay, input bit at_once, output logic [1:0] resp);
    int unsigned        my_epoch;
    bit                 data_done;
    bit                 response_seen;
    bit                 timed_out;
    logic        [ 1:0] expected;
    logic        [63:0] word;
    logic        [31:0] addr;

    my_epoch = epoch;
    resp = 2'bxx;
    data_done = 1'b0;
    timed_out = 1'b0;
    write_busy = 1'b1;
    write_expect = 1'b1;
    burst_words(b, write_first, write_last);
    open_write = b;
    open_write_data = data;
    open_write_strb = strb;
    write_open = 1'b1;

    fork
      begin
        int unsigned wait_cycles;

        random_wait(delay);
        if (epoch == my_epoch) begin
          awid_o = b.id;
          awaddr_o = b.addr;
          awlen_o = b.len;
          awsize_o = b.size;
          awburst_o = b.burst;
          awlock_o = b.lock;
          awvalid_q = 1'b1;
          wait_cycles = 0;
          do begin
            @(posedge clk_i);
            wait_cycles++;
          end while (epoch == my_epoch && !awready_i && wait_cycles < HANDSHAKE_LIMIT);
          if (epoch == my_epoch && !awready_i) begin
            timed_out = 1'b1;
            fail($sformatf("no awready for the write burst at %08h", b.addr));
          end else if (epoch == my_epoch && at_once && wait_cycles != 1) begin
            fail($sformatf(
                 "write burst at %08h accepted %0d cycles after awvalid, expected 1",
                 b.addr,
                 wait_cycles
                 ));
          end
          #1 awvalid_q = 1'b0;
        end
      end
      begin
        int unsigned wait_cycles;

        for (int beat = 0; beat <= int'(b.len); beat++) begin
          random_wait(delay);
          if (epoch != my_epoch || timed_out) break;
          wdata_o = data[beat];
          wstrb_o = strb[beat];
          wlast_o = (beat == int'(b.len));
          wvalid_q = 1'b1;
          wait_cycles = 0;
          do begin
            @(posedge clk_i);
            wait_cycles++;
          end while (epoch == my_epoch && !wready_i && wait_cycles < HANDSHAKE_LIMIT);
          if (epoch == my_epoch && !wready_i) begin
            timed_out = 1'b1;
            fail($sformatf("no wready for beat %0d of the write burst at %08h", beat, b.addr));
          end
          #1 wvalid_q = 1'b0;
          write_beats++;
        end
        data_done = 1'b1;
      end
    join

    // Response, with a random bready
    response_seen = 1'b0;
    if (epoch == my_epoch && !timed_out) begin
      int unsigned wait_cycles;

      wait_cycles = 0;
      do begin
        bready_q = b_always_ready || random_ready();
        @(posedge clk_i);
        wait_cycles++;
        if (epoch == my_epoch && bvalid_i && bready_q) begin
          response_seen = 1'b1;
          resp = bresp_i;
          if (bid_i !== b.id) fail($sformatf("bid %0h for the write burst %0h", bid_i, b.id));
        end
        #1;
      end while (epoch == my_epoch && !response_seen && wait_cycles < HANDSHAKE_LIMIT);
      bready_q = 1'b0;
      if (epoch == my_epoch && !response_seen) begin
        fail($sformatf("no write response for the burst at %08h", b.addr));
      end
    end

    // Reference: beats in order, worst response of the burst
    if (response_seen) begin
      expected = RESP_OKAY;
      for (int beat = 0; beat <= int'(b.len); beat++) begin
        addr = beat_address(b, beat);
        if (!in_tcm(addr)) begin
          expected = RESP_DECERR;
        end else if (strb[beat] == 8'hFF) begin
          remember(addr);
          ref_set_word(addr, data[beat]);
          ref_bad.delete(addr >> 3);
          ref_skip.delete(addr >> 3);
        end else if (strb[beat] != 8'h00) begin
          if (is_bad(addr)) begin
            if (expected != RESP_DECERR) expected = RESP_SLVERR;
          end else begin
            remember(addr);
            word = ref_word(addr);
            for (int lane = 0; lane < 8; lane++) begin
              if (strb[beat][lane]) word[8*lane+:8] = data[beat][8*lane+:8];
            end
            ref_set_word(addr, word);
          end
        end
      end
      if (resp !== expected) begin
        fail($sformatf(
             "write burst at %08h len %0d size %0d burst %0d: bresp expected %0d seen %0d",
             b.addr,
             b.len,
             b.size,
             b.burst,
             expected,
             resp
             ));
      end
      case (resp)
        RESP_OKAY:   okay_count++;
        RESP_SLVERR: slverr_count++;
        RESP_DECERR: decerr_count++;
        default:     ;
      endcase
      write_bursts++;
      count_kind(b);
    end

    if (epoch == my_epoch) begin
      write_expect = 1'b0;
      write_open   = 1'b0;
    end
    write_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // One read burst: every beat against the reference
  // ---------------------------------------------------------------------------

  task automatic read_burst(input burst_t b, input int unsigned delay, input bit at_once);
    int unsigned        my_epoch;
    int unsigned        wait_cycles;
    logic        [31:0] addr;
    logic        [63:0] expected_data;
    logic        [ 1:0] expected_resp;
    bit                 got;
    bit                 timed_out;
    time                since;

    my_epoch = epoch;
    timed_out = 1'b0;
    read_busy = 1'b1;
    read_expect = 1'b1;
    burst_words(b, read_first, read_last);
    read_open = 1'b1;

    random_wait(delay);
    if (epoch == my_epoch) begin
      since = $time;
      arid_o = b.id;
      araddr_o = b.addr;
      arlen_o = b.len;
      arsize_o = b.size;
      arburst_o = b.burst;
      arlock_o = b.lock;
      arvalid_q = 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge clk_i);
        wait_cycles++;
      end while (epoch == my_epoch && !arready_i && wait_cycles < HANDSHAKE_LIMIT);
      if (epoch == my_epoch && !arready_i) begin
        fail($sformatf("no arready for the read burst at %08h", b.addr));
        timed_out = 1'b1;
      end else if (epoch == my_epoch && at_once && wait_cycles != 1) begin
        fail($sformatf(
             "read burst at %08h accepted %0d cycles after arvalid, expected 1", b.addr, wait_cycles
             ));
      end
      #1 arvalid_q = 1'b0;
    end

    for (int beat = 0; beat <= int'(b.len) && epoch == my_epoch && !timed_out; beat++) begin
      got = 1'b0;
      wait_cycles = 0;
      do begin
        rready_q = random_ready();
        @(posedge clk_i);
        wait_cycles++;
        if (epoch == my_epoch && rvalid_i && rready_q) begin
          got  = 1'b1;
          addr = beat_address(b, beat);
          if (!in_tcm(addr)) begin
            expected_resp = RESP_DECERR;
            expected_data = '0;
          end else if (is_bad(addr)) begin
            expected_resp = RESP_SLVERR;
            expected_data = '0;
          end else begin
            expected_resp = RESP_OKAY;
            expected_data = ref_word(addr);
          end
          if (rid_i !== b.id) fail($sformatf("rid %0h for the read burst %0h", rid_i, b.id));
          if ((rresp_i !== expected_resp || rdata_i !== expected_data) && other_version_matches(
                  addr, rresp_i, rdata_i, since
              )) begin
            overlap_reads++;
            expected_resp = rresp_i;
            expected_data = rdata_i;
          end
          if (rresp_i !== expected_resp) begin
            fail($sformatf(
                 "read beat %0d at %08h: rresp expected %0d seen %0d",
                 beat,
                 addr,
                 expected_resp,
                 rresp_i
                 ));
          end
          if (rdata_i !== expected_data) begin
            fail($sformatf(
                 "read beat %0d at %08h: rdata expected %016h seen %016h",
                 beat,
                 addr,
                 expected_data,
                 rdata_i
                 ));
          end
          if (rlast_i !== (beat == int'(b.len))) begin
            fail($sformatf("read beat %0d of %0d at %08h: rlast %0b", beat, b.len + 1, addr, rlast_i
                 ));
          end
          case (rresp_i)
            RESP_OKAY:   okay_count++;
            RESP_SLVERR: slverr_count++;
            RESP_DECERR: decerr_count++;
            default:     ;
          endcase
          read_beats++;
        end
        #1;
      end while (epoch == my_epoch && !got && wait_cycles < HANDSHAKE_LIMIT);
      if (epoch == my_epoch && !got) begin
        fail($sformatf("no read beat %0d for the burst at %08h", beat, b.addr));
        break;
      end
    end
    rready_q = 1'b0;
    if (epoch == my_epoch) begin
      read_bursts++;
      count_kind(b);
      read_expect = 1'b0;
      read_open   = 1'b0;
    end
    read_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Random bursts
  // ---------------------------------------------------------------------------

  function automatic burst_t random_burst(bit write);
    burst_t             b;
    int unsigned        base;
    int unsigned        bytes;
    int unsigned        size_bytes;
    int unsigned        beats;
    int unsigned        span;
    int unsigned        choice;
    logic        [31:0] aligned;
    logic        [31:0] limit;

    choice = $urandom_range(99);
    if (decerr_on && choice < 12) begin
      base  = DECERR_PAGES[$urandom_range(9)];
      bytes = PAGE_BYTES;
    end else if (itcm_bytes > 0 && (!write || itcm_write_ok) && choice < 50) begin
      base  = itcm_base;
      bytes = itcm_bytes;
    end else begin
      base  = dtcm_base;
      bytes = dtcm_bytes;
    end

    b.id = ID_W'($urandom);
    b.lock = ($urandom_range(15) == 0);
    b.size = 3'($urandom_range(3));
    size_bytes = 1 << b.size;
    choice = $urandom_range(9);
    if (choice < 2) b.burst = BURST_FIXED;
    else if (choice < 5) b.burst = BURST_WRAP;
    else b.burst = BURST_INCR;

    case (b.burst)
      BURST_WRAP: begin
        beats = 2 << $urandom_range(3);
        span = beats * size_bytes;
        b.addr = base + span * $urandom_range(bytes / span - 1) +
            size_bytes * $urandom_range(beats - 1);
      end
      BURST_FIXED: begin
        beats  = $urandom_range(16, 1);
        b.addr = base + size_bytes * $urandom_range(bytes / size_bytes - 1);
      end
      default: begin
        beats  = ($urandom_range(3) == 0) ? $urandom_range(256, 1) : $urandom_range(16, 1);
        b.addr = base + $urandom_range(bytes - 1);
        if ($urandom_range(1) == 0) b.addr &= ~(size_bytes - 1);
        aligned = b.addr & ~(size_bytes - 1);
        limit   = (b.addr & ~(PAGE_BYTES - 1)) + PAGE_BYTES;
        if (limit > base + bytes) limit = base + bytes;
        if (aligned + beats * size_bytes > limit) beats = (limit - aligned) / size_bytes;
      end
    endcase
    b.len = 8'(beats - 1);
    if (b.burst != BURST_WRAP && b.size == 3'd3 && $urandom_range(29) == 0) begin
      b.size = 3'($urandom_range(7, 4));
    end
    if (b.burst == BURST_INCR && $urandom_range(29) == 0) b.burst = 2'b11;
    return b;
  endfunction

  // Strobes: mostly every lane of the beat, else a random part of them
  function automatic void random_beats(burst_t b, output logic [63:0] data[$],
                                       output logic [7:0] strb[$]);
    logic [7:0] lanes;

    data.delete();
    strb.delete();
    for (int beat = 0; beat <= int'(b.len); beat++) begin
      lanes = beat_lanes(b, beat);
      data.push_back({$urandom, $urandom});
      case ($urandom_range(
          9
      ))
        0, 1, 2: strb.push_back(lanes & 8'($urandom));
        3:       strb.push_back(8'h00);
        default: strb.push_back(lanes);
      endcase
    end
  endfunction

  function automatic bit overlaps(int unsigned first, int unsigned last, bit open,
                                  int unsigned other_first, int unsigned other_last);
    return open && !(last < other_first || first > other_last);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic: each channel keeps one burst open at a time. A burst never
  // touches a word that the other channel's open burst touches, because the
  // order between the channels is free.
  // ---------------------------------------------------------------------------

  int unsigned write_quota;
  int unsigned read_quota;
  bit          write_kick;
  bit          read_kick;
  bit          write_kick_at_once;
  bit          read_kick_at_once;

  initial begin
    write_quota = 0;
    write_kick = 1'b0;
    write_kick_at_once = 1'b0;
    forever begin
      burst_t             b;
      logic        [63:0] data  [$];
      logic        [ 7:0] strb  [$];
      logic        [ 1:0] resp;
      int unsigned        first;
      int unsigned        last;
      bit                 kick;

      // A schedule of ITCM writes needs the write channel free at its cycles,
      // so random traffic then keeps to the read channel
      @(posedge clk_i);
      if (!rst_ni || !(traffic_on || write_quota > 0) || itcm_schedule_on) continue;
      if (merge_on && traffic_on && write_quota == 0 && $urandom_range(4) != 0) begin
        merge_write();
        continue;
      end
      b = random_burst(1'b1);
      burst_words(b, first, last);
      if (!overlap_on && overlaps(first, last, read_open, read_first, read_last)) continue;
      random_beats(b, data, strb);
      kick = write_kick;
      write_kick = 1'b0;
      if (write_quota > 0) write_quota--;
      write_burst(b, data, strb, kick ? 0 : max_delay, kick && write_kick_at_once, resp);
      write_kick_at_once = 1'b0;
    end
  end

  initial begin
    read_quota = 0;
    read_kick = 1'b0;
    read_kick_at_once = 1'b0;
    forever begin
      burst_t      b;
      int unsigned first;
      int unsigned last;
      bit          kick;

      @(posedge clk_i);
      if (!rst_ni || !(traffic_on || read_quota > 0)) continue;
      b = random_burst(1'b0);
      if (overlap_on && write_open && $urandom_range(1) == 0) begin
        b = open_write;
        b.id = ID_W'($urandom);
      end
      burst_words(b, first, last);
      if (!overlap_on && overlaps(first, last, write_open, write_first, write_last)) continue;
      kick = read_kick;
      read_kick = 1'b0;
      if (read_quota > 0) read_quota--;
      read_burst(b, kick ? 0 : max_delay, kick && read_kick_at_once);
      read_kick_at_once = 1'b0;
    end
  end

  // One burst on each channel as soon as it is free, with no delay. With
  // at_once, a channel that is free now must have its burst taken at the
  // first edge, because the slave port is idle and ready.
  function automatic void kick(bit at_once);
    write_quota++;
    read_quota++;
    write_kick = 1'b1;
    read_kick = 1'b1;
    write_kick_at_once = at_once && !write_busy;
    read_kick_at_once = at_once && !read_busy;
    $display("ams_tb_dma: new bursts at %0t, write channel %s, read channel %s", $time,
             write_busy ? "busy" : "free", read_busy ? "busy" : "free");
  endfunction

  // Stop new bursts and wait for the open ones
  task automatic drain();
    traffic_on  = 1'b0;
    write_quota = 0;
    read_quota  = 0;
    #1;
    wait (!write_busy && !read_busy);
  endtask

  // ---------------------------------------------------------------------------
  // Directed work for the testbench
  // ---------------------------------------------------------------------------

  // Image load: INCR bursts of whole words, split at gaps and 4 KiB pages
  task automatic load_words(input logic [31:0] addr[$], input logic [63:0] words[$]);
    int unsigned        start;
    int unsigned        count;
    burst_t             b;
    logic        [63:0] data  [$];
    logic        [ 7:0] strb  [$];
    logic        [ 1:0] resp;

    start = 0;
    while (start < addr.size()) begin
      count = 1;
      while (start + count < addr.size() && count < 256 &&
             addr[start+count] == addr[start] + 8 * count &&
             (addr[start+count] & ~(PAGE_BYTES - 1)) == (addr[start] & ~(PAGE_BYTES - 1))) begin
        count++;
      end
      if (count > 1) count = $urandom_range(count, 1);
      b.id = ID_W'($urandom);
      b.lock = 1'b0;
      b.addr = addr[start];
      b.len = 8'(count - 1);
      b.size = 3'd3;
      b.burst = BURST_INCR;
      data.delete();
      strb.delete();
      for (int n = 0; n < count; n++) begin
        data.push_back(words[start+n]);
        strb.push_back(8'hFF);
      end
      write_burst(b, data, strb, max_delay, 1'b0, resp);
      if (resp !== RESP_OKAY) begin
        fail($sformatf("image burst at %08h answered %0d, the load stops", b.addr, resp));
        break;
      end
      start += count;
    end
  endtask

  // Read back a range of words and check them
  task automatic read_range(logic [31:0] addr, int unsigned words);
    burst_t      b;
    int unsigned count;

    while (words > 0) begin
      count = 256;
      if (count > words) count = words;
      if (count > (PAGE_BYTES - (addr & (PAGE_BYTES - 1))) / 8)
        count = (PAGE_BYTES - (addr & (PAGE_BYTES - 1))) / 8;
      b.id = ID_W'($urandom);
      b.lock = 1'b0;
      b.addr = addr & ~32'h7;
      b.len = 8'(count - 1);
      b.size = 3'd3;
      b.burst = BURST_INCR;
      read_burst(b, max_delay, 1'b0);
      addr = b.addr + 8 * count;
      words -= count;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port rules: no response without a burst, nothing accepted during reset
  // or before the initializer has had its cycles
  // ---------------------------------------------------------------------------

  // Edges counted from the first one that sees rst_ni high: the synchronized
  // reset is released at edge 2, so the initializer's own edge 1 is edge 3
  // and its done flag rises at edge 4098. The slave port is ready in the
  // cycle that starts there, so an address offered early is taken at edge
  // 4099.
  localparam int unsigned READY_EDGE = 2 + ams_pkg::TCM_INIT_CYCLES + 1;

  int unsigned cycles_out_of_reset;
  int          first_ready_cycle;
  bit          reset_seen;

  initial begin
    cycles_out_of_reset = 0;
    first_ready_cycle   = -1;
    reset_seen          = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_out_of_reset = 0;
      first_ready_cycle   = -1;
    end else begin
      cycles_out_of_reset++;
      if ((awready_i === 1'b1 || arready_i === 1'b1) && first_ready_cycle < 0) begin
        first_ready_cycle = cycles_out_of_reset;
        $display("ams_tb_dma: the slave port is ready %0d cycles after the rst_ni release",
                 cycles_out_of_reset);
      end
    end
    if (reset_seen && (!rst_ni || cycles_out_of_reset < READY_EDGE)) begin
      if (awready_i === 1'b1 || wready_i === 1'b1 || arready_i === 1'b1) begin
        fail($sformatf("a ready is high at edge %0d after rst_ni", cycles_out_of_reset));
      end
    end
    if (rst_ni && cycles_out_of_reset == READY_EDGE) begin
      if (awready_i !== 1'b1 || arready_i !== 1'b1) begin
        fail($sformatf(
             "awready %0b arready %0b at edge %0d after rst_ni, expected 1",
             awready_i,
             arready_i,
             READY_EDGE
             ));
      end
    end
    // The design's flops hold random values until the first edge in reset
    if (reset_seen && bvalid_i !== 1'b0 && !(rst_ni && write_expect)) begin
      fail("bvalid without an open write burst");
    end
    if (reset_seen && rvalid_i !== 1'b0 && !(rst_ni && read_expect)) begin
      fail("rvalid without an open read burst");
    end
    if (!rst_ni) reset_seen = 1'b1;
  end

  // Master side: a valid is held until its handshake, payload stable
  property valid_held(logic valid, logic ready);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid;
  endproperty

  assert property (valid_held(awvalid_o, awready_i))
  else fail("awvalid dropped before awready");
  assert property (valid_held(wvalid_o, wready_i))
  else fail("wvalid dropped before wready");
  assert property (valid_held(arvalid_o, arready_i))
  else fail("arvalid dropped before arready");

  // Slave side: a response is held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_o |=> bvalid_i &&
                   $stable(
      {bid_i, bresp_i}
  ))
  else fail("write response changed before bready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_o |=> rvalid_i &&
                   $stable(
      {rid_i, rdata_i, rresp_i, rlast_i}
  ))
  else fail("read beat changed before rready");

  // A partial beat needs at most two slots, and a read channel that wants the
  // same TCM takes every other one, so in slot mode its response comes
  // within four slot periods and a few cycles of handshakes
  task automatic merge_write();
    burst_t             b;
    logic        [63:0] data     [$];
    logic        [ 7:0] strb     [$];
    logic        [ 1:0] resp;
    int unsigned        start;
    int unsigned        my_epoch;

    b.id = ID_W'($urandom);
    b.lock = 1'b0;
    b.addr = merge_addr & ~32'h7;
    b.len = 8'd0;
    b.size = 3'd3;
    b.burst = BURST_INCR;
    data.push_back({$urandom, $urandom});
    strb.push_back(merge_lanes & (8'($urandom) | 8'h01 << $urandom_range(7)));
    if (strb[0] == 8'h00) strb[0] = merge_lanes;
    start = cycles_out_of_reset;
    my_epoch = epoch;
    b_always_ready = 1'b1;
    write_burst(b, data, strb, 0, 1'b0, resp);
    b_always_ready = 1'b0;
    if (epoch == my_epoch && resp === RESP_OKAY) begin
      merge_count++;
      if (cycles_out_of_reset - start > merge_longest) merge_longest = cycles_out_of_reset - start;
      if (cycles_out_of_reset - start > merge_limit) begin
        fail($sformatf(
             "merge beat at %08h strobes %02h took %0d cycles, limit %0d",
             b.addr,
             strb[0],
             cycles_out_of_reset - start,
             merge_limit
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scheduled ITCM writes while the hart runs: +dma_itcm_write=CYCLE:DST:SRC:WORDS
  // copies WORDS words of the image at SRC to DST in one burst offered in
  // CYCLE, with a fifth field STRB for the strobes of every beat (FF when
  // left out). The idle port takes AW at the end of CYCLE and the first beat
  // a cycle later, so the model gets CYCLE + 2 as the cycle the write waits
  // from. The write channel must be free then.
  // ---------------------------------------------------------------------------

  import "DPI-C" function int ams_model_image_word(
    input  int unsigned addr,
    output int unsigned word
  );
  import "DPI-C" function void ams_model_slave_write_partial(
    input int unsigned due,
    input int unsigned addr,
    input int unsigned low,
    input int unsigned high,
    input int          strb,
    input int          after_previous
  );
  import "DPI-C" function int ams_model_slave_write_slot(input int index);

  localparam int unsigned ITCM_WRITE_PENDING = 2;
  localparam int unsigned ITCM_WRITE_FIRST_CYCLE = 8;

  typedef struct {
    int unsigned        cycle;
    logic        [31:0] dst;
    logic        [31:0] src;
    int unsigned        words;
    logic        [7:0]  strb;
    int                 response;
    bit                 dtcm;
  } itcm_write_t;

  itcm_write_t itcm_writes[$];
  int unsigned itcm_write_next;

  // Only to show that the commit check sees the slot: the model is told
  // that each write is pending this many cycles later than it is
  int unsigned itcm_write_model_delay;

  // +dma_dtcm_write takes the same items for DTCM, where the hart never
  // waits for the slave, so the model is not told of them. A program must
  // not load the bytes they write.
  function automatic void parse_writes(string text, bit dtcm);
    int start;

    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          itcm_write_t item;
          string       word;
          int          fields;
          int          colons;
          bit          in_range;

          word = text.substr(start, i - 1);

          // Simulators differ in what $sscanf returns when the input ends
          // before the format, so the strobe form is picked by its colons
          colons = 0;
          for (int c = 0; c < word.len(); c++) begin
            colons += int'(word[c] == ":");
          end
          item.strb = 8'hFF;
          if (colons == 3) begin
            fields = $sscanf(word, "%d:%h:%h:%d", item.cycle, item.dst, item.src, item.words);
          end else begin
            fields = $sscanf(word, "%d:%h:%h:%d:%h", item.cycle, item.dst, item.src, item.words,
                             item.strb);
          end
          in_range = dtcm ? ams_pkg::in_dtcm(item.dst) && ams_pkg::in_dtcm(item.dst + 8 * item.words - 1)
                        : ams_pkg::in_itcm(item.dst) && ams_pkg::in_itcm(item.dst + 8 * item.words - 1);
          if (fields != colons + 1 || colons < 3 || colons > 4 ||
              item.strb == 8'h00 || item.words == 0 || item.words > 256 ||
              item.dst[2:0] != 3'd0 || item.src[2:0] != 3'd0 || !in_range ||
              item.dst / PAGE_BYTES != (item.dst + 8 * item.words - 1) / PAGE_BYTES) begin
            $fatal(1, "ams_tb_dma: bad +dma_%s_write item '%s'", dtcm ? "dtcm" : "itcm", word);
          end
          if (item.cycle < ITCM_WRITE_FIRST_CYCLE) begin
            $fatal(1, "ams_tb_dma: +dma_%s_write item '%s' lies before cycle %0d",
                   dtcm ? "dtcm" : "itcm", word, ITCM_WRITE_FIRST_CYCLE);
          end
          item.response = -1;
          item.dtcm = dtcm;
          itcm_writes.push_back(item);
        end
        start = i + 1;
      end
    end
  endfunction

  initial begin
    string text;

    itcm_write_next = 0;
    itcm_write_model_delay = 0;
    void'($value$plusargs("dma_itcm_model_delay=%d", itcm_write_model_delay));
    text = "";
    void'($value$plusargs("dma_itcm_write=%s", text));
    parse_writes(text, 1'b0);
    text = "";
    void'($value$plusargs("dma_dtcm_write=%s", text));
    parse_writes(text, 1'b1);
    itcm_writes.sort(item) with (item.cycle);
    itcm_schedule_on = itcm_writes.size() > 0;
    if (itcm_schedule_on) begin
      $display("ams_tb_dma: %0d slave writes scheduled while the hart runs", itcm_writes.size());
    end
  end

  // Called right after every model init
  function automatic void tell_model();
    itcm_write_next = 0;
    foreach (itcm_writes[i]) begin
      if (itcm_writes[i].dtcm) continue;
      for (int unsigned word = 0; word < itcm_writes[i].words; word++) begin
        int unsigned low;
        int unsigned high;

        void'(ams_model_image_word(itcm_writes[i].src + 8 * word, low));
        void'(ams_model_image_word(itcm_writes[i].src + 8 * word + 4, high));
        ams_model_slave_write_partial(itcm_writes[i].cycle + ITCM_WRITE_PENDING +
                                      itcm_write_model_delay, itcm_writes[i].dst + 8 * word,
                                      low, high, int'(itcm_writes[i].strb), word > 0);
      end
    end
  endfunction

  task automatic itcm_write(int unsigned index);
    burst_t             b;
    logic        [63:0] data [$];
    logic        [ 7:0] strb [$];
    logic        [ 1:0] resp;
    int unsigned        low;
    int unsigned        high;

    b.id = ID_W'(index);
    b.lock = 1'b0;
    b.addr = itcm_writes[index].dst;
    b.len = 8'(itcm_writes[index].words - 1);
    b.size = 3'd3;
    b.burst = BURST_INCR;
    for (int unsigned word = 0; word < itcm_writes[index].words; word++) begin
      void'(ams_model_image_word(itcm_writes[index].src + 8 * word, low));
      void'(ams_model_image_word(itcm_writes[index].src + 8 * word + 4, high));
      data.push_back({high, low});
      strb.push_back(itcm_writes[index].strb);
    end
    b_always_ready = 1'b1;
    write_burst(b, data, strb, 0, !traffic_on, resp);
    b_always_ready = 1'b0;
    itcm_writes[index].response = cycle_i;
  endtask

  // cycle_i is the cycle checked at the last falling edge, so the edge now
  // begins cycle_i + 1
  always begin
    @(posedge clk_i);
    #1;
    if (cycle_known_i && rst_ni) begin
      while (itcm_write_next < itcm_writes.size() &&
             itcm_writes[itcm_write_next].cycle <= cycle_i + 1) begin
        if (itcm_writes[itcm_write_next].cycle != cycle_i + 1) begin
          fail($sformatf("ITCM write for cycle %0d missed (now %0d)",
                         itcm_writes[itcm_write_next].cycle, cycle_i + 1));
        end else if (write_busy) begin
          fail($sformatf("ITCM write for cycle %0d finds the write channel busy",
                         itcm_writes[itcm_write_next].cycle));
        end else begin
          fork
            automatic int unsigned index = itcm_write_next;
            itcm_write(index);
          join_none
        end
        itcm_write_next++;
      end
    end
  end

  // The response of each scheduled burst comes after the slot of its last
  // write and before the next slot period ends
  function automatic void check_itcm_writes();
    int beat;
    int slot;

    beat = 0;
    foreach (itcm_writes[i]) begin
      if (itcm_writes[i].dtcm) begin
        if (itcm_writes[i].response < 0)
          fail($sformatf("no response to the DTCM write of cycle %0d", itcm_writes[i].cycle));
        continue;
      end
      beat += itcm_writes[i].words;
      slot = ams_model_slave_write_slot(beat - 1);
      if (itcm_writes[i].response < 0) begin
        fail($sformatf("no response to the ITCM write of cycle %0d", itcm_writes[i].cycle));
      end else if (slot < 0) begin
        $display("ams_tb_dma: the ITCM write of cycle %0d has no slot in the model",
                 itcm_writes[i].cycle);
      end else if (itcm_writes[i].response <= slot || itcm_writes[i].response > slot + 16) begin
        fail($sformatf(
             "ITCM write of cycle %0d: response in cycle %0d, its last slot in %0d",
             itcm_writes[i].cycle,
             itcm_writes[i].response,
             slot
             ));
      end else begin
        $display("ams_tb_dma: ITCM write of cycle %0d, last slot %0d, response %0d",
                 itcm_writes[i].cycle, slot, itcm_writes[i].response);
      end
    end
  endfunction

  function automatic void count_kind(burst_t b);
    kind_count[b.burst][b.size]++;
    if (b.lock) locked_count++;
  endfunction

  function automatic void report();
    string text;

    check_itcm_writes();
    text = "";
    foreach (kind_count[burst, size]) begin
      if (kind_count[burst][size] > 0) begin
        text = {
          text,
          $sformatf(
              " %s/%0d:%0d",
              burst == 0 ? "FIXED" : burst == 1 ? "INCR" : burst == 2 ? "WRAP" : "RESERVED",
              1 << size,
              kind_count[burst][size]
          )
        };
      end
    end
    $display("ams_tb_dma: bursts by type/bytes:%s, exclusive %0d", text, locked_count);
    if (overlap_on)
      $display("ams_tb_dma: %0d read beats saw a value other than the last", overlap_reads);
    if (merge_on) begin
      $display("ams_tb_dma: %0d merge beats at %08h, the longest took %0d cycles", merge_count,
               merge_addr, merge_longest);
    end
    $display(
        "ams_tb_dma: %0d write bursts (%0d beats), %0d read bursts (%0d beats), OKAY %0d, SLVERR %0d, DECERR %0d, %0d errors",
        write_bursts, write_beats, read_bursts, read_beats, okay_count, slverr_count, decerr_count,
        error_count);
  endfunction

endmodule
