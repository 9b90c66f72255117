// Peripheral bus model on the AXI4 master port
module ams_tb_axi_responder #(
    parameter int unsigned ID_W   = 1,
    parameter int unsigned DATA_W = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Cycle numbering of the commit check, and the hart's request block
    input logic cycle_known_i,
    input int   cycle_i,
    input int   epoch_i,
    input logic hart_blocked_i,

    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [    ID_W-1:0] awid_i,
    input  logic [        31:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awlock_i,
    input  logic [         3:0] awcache_i,
    input  logic [         2:0] awprot_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    input  logic [  DATA_W-1:0] wdata_i,
    input  logic [DATA_W/8-1:0] wstrb_i,
    input  logic                wlast_i,
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [    ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    input  logic                arvalid_i,
    output logic                arready_o,
    input  logic [    ID_W-1:0] arid_i,
    input  logic [        31:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic                arlock_i,
    input  logic [         3:0] arcache_i,
    input  logic [         2:0] arprot_i,
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic [    ID_W-1:0] rid_o,
    output logic [  DATA_W-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o
);

  import ams_tb_pkg::*;

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [DATA_W-1:0] ERROR_DATA = DATA_W'(32'hBAD0_0BAD);

  typedef enum int {
    BUS_IDLE,
    BUS_WAIT_DATA,
    BUS_WAIT_ADDR,
    BUS_WAIT,
    BUS_RESPOND
  } bus_state_e;

  // Decode and latency, set by plusargs and passed on to the model
  int unsigned latency;
  logic [31:0] mem_base, mem_last;
  logic [31:0] slverr_base, slverr_last;
  logic [31:0] decerr_base, decerr_last;

  // Word memory, zero where never written
  logic [DATA_W-1:0] memory[logic [31:0]];

  bus_access_t log_done[$];
  bus_access_t current;
  bus_state_e state;
  int unsigned remaining;
  int unsigned error_count;
  int unsigned access_count;
  int unsigned reset_count;
  logic in_reset;

  function automatic void parse_range(string name, ref logic [31:0] base, ref logic [31:0] last);
    string text;

    base = 32'h1;
    last = 32'h0;
    if ($value$plusargs({name, "=%s"}, text) && $sscanf(text, "%h:%h", base, last) != 2) begin
      $fatal(1, "axi responder: bad +%s '%s', expected BASE:LAST in hexadecimal", name, text);
    end
  endfunction

  initial begin
    latency = ams_tb_pkg::BUS_DEFAULT_LATENCY;
    void'($value$plusargs("periph_latency=%d", latency));
    if (latency < 1) $fatal(1, "axi responder: +periph_latency must be 1 or more");
    parse_range("periph_mem", mem_base, mem_last);
    parse_range("periph_slverr", slverr_base, slverr_last);
    parse_range("periph_decerr", decerr_base, decerr_last);
    error_count  = 0;
    access_count = 0;
    reset_count  = 0;
    in_reset     = 1'b0;
  end

  function automatic bit in_range(logic [31:0] addr, logic [31:0] base, logic [31:0] last);
    return base <= last && addr >= base && addr <= last;
  endfunction

  function automatic logic [1:0] response(logic [31:0] addr);
    if (in_range(addr, slverr_base, slverr_last)) return BUS_RESP_SLVERR;
    if (in_range(addr, decerr_base, decerr_last)) return BUS_RESP_DECERR;
    if (in_range(addr, mem_base, mem_last)) return BUS_RESP_OKAY;
    return BUS_RESP_DECERR;
  endfunction

  function automatic logic [DATA_W-1:0] read_word(logic [31:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return '0;
  endfunction

  // The model starts from this memory, also after a core reset. Only to show
  // that the check can fail, +periph_model_latency tells it another latency.
  function automatic void tell_model();
    int unsigned model_latency;

    model_latency = latency;
    void'($value$plusargs("periph_model_latency=%d", model_latency));
    ams_model_set_bus(int'(model_latency), mem_base, mem_last, slverr_base, slverr_last,
                      decerr_base, decerr_last);
    foreach (memory[addr]) ams_model_bus_write(addr, memory[addr]);
  endfunction

  function automatic void protocol_error(string message);
    error_count++;
    $error("axi responder: %s", message);
  endfunction

  // Rules of the master port for one address
  function automatic void check_address(string channel, logic [ID_W-1:0] id, logic [31:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic lock, logic [3:0] cache, logic [2:0] prot);
    if (id != '0) protocol_error($sformatf("%s id %0h, expected 0", channel, id));
    if (len != 8'd0) protocol_error($sformatf("%s len %0d, expected a single beat", channel, len));
    if (burst != BURST_INCR)
      protocol_error($sformatf("%s burst %0d, expected INCR", channel, burst));
    if (size > 3'd2) protocol_error($sformatf("%s size %0d above 4 bytes", channel, size));
    else if ((addr & ((32'd1 << size) - 1)) != 0)
      protocol_error($sformatf("%s address %08h not aligned to size %0d", channel, addr, size));
    if (lock != 1'b0) protocol_error($sformatf("%s lock set", channel));
    if (cache != 4'd0) protocol_error($sformatf("%s cache %0h, expected 0", channel, cache));
    if (prot[2:1] != 2'b00)
      protocol_error($sformatf("%s prot %0b, bits 2:1 must be 0", channel, prot));
    if (!ams_pkg::in_periph(addr))
      protocol_error($sformatf("%s address %08h outside peripheral space", channel, addr));
    if (hart_blocked_i)
      protocol_error($sformatf("%s address %08h while the core reset blocks requests", channel, addr
                     ));
  endfunction

  // Master valids under rst_ni. An unknown valid fails too, because the port
  // must hold each one low for as long as rst_ni is asserted.
  function automatic void check_reset_quiet();
    if (!in_reset) reset_count++;
    in_reset = 1'b1;
    if (awvalid_i !== 1'b0)
      protocol_error($sformatf(
                     "awvalid %b while rst_ni is asserted (reset %0d)", awvalid_i, reset_count));
    if (wvalid_i !== 1'b0)
      protocol_error($sformatf(
                     "wvalid %b while rst_ni is asserted (reset %0d)", wvalid_i, reset_count));
    if (arvalid_i !== 1'b0)
      protocol_error($sformatf(
                     "arvalid %b while rst_ni is asserted (reset %0d)", arvalid_i, reset_count));
  endfunction

  function automatic logic [STRB_W-1:0] lanes(logic [31:0] addr, logic [2:0] size);
    return STRB_W'(((1 << (1 << size)) - 1) << addr[1:0]);
  endfunction

  function automatic int now();
    return cycle_known_i ? cycle_i : -1;
  endfunction

  function automatic void start_write();
    logic [DATA_W-1:0] word;

    if (wstrb_i != lanes(current.addr, current.size)) begin
      protocol_error(
          $sformatf("wstrb %0h for a size %0d write at %08h", wstrb_i, current.size, current.addr));
    end
    if (wlast_i !== 1'b1) protocol_error("wlast clear on the only beat");
    current.strb  = wstrb_i;
    current.wdata = wdata_i;
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (!wstrb_i[lane]) current.wdata[8*lane+:8] = '0;
    end
    if (current.resp == BUS_RESP_OKAY) begin
      word = read_word(current.addr & ~32'(STRB_W - 1));
      for (int lane = 0; lane < STRB_W; lane++) begin
        if (wstrb_i[lane]) word[8*lane+:8] = wdata_i[8*lane+:8];
      end
      memory[current.addr&~32'(STRB_W-1)] = word;
    end
  endfunction

  // One access at a time. Every ready is high while idle, so an address is
  // accepted in the cycle it is presented, and the response is valid
  // `latency` cycles later. Inputs are sampled at the clock edge and outputs
  // change 1 ns after it.
  task automatic go_idle();
    state     = BUS_IDLE;
    arready_o = 1'b1;
    awready_o = 1'b1;
    wready_o  = 1'b1;
    rvalid_o  = 1'b0;
    rlast_o   = 1'b0;
    bvalid_o  = 1'b0;
  endtask

  task automatic start_wait();
    state     = BUS_WAIT;
    remaining = latency - 1;
    arready_o = 1'b0;
    awready_o = 1'b0;
    wready_o  = 1'b0;
  endtask

  task automatic respond();
    state = BUS_RESPOND;
    if (current.write) begin
      bid_o    = '0;
      bresp_o  = current.resp;
      bvalid_o = 1'b1;
    end else begin
      rid_o = '0;
      rdata_o = (current.resp == BUS_RESP_OKAY) ? read_word(current.addr & ~32'(STRB_W - 1)) :
          ERROR_DATA;
      rresp_o = current.resp;
      rlast_o = 1'b1;
      rvalid_o = 1'b1;
    end
  endtask

  initial begin
    bid_o   = '0;
    bresp_o = BUS_RESP_OKAY;
    rid_o   = '0;
    rdata_o = '0;
    rresp_o = BUS_RESP_OKAY;
    go_idle();
    forever begin
      logic ar_fire;
      logic aw_fire;
      logic w_fire;

      @(posedge clk_i);
      if (!rst_ni) begin
        check_reset_quiet();
        #1 go_idle();
        continue;
      end
      in_reset = 1'b0;
      ar_fire  = arvalid_i && arready_o;
      aw_fire  = awvalid_i && awready_o;
      w_fire   = wvalid_i && wready_o;

      case (state)
        BUS_IDLE: begin
          if (ar_fire && (aw_fire || w_fire)) begin
            protocol_error("a read and a write presented together");
          end
          if (ar_fire) begin
            check_address("read", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i,
                          arcache_i, arprot_i);
            current = '{
                write: 1'b0,
                addr: araddr_i,
                size: arsize_i,
                prot: arprot_i,
                resp: response(araddr_i),
                cycle: now(),
                epoch: epoch_i,
                default: '0
            };
            #1 start_wait();
            if (remaining == 0) respond();
          end else if (aw_fire || w_fire) begin
            if (aw_fire) begin
              check_address("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i,
                            awcache_i, awprot_i);
              current = '{
                  write: 1'b1,
                  addr: awaddr_i,
                  size: awsize_i,
                  prot: awprot_i,
                  resp: response(awaddr_i),
                  cycle: now(),
                  epoch: epoch_i,
                  default: '0
              };
            end
            if (aw_fire && w_fire) begin
              start_write();
              #1 start_wait();
              if (remaining == 0) respond();
            end else begin
              protocol_error($sformatf(
                             "%s presented without %s",
                             aw_fire ? "awvalid" : "wvalid",
                             aw_fire ? "wvalid" : "awvalid"
                             ));
              if (w_fire) begin
                current.strb  = wstrb_i;
                current.wdata = wdata_i;
              end
              #1;
              state     = aw_fire ? BUS_WAIT_DATA : BUS_WAIT_ADDR;
              arready_o = 1'b0;
              awready_o = !aw_fire;
              wready_o  = aw_fire;
            end
          end
        end
        // Only after an error above: the other half of a write
        BUS_WAIT_DATA: begin
          if (w_fire) begin
            start_write();
            #1 start_wait();
            if (remaining == 0) respond();
          end
        end
        BUS_WAIT_ADDR: begin
          if (aw_fire) begin
            check_address("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i,
                          awcache_i, awprot_i);
            current.write = 1'b1;
            current.addr  = awaddr_i;
            current.size  = awsize_i;
            current.prot  = awprot_i;
            current.resp  = response(awaddr_i);
            current.cycle = now();
            current.epoch = epoch_i;
            #1 start_wait();
            if (remaining == 0) respond();
          end
        end
        BUS_WAIT: begin
          if (arvalid_i || awvalid_i || wvalid_i) begin
            protocol_error("a second access presented while one is outstanding");
          end
          remaining--;
          if (remaining == 0) #1 respond();
        end
        BUS_RESPOND: begin
          if (arvalid_i || awvalid_i || wvalid_i) begin
            protocol_error("a second access presented while one is outstanding");
          end
          if ((current.write && bready_i) || (!current.write && rready_i)) begin
            current.response = now();
            log_done.push_back(current);
            access_count++;
            #1 go_idle();
          end
        end
        default: ;
      endcase
    end
  end

  // Nothing may be left open when the program ends
  function automatic bit busy();
    return state != BUS_IDLE;
  endfunction

  // Handshake rules on the master's side
  property valid_held(logic valid, logic ready);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid;
  endproperty

  property payload_stable(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> $stable(
        payload
    );
  endproperty

  assert property (valid_held(awvalid_i, awready_o))
  else $error("axi responder: awvalid dropped before awready");
  assert property (valid_held(wvalid_i, wready_o))
  else $error("axi responder: wvalid dropped before wready");
  assert property (valid_held(arvalid_i, arready_o))
  else $error("axi responder: arvalid dropped before arready");
  assert property (payload_stable(
      awvalid_i, awready_o, 64'({awaddr_i, awlen_i, awsize_i, awburst_i, awprot_i})
  ))
  else $error("axi responder: write address changed while waiting");
  assert property (payload_stable(
      arvalid_i, arready_o, 64'({araddr_i, arlen_i, arsize_i, arburst_i, arprot_i})
  ))
  else $error("axi responder: read address changed while waiting");
  assert property (payload_stable(wvalid_i, wready_o, 64'({wdata_i, wstrb_i, wlast_i})))
  else $error("axi responder: write data changed while waiting");

endmodule
