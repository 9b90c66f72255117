// Gate-level run of the synthesized chip. The program goes in and tohost comes
// back through the AXI slave port, so nothing inside the netlist is touched.
// Every control output must be known from reset on, and the lockstep error
// low.
`timescale 1ns / 1ps
module ams_gates_tb;

  localparam int unsigned NUM_IRQ = 64;
  localparam int unsigned S_AXI_ID_W = 4;
  localparam logic [31:0] TOHOST_ADDR = 32'h8010_7FF8;
  localparam logic [31:0] BOOT_ADDR = 32'h8000_0000;
  localparam int unsigned INIT_CYCLES = 4200;
  localparam int unsigned POLL_CYCLES = 1000;
  localparam int unsigned MAX_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic core_rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned error_count = 0;
  bit checking = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Chip ports
  logic [NUM_IRQ-1:0] irq = '0;

  logic m_awvalid, m_awready;
  logic [0:0] m_awid;
  logic [31:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_wvalid, m_wready;
  logic [31:0] m_wdata;
  logic [3:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid, m_bready;
  logic [0:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid, m_arready;
  logic [0:0] m_arid;
  logic [31:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic m_rvalid, m_rready;
  logic [0:0] m_rid;
  logic [31:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  logic s_awvalid = 1'b0, s_awready;
  logic [S_AXI_ID_W-1:0] s_awid = '0;
  logic [31:0] s_awaddr = '0;
  logic [7:0] s_awlen = '0;
  logic [2:0] s_awsize = 3'd3;
  logic [1:0] s_awburst = 2'd1;
  logic s_awlock = 1'b0;
  logic [3:0] s_awcache = '0;
  logic [2:0] s_awprot = '0;
  logic s_wvalid = 1'b0, s_wready;
  logic [63:0] s_wdata = '0;
  logic [7:0] s_wstrb = '0;
  logic s_wlast = 1'b0;
  logic s_bvalid, s_bready = 1'b0;
  logic [S_AXI_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid = 1'b0, s_arready;
  logic [S_AXI_ID_W-1:0] s_arid = '0;
  logic [31:0] s_araddr = '0;
  logic [7:0] s_arlen = '0;
  logic [2:0] s_arsize = 3'd3;
  logic [1:0] s_arburst = 2'd1;
  logic s_arlock = 1'b0;
  logic [3:0] s_arcache = '0;
  logic [2:0] s_arprot = '0;
  logic s_rvalid, s_rready = 1'b0;
  logic [S_AXI_ID_W-1:0] s_rid;
  logic [63:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  logic dbg_halted, dbg_running, dbg_havereset;
  logic [31:0] dbg_reg_rdata;
  logic dbg_reg_done, dbg_reg_error;
  logic sleep, ecc_uncorrectable;
  logic lockstep_error, lockstep_test_fail;
  logic [7:0] lockstep_groups;

  ams_top dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .core_rst_ni           (core_rst_n),
      .boot_addr_i           (BOOT_ADDR),
      .hart_id_i             (32'd0),
      .irq_i                 (irq),
      .m_axi_awvalid_o       (m_awvalid),
      .m_axi_awready_i       (m_awready),
      .m_axi_awid_o          (m_awid),
      .m_axi_awaddr_o        (m_awaddr),
      .m_axi_awlen_o         (m_awlen),
      .m_axi_awsize_o        (m_awsize),
      .m_axi_awburst_o       (m_awburst),
      .m_axi_awlock_o        (m_awlock),
      .m_axi_awcache_o       (m_awcache),
      .m_axi_awprot_o        (m_awprot),
      .m_axi_wvalid_o        (m_wvalid),
      .m_axi_wready_i        (m_wready),
      .m_axi_wdata_o         (m_wdata),
      .m_axi_wstrb_o         (m_wstrb),
      .m_axi_wlast_o         (m_wlast),
      .m_axi_bvalid_i        (m_bvalid),
      .m_axi_bready_o        (m_bready),
      .m_axi_bid_i           (m_bid),
      .m_axi_bresp_i         (m_bresp),
      .m_axi_arvalid_o       (m_arvalid),
      .m_axi_arready_i       (m_arready),
      .m_axi_arid_o          (m_arid),
      .m_axi_araddr_o        (m_araddr),
      .m_axi_arlen_o         (m_arlen),
      .m_axi_arsize_o        (m_arsize),
      .m_axi_arburst_o       (m_arburst),
      .m_axi_arlock_o        (m_arlock),
      .m_axi_arcache_o       (m_arcache),
      .m_axi_arprot_o        (m_arprot),
      .m_axi_rvalid_i        (m_rvalid),
      .m_axi_rready_o        (m_rready),
      .m_axi_rid_i           (m_rid),
      .m_axi_rdata_i         (m_rdata),
      .m_axi_rresp_i         (m_rresp),
      .m_axi_rlast_i         (m_rlast),
      .s_axi_awvalid_i       (s_awvalid),
      .s_axi_awready_o       (s_awready),
      .s_axi_awid_i          (s_awid),
      .s_axi_awaddr_i        (s_awaddr),
      .s_axi_awlen_i         (s_awlen),
      .s_axi_awsize_i        (s_awsize),
      .s_axi_awburst_i       (s_awburst),
      .s_axi_awlock_i        (s_awlock),
      .s_axi_awcache_i       (s_awcache),
      .s_axi_awprot_i        (s_awprot),
      .s_axi_wvalid_i        (s_wvalid),
      .s_axi_wready_o        (s_wready),
      .s_axi_wdata_i         (s_wdata),
      .s_axi_wstrb_i         (s_wstrb),
      .s_axi_wlast_i         (s_wlast),
      .s_axi_bvalid_o        (s_bvalid),
      .s_axi_bready_i        (s_bready),
      .s_axi_bid_o           (s_bid),
      .s_axi_bresp_o         (s_bresp),
      .s_axi_arvalid_i       (s_arvalid),
      .s_axi_arready_o       (s_arready),
      .s_axi_arid_i          (s_arid),
      .s_axi_araddr_i        (s_araddr),
      .s_axi_arlen_i         (s_arlen),
      .s_axi_arsize_i        (s_arsize),
      .s_axi_arburst_i       (s_arburst),
      .s_axi_arlock_i        (s_arlock),
      .s_axi_arcache_i       (s_arcache),
      .s_axi_arprot_i        (s_arprot),
      .s_axi_rvalid_o        (s_rvalid),
      .s_axi_rready_i        (s_rready),
      .s_axi_rid_o           (s_rid),
      .s_axi_rdata_o         (s_rdata),
      .s_axi_rresp_o         (s_rresp),
      .s_axi_rlast_o         (s_rlast),
      .dbg_halt_req_i        (1'b0),
      .dbg_resume_req_i      (1'b0),
      .dbg_halted_o          (dbg_halted),
      .dbg_running_o         (dbg_running),
      .dbg_havereset_o       (dbg_havereset),
      .dbg_ackhavereset_i    (1'b0),
      .dbg_reg_req_i         (1'b0),
      .dbg_reg_we_i          (1'b0),
      .dbg_reg_regno_i       (16'd0),
      .dbg_reg_wdata_i       (32'd0),
      .dbg_reg_rdata_o       (dbg_reg_rdata),
      .dbg_reg_done_o        (dbg_reg_done),
      .dbg_reg_error_o       (dbg_reg_error),
      .sleep_o               (sleep),
      .ecc_uncorrectable_o   (ecc_uncorrectable),
      .lockstep_error_o      (lockstep_error),
      .lockstep_groups_o     (lockstep_groups),
      .lockstep_clear_i      (1'b0),
      .lockstep_test_i       (1'b0),
      .lockstep_test_fail_o  (lockstep_test_fail)
  );

  // Peripheral bus: every access is answered OKAY with zero data
  int unsigned peripheral_accesses = 0;
  logic m_write_open = 1'b0;

  assign m_awready = !m_write_open;
  assign m_wready = 1'b1;
  assign m_bid = '0;
  assign m_bresp = '0;
  assign m_arready = !m_rvalid;
  assign m_rid = '0;
  assign m_rdata = '0;
  assign m_rresp = '0;
  assign m_rlast = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_write_open <= 1'b0;
      m_bvalid <= 1'b0;
      m_rvalid <= 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        m_write_open <= 1'b1;
        peripheral_accesses++;
      end
      if (m_write_open && m_wvalid) begin
        m_write_open <= 1'b0;
        m_bvalid <= 1'b1;
      end else if (m_bvalid && m_bready) begin
        m_bvalid <= 1'b0;
      end
      if (m_arvalid && m_arready) begin
        m_rvalid <= 1'b1;
        peripheral_accesses++;
      end else if (m_rvalid && m_rready) begin
        m_rvalid <= 1'b0;
      end
    end
  end

  // Control outputs must be known from reset on
  always @(negedge clk) begin
    if (checking) begin
      if ($isunknown({m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready})) begin
        error_count++;
        $error("ams_gates_tb: unknown master control output in cycle %0d", cycle);
      end
      if ($isunknown({s_awready, s_wready, s_bvalid, s_arready, s_rvalid})) begin
        error_count++;
        $error("ams_gates_tb: unknown slave control output in cycle %0d", cycle);
      end
      if ($isunknown({dbg_halted, dbg_running, dbg_havereset, dbg_reg_done, dbg_reg_error})) begin
        error_count++;
        $error("ams_gates_tb: unknown debug control output in cycle %0d", cycle);
      end
      if ($isunknown({sleep, ecc_uncorrectable})) begin
        error_count++;
        $error("ams_gates_tb: unknown sleep or ECC output in cycle %0d", cycle);
      end
      if (lockstep_error !== 1'b0) begin
        error_count++;
        $error("ams_gates_tb: lockstep error %b in cycle %0d", lockstep_error, cycle);
      end
      if (m_wvalid === 1'b1 && $isunknown({m_wdata, m_wstrb, m_wlast})) begin
        error_count++;
        $error("ams_gates_tb: unknown write data on the peripheral bus in cycle %0d", cycle);
      end
      if (s_rvalid === 1'b1 && $isunknown({s_rresp, s_rlast})) begin
        error_count++;
        $error("ams_gates_tb: unknown read response on the slave port in cycle %0d", cycle);
      end
      if (error_count > 20) $fatal(1, "ams_gates_tb: too many errors");
    end
  end

  // Slave port accesses, one beat each
  task automatic slave_write(logic [31:0] addr, logic [63:0] data);
    @(negedge clk);
    s_awaddr = addr;
    s_awvalid = 1'b1;
    s_wdata = data;
    s_wstrb = 8'hFF;
    s_wlast = 1'b1;
    s_wvalid = 1'b1;
    s_bready = 1'b1;
    fork
      begin
        do @(posedge clk); while (s_awready !== 1'b1);
        @(negedge clk) s_awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (s_wready !== 1'b1);
        @(negedge clk) s_wvalid = 1'b0;
      end
    join
    while (s_bvalid !== 1'b1) @(negedge clk);
    if (s_bresp !== 2'b00) begin
      error_count++;
      $error("ams_gates_tb: write to %08h answered %b", addr, s_bresp);
    end
    @(negedge clk) s_bready = 1'b0;
  endtask

  task automatic slave_read(logic [31:0] addr, output logic [63:0] data);
    @(negedge clk);
    s_araddr = addr;
    s_arvalid = 1'b1;
    s_rready = 1'b1;
    do @(posedge clk); while (s_arready !== 1'b1);
    @(negedge clk) s_arvalid = 1'b0;
    while (s_rvalid !== 1'b1) @(negedge clk);
    data = s_rdata;
    if (s_rresp !== 2'b00) begin
      error_count++;
      $error("ams_gates_tb: read of %08h answered %b", addr, s_rresp);
    end
    @(negedge clk) s_rready = 1'b0;
  endtask

  // Program image from objcopy's Verilog hex, gathered into 64-bit words
  logic [63:0] image[logic [31:0]];

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  function automatic void read_image(string path);
    int file;
    string line;
    logic [31:0] addr;
    int digit;
    int value;
    int digits;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "ams_gates_tb: cannot open %s", path);
    addr = '0;
    while ($fgets(line, file)) begin
      if (line.len() > 0 && line[0] == "@") begin
        addr = '0;
        for (int i = 1; i < line.len(); i++) begin
          digit = hex_digit(line[i]);
          if (digit >= 0) addr = {addr[27:0], 4'(digit)};
        end
        continue;
      end
      value = 0;
      digits = 0;
      for (int i = 0; i <= line.len(); i++) begin
        digit = (i < line.len()) ? hex_digit(line[i]) : -1;
        if (digit >= 0) begin
          value = value * 16 + digit;
          digits++;
        end else if (digits == 2) begin
          if (!image.exists({addr[31:3], 3'b000})) image[{addr[31:3], 3'b000}] = '0;
          image[{addr[31:3], 3'b000}][8*addr[2:0]+:8] = 8'(value);
          addr++;
          value = 0;
          digits = 0;
        end else if (digits != 0) begin
          $fatal(1, "ams_gates_tb: bad byte in %s: %s", path, line);
        end
      end
    end
    $fclose(file);
  endfunction

  // Reset, initializer, program load through the slave port, hart release,
  // then tohost polled until the program ends
  initial begin
    string hex_path;
    logic [63:0] tohost;
    int unsigned start_cycle;

    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "ams_gates_tb: no +hex=FILE");
    read_image(hex_path);

    repeat (2) @(negedge clk);
    checking = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);

    foreach (image[addr]) slave_write(addr, image[addr]);
    $display("ams_gates_tb: %0d words loaded through the slave port by cycle %0d", image.size(),
             cycle);

    @(negedge clk) core_rst_n = 1'b1;
    start_cycle = cycle;
    tohost = '0;
    while (tohost[31:0] == 32'd0 && cycle - start_cycle < MAX_CYCLES) begin
      repeat (POLL_CYCLES) @(negedge clk);
      slave_read(TOHOST_ADDR, tohost);
      if ($isunknown(tohost[31:0])) begin
        error_count++;
        $error("ams_gates_tb: tohost unknown in cycle %0d", cycle);
        break;
      end
    end

    if (tohost[31:0] == 32'd0) begin
      error_count++;
      $error("ams_gates_tb: no tohost write within %0d cycles", MAX_CYCLES);
    end else if (tohost[31:0] != 32'd1) begin
      error_count++;
      $error("ams_gates_tb: the program failed with code %0d", tohost[31:0]);
    end
    $display("ams_gates_tb: tohost %0d in cycle %0d, %0d peripheral accesses", tohost[31:0],
             cycle, peripheral_accesses);
    if (error_count == 0) $display("ams_gates_tb: PASS");
    else $fatal(1, "ams_gates_tb: FAIL, %0d errors", error_count);
    $finish;
  end

endmodule
