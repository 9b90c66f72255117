// Peripheral bus model on the AXI4 master port
module ams_tb_axi_responder #(
    parameter int unsigned ID_W   = 1,
    parameter int unsigned DATA_W = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [    ID_W-1:0] awid_i,
    input  logic [        31:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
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
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic [    ID_W-1:0] rid_o,
    output logic [  DATA_W-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // Sparse byte memory; unwritten bytes read as a pattern of their address
  byte unsigned memory[int unsigned];

  // Bus errors for [error_base, error_last]; a random ready delay up to
  // max_delay cycles on every channel
  int unsigned error_base;
  int unsigned error_last;
  int unsigned max_delay;
  int unsigned write_count;
  int unsigned read_count;

  initial begin
    error_base  = 32'hFFFF_FFFF;
    error_last  = 32'h0;
    max_delay   = 0;
    write_count = 0;
    read_count  = 0;
    void'($value$plusargs("axi_error_base=%h", error_base));
    void'($value$plusargs("axi_error_last=%h", error_last));
    void'($value$plusargs("axi_delay=%d", max_delay));
  end

  function automatic byte unsigned read_byte(int unsigned addr);
    if (memory.exists(addr)) return memory[addr];
    return addr[7:0] ^ 8'hA5;
  endfunction

  function automatic logic [1:0] response(int unsigned addr);
    return (addr >= error_base && addr <= error_last) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic int unsigned beat_address(
      int unsigned start, int unsigned beat, logic [2:0] size, logic [7:0] len, logic [1:0] burst);
    int unsigned bytes;
    int unsigned span;
    int unsigned aligned;

    bytes = 1 << size;
    if (burst == BURST_FIXED) return start;
    aligned = start & ~(bytes - 1);
    if (burst == BURST_WRAP) begin
      span = bytes * (32'(len) + 1);
      return (start & ~(span - 1)) + ((start + beat * bytes) & (span - 1));
    end
    return (beat == 0) ? start : aligned + beat * bytes;
  endfunction

  // Outputs change 1 ns after a clock edge, well clear of the sampling edge
  task automatic random_wait();
    if (max_delay > 0) repeat ($urandom_range(max_delay, 0)) @(posedge clk_i);
    #1;
  endtask

  // Write channel: one burst at a time
  initial begin
    awready_o = 1'b0;
    wready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = RESP_OKAY;
    forever begin
      logic        [ID_W-1:0] id;
      logic        [    31:0] addr;
      logic        [     7:0] len;
      logic        [     2:0] size;
      logic        [     1:0] burst;
      logic        [     1:0] resp;
      int unsigned            beat_addr;

      @(posedge clk_i);
      if (!rst_ni || !awvalid_i) continue;
      random_wait();
      awready_o = 1'b1;
      @(posedge clk_i);
      id = awid_i;
      addr = awaddr_i;
      len = awlen_i;
      size = awsize_i;
      burst = awburst_i;
      #1 awready_o = 1'b0;

      resp = RESP_OKAY;
      for (int beat = 0; beat <= len; beat++) begin
        random_wait();
        wready_o = 1'b1;
        do @(posedge clk_i); while (!wvalid_i);
        beat_addr = beat_address(addr, beat, size, len, burst);
        if (response(beat_addr) != RESP_OKAY) resp = response(beat_addr);
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (wstrb_i[lane] && response(beat_addr) == RESP_OKAY) begin
            memory[(beat_addr&~(STRB_W-1))+lane] = wdata_i[8*lane+:8];
          end
        end
        if (wlast_i !== (beat == int'(len)))
          $error("axi responder: wlast %0b on beat %0d of %0d", wlast_i, beat, len + 1);
        #1 wready_o = 1'b0;
      end
      write_count++;

      random_wait();
      bid_o = id;
      bresp_o = resp;
      bvalid_o = 1'b1;
      do @(posedge clk_i); while (!bready_i);
      #1 bvalid_o = 1'b0;
    end
  end

  // Read channel: one burst at a time
  initial begin
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = RESP_OKAY;
    rlast_o = 1'b0;
    forever begin
      logic        [ID_W-1:0] id;
      logic        [    31:0] addr;
      logic        [     7:0] len;
      logic        [     2:0] size;
      logic        [     1:0] burst;
      int unsigned            beat_addr;

      @(posedge clk_i);
      if (!rst_ni || !arvalid_i) continue;
      random_wait();
      arready_o = 1'b1;
      @(posedge clk_i);
      id = arid_i;
      addr = araddr_i;
      len = arlen_i;
      size = arsize_i;
      burst = arburst_i;
      #1 arready_o = 1'b0;

      for (int beat = 0; beat <= len; beat++) begin
        random_wait();
        beat_addr = beat_address(addr, beat, size, len, burst);
        rid_o = id;
        for (int lane = 0; lane < STRB_W; lane++) begin
          rdata_o[8*lane+:8] = read_byte((beat_addr & ~(STRB_W - 1)) + lane);
        end
        rresp_o  = response(beat_addr);
        rlast_o  = (beat == int'(len));
        rvalid_o = 1'b1;
        do @(posedge clk_i); while (!rready_i);
        #1 rvalid_o = 1'b0;
        rlast_o = 1'b0;
      end
      read_count++;
    end
  end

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
      awvalid_i, awready_o, 64'({awaddr_i, awlen_i, awsize_i, awburst_i})
  ))
  else $error("axi responder: write address changed while waiting");
  assert property (payload_stable(
      arvalid_i, arready_o, 64'({araddr_i, arlen_i, arsize_i, arburst_i})
  ))
  else $error("axi responder: read address changed while waiting");
  assert property (payload_stable(wvalid_i, wready_o, 64'({wdata_i, wstrb_i, wlast_i})))
  else $error("axi responder: write data changed while waiting");

endmodule
