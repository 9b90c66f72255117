// AXI4 master port unit test
// A stand-in for WB presents random peripheral accesses and takes each
// response in a random unfrozen cycle. A slave model answers with random
// ready and response delays and random OKAY, SLVERR and DECERR responses,
// sometimes before the port may take them, and offers stray responses of the
// direction with nothing outstanding. Hart resets fall in the middle of
// transfers. Every bus transfer is checked
// against the access that started it, and every response the hart sees
// against what the slave sent.
module tb_axi_master;
  import ams_pkg::*;
  import ams_master_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam time DRIVE_DELAY = 1ns;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned WAIT_LIMIT = 400;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic               hart_block;
  periph_req_t        req;
  periph_rsp_t        rsp;
  logic               ack;

  logic               awvalid;
  logic               awready;
  logic        [ 0:0] awid;
  logic        [31:0] awaddr;
  logic        [ 7:0] awlen;
  logic        [ 2:0] awsize;
  logic        [ 1:0] awburst;
  logic               awlock;
  logic        [ 3:0] awcache;
  logic        [ 2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               wlast;
  logic               bvalid;
  logic               bready;
  logic        [ 0:0] bid;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [ 0:0] arid;
  logic        [31:0] araddr;
  logic        [ 7:0] arlen;
  logic        [ 2:0] arsize;
  logic        [ 1:0] arburst;
  logic               arlock;
  logic        [ 3:0] arcache;
  logic        [ 2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic        [ 0:0] rid;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;
  logic               rlast;

  ams_axi_master u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hart_block_i   (hart_block),
      .req_i          (req),
      .rsp_o          (rsp),
      .ack_i          (ack),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Checks and counts
  // ---------------------------------------------------------------------------

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned count_reads = 0;
  int unsigned count_writes = 0;
  int unsigned count_slverr = 0;
  int unsigned count_decerr = 0;
  int unsigned count_held = 0;
  int unsigned count_dropped = 0;
  int unsigned count_blocked_launch = 0;
  int unsigned count_back_to_back = 0;
  int unsigned count_resets = 0;
  int unsigned count_reset_in_addr = 0;
  int unsigned count_aw_first = 0;
  int unsigned count_early_b_aw_first = 0;
  int unsigned count_early_b = 0;
  int unsigned count_early_r = 0;
  int unsigned count_stray_b = 0;
  int unsigned count_stray_r = 0;

  function automatic void check(logic condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-in for WB and the reset controller
  // ---------------------------------------------------------------------------

  int unsigned max_delay = 6;
  int unsigned cycles = 20000;

  // Access the hart holds in WB
  logic        hart_has_access;
  periph_req_t hart_access;
  int unsigned hart_access_id = 0;
  int unsigned hart_access_age;
  int unsigned hart_gap;
  logic        hart_in_reset;
  int unsigned block_left;
  logic        freeze;
  logic        acked_last_cycle;
  logic        hart_retire;

  function automatic periph_req_t random_access();
    periph_req_t access;
    logic [1:0] offset;
    access        = '0;
    access.valid  = 1'b1;
    access.write  = 1'($urandom_range(1));
    access.size   = mem_size_e'($urandom_range(2));
    access.addr   = 32'h4000_0000 | ($urandom & 32'h3FFF_FFFF);
    access.priv_m = 1'($urandom_range(1));
    unique case (access.size)
      SIZE_BYTE: access.addr = access.addr;
      SIZE_HALF: access.addr[0] = 1'b0;
      default:   access.addr[1:0] = 2'b00;
    endcase
    offset = access.addr[1:0];
    if (access.write) begin
      access.wdata = $urandom;
      unique case (access.size)
        SIZE_BYTE: access.wstrb = 4'(1 << offset);
        SIZE_HALF: access.wstrb = offset[1] ? 4'b1100 : 4'b0011;
        default:   access.wstrb = 4'b1111;
      endcase
    end
    return access;
  endfunction

  // The hart shows its access unless it is in reset, and takes the response
  // in any cycle that is not frozen
  always_comb begin
    req = '0;
    if (hart_has_access && !hart_in_reset) begin
      req = hart_access;
    end
  end

  assign ack = req.valid && rsp.valid && !freeze;

  // ---------------------------------------------------------------------------
  // Slave model
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    TX_NONE,
    TX_ADDR,
    TX_WAIT,
    TX_REGISTERED,
    TX_ANSWERED
  } tx_phase_e;

  // The transfer on the bus, from its first valid until the hart takes its
  // response or, when a hart reset came in between, until its response
  tx_phase_e          tx_phase;
  periph_req_t        tx_access;
  int unsigned        tx_id;
  logic               tx_abandoned;
  logic               tx_aw_done;
  logic               tx_w_done;
  int unsigned        tx_delay;
  logic               tx_error;
  logic        [31:0] tx_rdata;

  // Slave outputs, and their values for the next cycle
  logic               slave_resp_valid;
  logic               slave_resp_write;
  logic        [ 1:0] slave_resp;
  logic        [31:0] slave_rdata;
  logic               next_resp_valid;
  logic        [ 1:0] next_resp;
  logic        [31:0] next_rdata;

  // Responses of a direction with nothing outstanding, one cycle each
  int unsigned        stray_percent = 10;
  logic               stray_b;
  logic               stray_r;
  logic        [ 1:0] stray_resp;
  logic        [31:0] stray_rdata;

  // A response offered while its access still waits for an address or data
  // handshake, held until the port takes it
  int unsigned        early_percent = 25;

  assign bvalid = (slave_resp_valid && slave_resp_write) || stray_b;
  assign rvalid = (slave_resp_valid && !slave_resp_write) || stray_r;
  assign bresp  = stray_b ? stray_resp : slave_resp;
  assign rresp  = stray_r ? stray_resp : slave_resp;
  assign rdata  = stray_r ? stray_rdata : slave_resp_valid ? slave_rdata : 32'hDEAD_BEEF;
  assign bid    = '0;
  assign rid    = '0;
  assign rlast  = 1'b1;

  function automatic logic [1:0] random_resp();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick == 0) return RESP_SLVERR;
    if (pick == 1) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Payload of the open transfer against the access that started it
  task automatic check_payload();
    if (tx_access.write) begin
      check(!arvalid, "read presented during a write");
      if (awvalid) begin
        check(
            awaddr == tx_access.addr && awsize == {1'b0, tx_access.size} &&
                  awprot == {2'b00, tx_access.priv_m} && awlen == 8'd0 &&
                  awburst == 2'b01 && awid == '0 && !awlock && awcache == '0,
            $sformatf(
            "AW %h size %0d prot %0d len %0d burst %0d for access %0d at %h",
            awaddr,
            awsize,
            awprot,
            awlen,
            awburst,
            tx_id,
            tx_access.addr
            ));
      end
      if (wvalid) begin
        check(wdata == tx_access.wdata && wstrb == tx_access.wstrb && wlast, $sformatf(
              "W %h strobe %b for access %0d (%h strobe %b)",
              wdata,
              wstrb,
              tx_id,
              tx_access.wdata,
              tx_access.wstrb
              ));
      end
    end else begin
      check(!awvalid && !wvalid, "write presented during a read");
      if (arvalid) begin
        check(
            araddr == tx_access.addr && arsize == {1'b0, tx_access.size} &&
                  arprot == {2'b00, tx_access.priv_m} && arlen == 8'd0 &&
                  arburst == 2'b01 && arid == '0 && !arlock && arcache == '0,
            $sformatf(
            "AR %h size %0d prot %0d len %0d burst %0d for access %0d at %h",
            araddr,
            arsize,
            arprot,
            arlen,
            arburst,
            tx_id,
            tx_access.addr
            ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: inputs are driven just after the clock edge, and outputs are
  // sampled in the middle of the cycle, when everything has settled
  // ---------------------------------------------------------------------------

  // Ready is held low for a random number of cycles from the start of each
  // transfer, and after that it is random in every cycle
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned ar_stall;

  task automatic drive_inputs();
    if (tx_phase == TX_NONE) begin
      aw_stall = $urandom_range(3) == 0 ? $urandom_range(max_delay) : 0;
      w_stall  = $urandom_range(3) == 0 ? $urandom_range(max_delay) : 0;
      ar_stall = $urandom_range(3) == 0 ? $urandom_range(max_delay) : 0;
    end
    awready = (aw_stall == 0) && ($urandom_range(2) != 0);
    wready  = (w_stall == 0) && ($urandom_range(2) != 0);
    arready = (ar_stall == 0) && ($urandom_range(2) != 0);
    if (aw_stall != 0) aw_stall--;
    if (w_stall != 0) w_stall--;
    if (ar_stall != 0) ar_stall--;
    freeze           = ($urandom_range(4) == 0);
    slave_resp_valid = next_resp_valid;
    slave_resp_write = tx_access.write;
    slave_resp       = next_resp;
    slave_rdata      = next_rdata;

    // tx_phase is TX_WAIT exactly in the cycles in which the port may take
    // the response, so a stray one never meets the real one
    stray_b = !(tx_phase == TX_WAIT && tx_access.write) && !(slave_resp_valid && slave_resp_write) &&
        $urandom_range(99) < stray_percent;
    stray_r = !(tx_phase == TX_WAIT && !tx_access.write) &&
        !(slave_resp_valid && !slave_resp_write) && $urandom_range(99) < stray_percent;
    stray_resp = 2'($urandom_range(3));
    stray_rdata = $urandom;
  endtask

  // The response channel's ready is high from the cycle after the address
  // phase (for a store the later of AW and W) until the response, and only
  // for the direction of the transfer
  task automatic check_ready();
    logic expect_bready;
    logic expect_rready;

    expect_bready = tx_phase == TX_WAIT && tx_access.write;
    expect_rready = tx_phase == TX_WAIT && !tx_access.write;
    check(bready === expect_bready, $sformatf(
          "bready %b, expected %b (transfer %0d, phase %s, AW done %b, W done %b)", bready,
          expect_bready, tx_id, tx_phase.name(), tx_aw_done, tx_w_done));
    check(rready === expect_rready, $sformatf(
          "rready %b, expected %b (transfer %0d, phase %s)", rready, expect_rready, tx_id,
          tx_phase.name()));
    if (stray_b) count_stray_b++;
    if (stray_r) count_stray_r++;
    if (slave_resp_valid && tx_phase == TX_ADDR) begin
      if (tx_access.write) count_early_b++;
      else count_early_r++;
      if (tx_access.write && tx_aw_done && !tx_w_done) count_early_b_aw_first++;
    end
  endtask

  task automatic sample_cycle();
    logic aw_handshake;
    logic w_handshake;
    logic ar_handshake;
    logic resp_handshake;
    logic any_valid;
    logic new_access;

    aw_handshake   = awvalid && awready;
    w_handshake    = wvalid && wready;
    ar_handshake   = arvalid && arready;
    resp_handshake = (bvalid && bready) || (rvalid && rready);
    any_valid      = awvalid || wvalid || arvalid;
    new_access     = req.valid && (hart_access_age == 0);
    check_ready();

    // A new transfer starts only from the live access of an unblocked hart
    if (tx_phase == TX_NONE) begin
      if (any_valid) begin
        check(req.valid && !hart_block, "transfer started without a live access");
        tx_phase     = TX_ADDR;
        tx_access    = hart_access;
        tx_id        = hart_access_id;
        tx_abandoned = 1'b0;
        tx_aw_done   = 1'b0;
        tx_w_done    = 1'b0;
        if (hart_access.write) begin
          check(awvalid && wvalid, "AW and W not presented together");
        end
      end else if (req.valid && !hart_block) begin
        check(1'b0, $sformatf("access %0d not presented while the port is idle", hart_access_id));
      end else if (req.valid && hart_block) begin
        count_blocked_launch++;
      end
      if (new_access && acked_last_cycle) begin
        count_back_to_back++;
      end
    end

    // Address and write channels
    if (tx_phase == TX_ADDR) begin
      check_payload();
      if (tx_access.write) begin
        check(awvalid == !tx_aw_done, "AW valid wrong before its handshake");
        check(wvalid == !tx_w_done, "W valid wrong before its handshake");
        if (aw_handshake && !tx_aw_done && !tx_w_done && !w_handshake) count_aw_first++;
        tx_aw_done = tx_aw_done || aw_handshake;
        tx_w_done  = tx_w_done || w_handshake;
        if (tx_aw_done && tx_w_done) begin
          tx_phase = TX_WAIT;
          tx_delay = $urandom_range(max_delay);
        end
      end else begin
        check(arvalid, "AR valid dropped before its handshake");
        if (ar_handshake) begin
          tx_phase = TX_WAIT;
          tx_delay = $urandom_range(max_delay);
        end
      end

      // Now and then the answer comes before the port can take it
      if (tx_phase == TX_ADDR && !next_resp_valid && $urandom_range(99) < early_percent) begin
        next_resp_valid = 1'b1;
        next_resp       = random_resp();
        next_rdata      = $urandom;
      end
    end else if (tx_phase != TX_NONE) begin
      check(!any_valid, "new request while a transfer is open");
      if (tx_phase == TX_WAIT) begin
        check(tx_access.write ? bready : rready, "response ready low while the access waits");
      end
    end

    // Response
    if (tx_phase == TX_REGISTERED) begin
      tx_phase = TX_ANSWERED;
    end
    if (tx_phase == TX_WAIT && slave_resp_valid && resp_handshake) begin
      tx_error = (slave_resp == RESP_SLVERR) || (slave_resp == RESP_DECERR);
      tx_rdata = slave_rdata;
      if (tx_access.write) count_writes++;
      else count_reads++;
      if (slave_resp == RESP_SLVERR) count_slverr++;
      if (slave_resp == RESP_DECERR) count_decerr++;
      next_resp_valid = 1'b0;
      if (tx_abandoned || hart_block) begin
        check(!rsp.valid, $sformatf("dropped response of access %0d reached the hart", tx_id));
        if (tx_abandoned) count_dropped++;
        tx_phase = TX_NONE;
      end else begin
        // The response is registered: the hart sees it from the next cycle
        check(!rsp.valid, $sformatf("response of access %0d offered in the handshake cycle",
                                    tx_id));
        tx_phase = TX_REGISTERED;
      end
    end else if (tx_phase == TX_WAIT) begin
      check(!rsp.valid, "response offered before the bus answered");
      if (tx_delay == 0 && !slave_resp_valid) begin
        next_resp_valid = 1'b1;
        next_resp       = random_resp();
        next_rdata      = $urandom;
      end else if (tx_delay != 0) begin
        tx_delay--;
      end
    end

    // What the hart sees
    if (rsp.valid) begin
      check(
          !hart_block && req.valid && tx_phase == TX_ANSWERED && !tx_abandoned &&
                tx_id == hart_access_id,
          $sformatf("response offered to access %0d without its answer", hart_access_id));
      check(rsp.error == tx_error, $sformatf(
            "access %0d: error %0b, slave sent error %0b", tx_id, rsp.error, tx_error));
      if (!tx_access.write) begin
        check(rsp.rdata == tx_rdata, $sformatf(
              "access %0d: data %h, slave sent %h", tx_id, rsp.rdata, tx_rdata));
      end
    end else if (tx_phase == TX_ANSWERED && !hart_block) begin
      check(1'b0, $sformatf("answered access %0d no longer offered", tx_id));
    end
    if (rsp.valid && freeze) begin
      count_held++;
    end

    // The hart takes the response, or a reset abandons the access
    acked_last_cycle = ack;
    if (ack) begin
      tx_phase    = TX_NONE;
      hart_retire = 1'b1;
    end else if (hart_block && tx_phase == TX_ANSWERED) begin
      tx_phase = TX_NONE;
      count_dropped++;
    end else if (hart_block && tx_phase != TX_NONE) begin
      if (!tx_abandoned && tx_phase == TX_ADDR) count_reset_in_addr++;
      tx_abandoned = 1'b1;
    end

    if (hart_has_access && !hart_in_reset) begin
      hart_access_age++;
      check(hart_access_age < WAIT_LIMIT, $sformatf("access %0d never answered", hart_access_id));
      if (hart_access_age >= WAIT_LIMIT) begin
        hart_retire = 1'b1;
      end
    end
  endtask

  // Hart reset: the block comes first, the hart's reset one cycle later, and
  // both end together
  task automatic step_reset();
    if (block_left != 0) begin
      block_left--;
      hart_in_reset   = 1'b1;
      hart_has_access = 1'b0;
      if (block_left == 0) begin
        hart_block    = 1'b0;
        hart_in_reset = 1'b0;
      end
    end else if ($urandom_range(
            (hart_has_access && hart_access_age == 0) ? 20 :
            (tx_phase == TX_ADDR || tx_phase == TX_WAIT) ? 30 : 400
        ) == 0) begin
      block_left = $urandom_range(1, 12);
      hart_block = 1'b1;
      count_resets++;
    end
  endtask

  task automatic step_hart();
    if (hart_retire) begin
      hart_retire     = 1'b0;
      hart_has_access = 1'b0;
      hart_gap        = $urandom_range(3);
    end
    if (!hart_has_access && !hart_in_reset && block_left == 0) begin
      if (hart_gap == 0) begin
        hart_has_access = 1'b1;
        hart_access     = random_access();
        hart_access_id++;
        hart_access_age = 0;
      end else begin
        hart_gap--;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("max_delay=%d", max_delay));

    rst_n            = 1'b0;
    hart_block       = 1'b1;
    hart_has_access  = 1'b0;
    hart_access      = '0;
    hart_access_age  = 0;
    hart_gap         = 0;
    hart_in_reset    = 1'b0;
    block_left       = 0;
    freeze           = 1'b0;
    acked_last_cycle = 1'b0;
    hart_retire      = 1'b0;
    awready          = 1'b0;
    wready           = 1'b0;
    arready          = 1'b0;
    aw_stall         = 0;
    w_stall          = 0;
    ar_stall         = 0;
    tx_phase         = TX_NONE;
    tx_access        = '0;
    tx_id            = 0;
    tx_abandoned     = 1'b0;
    tx_aw_done       = 1'b0;
    tx_w_done        = 1'b0;
    tx_delay         = 0;
    tx_error         = 1'b0;
    tx_rdata         = '0;
    slave_resp_valid = 1'b0;
    slave_resp_write = 1'b0;
    slave_resp       = RESP_OKAY;
    slave_rdata      = '0;
    next_resp_valid  = 1'b0;
    next_resp        = RESP_OKAY;
    next_rdata       = '0;
    stray_b          = 1'b0;
    stray_r          = 1'b0;
    stray_resp       = RESP_OKAY;
    stray_rdata      = '0;
    void'($value$plusargs("stray_percent=%d", stray_percent));
    void'($value$plusargs("early_percent=%d", early_percent));

    repeat (4) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n      = 1'b1;
    hart_block = 1'b0;

    while (cycle < cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      cycle++;
      step_hart();
      step_reset();
      drive_inputs();
      @(negedge clk);
      sample_cycle();
    end

    $display("reads %0d, writes %0d, SLVERR %0d, DECERR %0d, held %0d, dropped %0d", count_reads,
             count_writes, count_slverr, count_decerr, count_held, count_dropped);
    $display("hart resets %0d (%0d before the address handshake), blocked launches %0d",
             count_resets, count_reset_in_addr, count_blocked_launch);
    $display("back to back %0d", count_back_to_back);
    $display("AW before W %0d, early B %0d (%0d of them between AW and W), early R %0d", count_aw_first,
             count_early_b, count_early_b_aw_first, count_early_r);
    $display("stray B %0d, stray R %0d", count_stray_b, count_stray_r);
    check(count_reads > 100 && count_writes > 100, "too few transfers");
    check(count_slverr > 10 && count_decerr > 10, "too few error responses");
    check(count_held > 10, "too few responses held for a frozen hart");
    check(count_dropped > 5, "too few responses dropped by a hart reset");
    check(count_reset_in_addr > 5, "too few hart resets while a request waits for ready");
    check(count_blocked_launch > 5, "too few accesses blocked by a hart reset");
    check(count_back_to_back > 10, "too few back-to-back accesses");
    check(count_aw_first > 10 && count_early_b_aw_first > 10,
          "too few stores with AW accepted first and an early B");
    check(count_early_b > 10 && count_early_r > 10, "too few early responses");
    check(count_stray_b > 100 && count_stray_r > 100, "too few stray responses");
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: %0d errors", errors);
      $fatal(1, "AXI master testbench failed");
    end
    $finish;
  end

endmodule
