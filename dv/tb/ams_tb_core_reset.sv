// What a core reset blocks: status ports, lockstep error, held slots and the hart's ECC reports
module ams_tb_core_reset
  import ams_pkg::*;
  import ams_tb_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          core_rst_ni,
    input hart_outputs_t main_i,
    input logic          sleep_i,
    input logic          dbg_halted_i,
    input logic          dbg_reg_done_i,
    input logic          dbg_reg_error_i,
    input logic [31:0]   dbg_reg_rdata_i,
    input logic          dbg_havereset_i,
    input logic          ecc_uncorrectable_i,
    input logic          lockstep_error_i,
    input logic          s_bvalid_i,
    input logic          s_bready_i
);

  import "DPI-C" function int ams_model_image_word(
    input  int unsigned addr,
    output int unsigned word
  );

  localparam int unsigned MAX_REPORTS = 10;

  // Outputs are sampled 1 ns before the falling edge, after the testbench's
  // own input changes of the cycle have settled
  localparam int unsigned SAMPLE_DELAY = 4;

  // Cycles after the block release in which the lockstep error must stay low
  localparam int unsigned LOCKSTEP_TAIL = 16;

  // An interrupt line change in cycle x is cycle 0 of the request in x + 2,
  // and the take comes in x + 4. The entry holds slots from the take to the
  // seventh cycle after it and takes an owed one in the eighth.
  localparam int unsigned IRQ_TO_TAKE = 4;
  localparam int unsigned HOLD_CYCLES = 8;

  // A scheduled write offered in cycle c waits at the head from c + 2
  localparam int unsigned WRITE_AT_HEAD = 2;

  int unsigned error_count;
  int unsigned reports;

  function automatic void fail(string text);
    error_count++;
    if (reports < MAX_REPORTS) $error("ams_tb_core_reset: %s", text);
    else if (reports == MAX_REPORTS) $display("ams_tb_core_reset: further errors not shown");
    reports++;
  endfunction

  // ---------------------------------------------------------------------------
  // Our model of the block: a two-flop synchronizer, the block at once and
  // the hart reset one flop later, both released together
  // ---------------------------------------------------------------------------

  logic [1:0] sync;
  logic       hart_reset;
  logic       blocked;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync       <= '0;
      hart_reset <= 1'b1;
    end else begin
      sync       <= {sync[0], core_rst_ni};
      hart_reset <= !sync[1];
    end
  end

  assign blocked = !sync[1] || hart_reset;

  // ---------------------------------------------------------------------------
  // Run state, as the commit check numbers it
  // ---------------------------------------------------------------------------

  int          cycle;
  int          epoch;
  bit          known;
  int unsigned block_cycle;
  int unsigned blocks;
  int unsigned blocked_cycles;
  int unsigned tail;
  bit          rst_before;
  bit          lockstep_before;
  bit          differences_planned;

  initial begin
    error_count = 0;
    reports = 0;
    block_cycle = 0;
    blocks = 0;
    blocked_cycles = 0;
    tail = 0;
    rst_before = 1'b0;
    lockstep_before = 1'b0;
    #1;
    differences_planned = ams_tb.u_lockstep.expected_episodes.size() > 0 ||
        ams_tb.u_lockstep.test_start.size() > 0 || ams_tb.u_lockstep.injected_epoch >= 0 ||
        ams_tb.fault_plan.size() > 0;
  end

  // ---------------------------------------------------------------------------
  // Held slot against a scheduled ITCM write: +held_slot_irq=CYCLE names the
  // line change whose entry holds the slot, the first +dma_itcm_write item is
  // the waiting write, and slot mode is on from the program's start
  // ---------------------------------------------------------------------------

  bit              held_on;
  int              held_irq;
  int              held_expected;
  int              held_seen;
  int              held_response;
  logic     [31:0] held_addr;
  logic     [71:0] held_word;

  // Slot counter in the current cycle, from the edges since the rst_ni release
  function automatic int unsigned slot_count();
    return (ams_tb.sys_edges + 14) % 16;
  endfunction

  bit held_ready;
  int held_take;
  int held_due;

  // Once the first run's cycle numbering is known: the word the write
  // brings, the take and the first cycle at or after the write's head in
  // which the counter reads 15
  function automatic void held_setup();
    int unsigned low;
    int unsigned high;
    int          pending;

    held_ready = 1'b1;
    held_addr = ams_tb.u_dma.itcm_writes[0].dst;
    void'(ams_model_image_word(ams_tb.u_dma.itcm_writes[0].src, low));
    void'(ams_model_image_word(ams_tb.u_dma.itcm_writes[0].src + 4, high));
    held_word = ecc_encode({high, low});
    if (ams_tb.tcm_read(held_addr) === held_word)
      $fatal(1, "ams_tb_core_reset: the word at %08h already holds the data of the write", held_addr);

    held_take = held_irq + int'(IRQ_TO_TAKE);
    pending = int'(ams_tb.u_dma.itcm_writes[0].cycle + WRITE_AT_HEAD);
    held_due = cycle + int'(15 - slot_count());
    while (held_due < pending) held_due += 16;
    while (held_due - 16 >= pending) held_due -= 16;
  endfunction

  // From the first blocked cycle the hart holds no slot and the mode counts
  // as strict, so the waiting write takes the counter's 15 when the block
  // comes first, and an owed slot is taken in the first blocked cycle
  function automatic int held_prediction(int blocked_at);
    if (held_due >= held_take && held_due < held_take + int'(HOLD_CYCLES) && blocked_at > held_due)
      return blocked_at < held_take + int'(HOLD_CYCLES) ? blocked_at : held_take + int'(HOLD_CYCLES);
    return held_due;
  endfunction

  function automatic void held_expect(int blocked_at);
    held_expected = held_prediction(blocked_at);
    $display("ams_tb_core_reset: take in %0d, slot due in %0d, first blocked cycle %0d, write expected in %0d",
             held_take, held_due, blocked_at, held_expected);
  endfunction

  initial begin
    held_on = $value$plusargs("held_slot_irq=%d", held_irq);
    held_ready = 1'b0;
    held_expected = -1;
    held_seen = -1;
    held_response = -1;
    #1;
    if (held_on && (ams_tb.u_dma.itcm_writes.size() == 0 || ams_tb.u_dma.itcm_writes[0].dtcm ||
                    ams_tb.u_dma.itcm_writes[0].words != 1 ||
                    ams_tb.u_dma.itcm_writes[0].strb != 8'hFF))
      $fatal(1, "ams_tb_core_reset: +held_slot_irq needs a one-word +dma_itcm_write");
  end

  // The RAM takes a granted write at the edge that ends the grant cycle, so
  // the word reads new in the cycle after
  function automatic void held_watch();
    if (!held_on || epoch != 0 || !known) return;
    if (!held_ready) held_setup();
    if (held_seen < 0 && ams_tb.tcm_read(held_addr) === held_word) begin
      held_seen = cycle - 1;
      if (held_expected < 0) begin
        held_expected = held_prediction(cycle + 1000);
        $display("ams_tb_core_reset: take in %0d, slot due in %0d, write expected in %0d before the block",
                 held_take, held_due, held_expected);
      end
      if (held_seen != held_expected) begin
        fail($sformatf("ITCM write at %08h: grant cycle expected %0d seen %0d", held_addr,
                       held_expected, held_seen));
      end else begin
        $display("ams_tb_core_reset: ITCM write at %08h granted in cycle %0d as expected",
                 held_addr, held_seen);
      end
    end
    if (held_response < 0 && s_bvalid_i && s_bready_i) begin
      held_response = cycle;
      $display("ams_tb_core_reset: its B response in cycle %0d", held_response);
      if (held_seen < 0 || held_response <= held_seen)
        fail($sformatf("B response in cycle %0d before the write at %08h was granted",
                       held_response, held_addr));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // The hart's ECC reports against the core reset: +core_reset_ecc=OFFSET
  // asks for a corrected report of a flipped word in the first blocked cycle
  // plus OFFSET. A report before the first blocked cycle is captured and
  // scrubbed, one from it on is dropped. The capture is read by the rerun's
  // first csrr of mitcmerr or mdtcmerr, the words are read at the release.
  // ---------------------------------------------------------------------------

  typedef struct {
    int          cycle;
    int          port;
    int          tcm;
    logic [12:0] addr;
    logic [31:0] byte_addr;
  } report_t;

  bit          ecc_on;
  int          ecc_offset;
  report_t     ecc_reports[$];
  int          ecc_block;
  bit          ecc_words_checked;
  bit          ecc_capture_read[2];

  initial begin
    ecc_on = $value$plusargs("core_reset_ecc=%d", ecc_offset);
    ecc_block = -1;
    ecc_words_checked = 1'b0;
    ecc_capture_read = '{1'b0, 1'b0};
  end

  // Byte address of the flipped word that a report names, or 0
  function automatic logic [31:0] flipped_word(int tcm, logic [12:0] addr);
    foreach (ams_tb.flip_addr[i]) begin
      logic [31:0] word;

      word = ams_tb.flip_addr[i];
      if (tcm == 1 && ams_pkg::in_dtcm(word) && 13'((word - ams_pkg::DTCM_BASE) >> 3) == addr)
        return word;
      if (tcm == 0 && ams_pkg::in_itcm(word) && 13'((word - ams_pkg::ITCM_BASE) >> 3) == addr)
        return word;
    end
    return '0;
  endfunction

  function automatic void ecc_watch();
    if (!ecc_on || epoch != 0 || !known) return;
    for (int port = 0; port < 4; port++) begin
      if (main_i.ecc[port].valid === 1'b1 && main_i.ecc[port].uncorrectable === 1'b0) begin
        report_t report;

        report.cycle = cycle;
        report.port = port;
        report.tcm = port == 3 ? 1 : 0;
        report.addr = main_i.ecc[port].addr;
        report.byte_addr = flipped_word(report.tcm, report.addr);
        ecc_reports.push_back(report);
        $display("ams_tb_core_reset: hart reports a corrected %s word %0d on its %0s port in cycle %0d",
                 report.tcm ? "DTCM" : "ITCM", report.addr, port < 2 ? "fetch" : "data", cycle);
      end
    end
  endfunction

  function automatic bit report_kept(report_t report);
    return ecc_block < 0 || report.cycle < ecc_block;
  endfunction

  // At the release: the requested phase was met by a load, and each flipped word is
  // clean exactly when a report of it was kept
  function automatic void ecc_check_words();
    bit phase_met;

    phase_met = 1'b0;
    foreach (ecc_reports[i]) begin
      if (ecc_reports[i].byte_addr != 0 && ecc_reports[i].port >= 2 &&
          ecc_reports[i].cycle == ecc_block + ecc_offset)
        phase_met = 1'b1;
    end
    if (!phase_met) begin
      fail($sformatf("no data report of a flipped word in cycle %0d, the first blocked cycle %0d %0s %0d",
                     ecc_block + ecc_offset, ecc_block, ecc_offset < 0 ? "-" : "+",
                     ecc_offset < 0 ? -ecc_offset : ecc_offset));
    end
    foreach (ams_tb.flip_addr[i]) begin
      logic [31:0] addr;
      logic [71:0] clean;
      bit          kept;

      addr  = ams_tb.flip_addr[i];
      clean = ecc_encode(ams_tb.u_dma.ref_word(addr));
      kept  = 1'b0;
      foreach (ecc_reports[j]) kept |= ecc_reports[j].byte_addr == addr && report_kept(ecc_reports[j]);
      if (kept && ams_tb.tcm_read(addr) !== clean) begin
        fail($sformatf("word at %08h reported before the block but not scrubbed by the release",
                       addr));
      end else if (!kept && ams_tb.tcm_read(addr) === clean) begin
        fail($sformatf("word at %08h scrubbed, though no report of it came before the block in %0d",
                       addr, ecc_block));
      end else begin
        $display("ams_tb_core_reset: word at %08h %0s at the release as expected", addr,
                 kept ? "scrubbed" : "still flipped");
      end
    end
  endfunction

  function automatic logic [31:0] expected_capture(int tcm);
    report_t first;
    bit      found;
    bit      overflow;

    found = 1'b0;
    overflow = 1'b0;
    foreach (ecc_reports[i]) begin
      if (ecc_reports[i].tcm != tcm || !report_kept(ecc_reports[i])) continue;
      if (found) overflow = 1'b1;
      else first = ecc_reports[i];
      found = 1'b1;
    end
    if (!found) return '0;
    return {1'b1, 1'b0, overflow, 16'd0, first.addr};
  endfunction

  // A csrr of mitcmerr (0x7D0) or mdtcmerr (0x7D2)
  function automatic int capture_csr(logic [31:0] instr);
    if (instr[6:0] != 7'h73 || instr[14:12] != 3'd2 || instr[19:15] != 5'd0) return -1;
    if (instr[31:20] == 12'h7D0) return 0;
    if (instr[31:20] == 12'h7D2) return 1;
    return -1;
  endfunction

  function automatic void ecc_check_lane(commit_lane_t lane);
    int          tcm;
    logic [31:0] expected;

    if (!lane.valid || lane.trap) return;
    tcm = capture_csr(lane.instr);
    if (tcm < 0 || ecc_capture_read[tcm]) return;
    ecc_capture_read[tcm] = 1'b1;
    expected = expected_capture(tcm);
    if (lane.rd_wdata !== expected) begin
      fail($sformatf("%s after the restart: expected %08h seen %08h (first blocked cycle %0d)",
                     tcm ? "mdtcmerr" : "mitcmerr", expected, lane.rd_wdata, ecc_block));
    end else begin
      $display("ams_tb_core_reset: %s after the restart reads %08h as expected",
               tcm ? "mdtcmerr" : "mitcmerr", lane.rd_wdata);
    end
  endfunction

  function automatic void ecc_rerun();
    commit_trace_t trace;

    if (!ecc_on || epoch != 1) return;
    if (!ecc_words_checked) begin
      ecc_words_checked = 1'b1;
      ecc_check_words();
    end
    trace = ams_tb.dut.commit_trace;
    ecc_check_lane(trace.lane0);
    ecc_check_lane(trace.lane1);
  endfunction

  // ---------------------------------------------------------------------------
  // Every cycle
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    #(SAMPLE_DELAY);
    epoch = int'(ams_tb.restarts);
    known = ams_tb.offset_known && ams_tb.running;
    cycle = ams_tb.run_cycle + 1 - ams_tb.cycle_offset;

    if (rst_ni && rst_before) begin
      if (blocked) begin
        block_cycle++;
        blocked_cycles++;
        if (block_cycle == 1) begin
          blocks++;
          if (epoch == 0 && known) begin
            ecc_block = cycle;
            if (held_on) begin
              if (!held_ready) held_setup();
              if (held_seen < 0) held_expect(cycle);
            end
          end
        end

        // Ports from the first blocked cycle, the error pulse from the next
        if (sleep_i !== 1'b0) fail($sformatf("sleep_o %b in blocked cycle %0d", sleep_i, block_cycle));
        if (dbg_halted_i !== 1'b0)
          fail($sformatf("dbg_halted_o %b in blocked cycle %0d", dbg_halted_i, block_cycle));
        if (dbg_reg_done_i !== 1'b0)
          fail($sformatf("dbg_reg_done_o %b in blocked cycle %0d", dbg_reg_done_i, block_cycle));
        if (dbg_reg_error_i !== 1'b0)
          fail($sformatf("dbg_reg_error_o %b in blocked cycle %0d", dbg_reg_error_i, block_cycle));
        if (dbg_reg_rdata_i !== 32'd0)
          fail($sformatf("dbg_reg_rdata_o %08h in blocked cycle %0d", dbg_reg_rdata_i, block_cycle));
        if (dbg_havereset_i !== 1'b1)
          fail($sformatf("dbg_havereset_o %b in blocked cycle %0d", dbg_havereset_i, block_cycle));
        if (block_cycle > 1 && ecc_uncorrectable_i !== 1'b0) begin
          fail($sformatf("ecc_uncorrectable_o %b in blocked cycle %0d", ecc_uncorrectable_i,
                         block_cycle));
        end
        tail = LOCKSTEP_TAIL;
      end else begin
        block_cycle = 0;
      end

      // A core reset never raises the lockstep error
      if ((blocked || tail > 0) && !differences_planned && lockstep_error_i === 1'b1 &&
          lockstep_before !== 1'b1) begin
        fail($sformatf("lockstep_error_o rises %0s core reset %0d",
                       blocked ? "in" : "just after", blocks));
      end
      if (!blocked && tail > 0) tail--;

      held_watch();
      ecc_watch();
      ecc_rerun();
    end else begin
      block_cycle = 0;
      tail = 0;
    end
    rst_before = rst_ni;
    lockstep_before = lockstep_error_i;
  end

  function automatic void report();
    if (held_on && held_seen < 0)
      fail($sformatf("the ITCM write at %08h was never seen in the first run", held_addr));
    if (ecc_on && !ecc_words_checked) fail("no rerun after a core reset to check the reports");
    if (ecc_on && !ecc_capture_read[0] && !ecc_capture_read[1])
      fail("the rerun read no capture register");
    $display("ams_tb_core_reset: %0d blocks, %0d blocked cycles checked", blocks, blocked_cycles);
  endfunction

endmodule
