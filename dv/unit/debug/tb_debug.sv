// Debug support of the hart, driven by a small debug-module model
module tb_debug;
  import ams_pkg::*;
  import ams_secded_pkg::*;

  localparam logic [31:0] BOOT_ADDR = ITCM_BASE;
  localparam logic [31:0] HANDLER_ADDR = ITCM_BASE + 32'h80;
  localparam logic [31:0] EBREAK_ADDR = ITCM_BASE + 32'h40;
  localparam logic [31:0] DIVIDE_ADDR = ITCM_BASE + 32'h60;
  localparam logic [31:0] VECTOR_BASE = ITCM_BASE + 32'h100;
  localparam logic [31:0] IRQ_HANDLER_ADDR = ITCM_BASE + 32'h180;

  // Latencies the debug description gives, counted from the cycle in which
  // the debug module raises the request
  localparam int unsigned HALT_LATENCY = 2;
  localparam int unsigned RESUME_LATENCY = 2;
  localparam int unsigned FIRST_COMMIT_LATENCY = 8;
  localparam int unsigned STEP_LATENCY = 10;
  localparam int unsigned REG_LATENCY = 2;

  localparam logic [15:0] REGNO_GPR = 16'h1000;

  logic                              clk;
  logic        [NUM_IRQ_DEFAULT-1:0] irq;
  logic                              rst_n;
  logic                              core_rst_n;
  logic                              halt_req;
  logic                              resume_req;
  logic                              halted;
  logic                              running;
  logic                              havereset;
  logic                              ackhavereset;
  logic                              reg_req;
  logic                              reg_we;
  logic        [               15:0] reg_regno;
  logic        [               31:0] reg_wdata;
  logic        [               31:0] reg_rdata;
  logic                              reg_done;
  logic                              reg_error;

  int unsigned                       cycle;
  int unsigned                       errors;
  int unsigned                       checks;

  ams_top dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_rst_ni        (core_rst_n),
      .boot_addr_i        (BOOT_ADDR),
      .hart_id_i          (32'd0),
      .irq_i              (irq),
      .m_axi_awvalid_o    (),
      .m_axi_awready_i    ('0),
      .m_axi_awid_o       (),
      .m_axi_awaddr_o     (),
      .m_axi_awlen_o      (),
      .m_axi_awsize_o     (),
      .m_axi_awburst_o    (),
      .m_axi_awlock_o     (),
      .m_axi_awcache_o    (),
      .m_axi_awprot_o     (),
      .m_axi_wvalid_o     (),
      .m_axi_wready_i     ('0),
      .m_axi_wdata_o      (),
      .m_axi_wstrb_o      (),
      .m_axi_wlast_o      (),
      .m_axi_bvalid_i     ('0),
      .m_axi_bready_o     (),
      .m_axi_bid_i        ('0),
      .m_axi_bresp_i      ('0),
      .m_axi_arvalid_o    (),
      .m_axi_arready_i    ('0),
      .m_axi_arid_o       (),
      .m_axi_araddr_o     (),
      .m_axi_arlen_o      (),
      .m_axi_arsize_o     (),
      .m_axi_arburst_o    (),
      .m_axi_arlock_o     (),
      .m_axi_arcache_o    (),
      .m_axi_arprot_o     (),
      .m_axi_rvalid_i     ('0),
      .m_axi_rready_o     (),
      .m_axi_rid_i        ('0),
      .m_axi_rdata_i      ('0),
      .m_axi_rresp_i      ('0),
      .m_axi_rlast_i      ('0),
      .s_axi_awvalid_i    ('0),
      .s_axi_awready_o    (),
      .s_axi_awid_i       ('0),
      .s_axi_awaddr_i     ('0),
      .s_axi_awlen_i      ('0),
      .s_axi_awsize_i     ('0),
      .s_axi_awburst_i    ('0),
      .s_axi_awlock_i     ('0),
      .s_axi_awcache_i    ('0),
      .s_axi_awprot_i     ('0),
      .s_axi_wvalid_i     ('0),
      .s_axi_wready_o     (),
      .s_axi_wdata_i      ('0),
      .s_axi_wstrb_i      ('0),
      .s_axi_wlast_i      ('0),
      .s_axi_bvalid_o     (),
      .s_axi_bready_i     ('0),
      .s_axi_bid_o        (),
      .s_axi_bresp_o      (),
      .s_axi_arvalid_i    ('0),
      .s_axi_arready_o    (),
      .s_axi_arid_i       ('0),
      .s_axi_araddr_i     ('0),
      .s_axi_arlen_i      ('0),
      .s_axi_arsize_i     ('0),
      .s_axi_arburst_i    ('0),
      .s_axi_arlock_i     ('0),
      .s_axi_arcache_i    ('0),
      .s_axi_arprot_i     ('0),
      .s_axi_rvalid_o     (),
      .s_axi_rready_i     ('0),
      .s_axi_rid_o        (),
      .s_axi_rdata_o      (),
      .s_axi_rresp_o      (),
      .s_axi_rlast_o      (),
      .dbg_halt_req_i     (halt_req),
      .dbg_resume_req_i   (resume_req),
      .dbg_halted_o       (halted),
      .dbg_running_o      (running),
      .dbg_havereset_o    (havereset),
      .dbg_ackhavereset_i (ackhavereset),
      .dbg_reg_req_i      (reg_req),
      .dbg_reg_we_i       (reg_we),
      .dbg_reg_regno_i    (reg_regno),
      .dbg_reg_wdata_i    (reg_wdata),
      .dbg_reg_rdata_o    (reg_rdata),
      .dbg_reg_done_o     (reg_done),
      .dbg_reg_error_o    (reg_error),
      .sleep_o            (),
      .ecc_uncorrectable_o(),
      .lockstep_error_o    (),
      .lockstep_groups_o   (),
      .lockstep_clear_i    (1'b0),
      .lockstep_test_i     (1'b0),
      .lockstep_test_fail_o()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // First commit after each resume
  int unsigned        resume_cycle;
  int unsigned        first_commit_cycle;
  logic        [31:0] first_commit_pc;
  bit                 first_commit_seen;

  always @(posedge clk) begin
    if (rst_n && dut.commit_trace.lane0.valid && !first_commit_seen) begin
      first_commit_seen  <= 1'b1;
      first_commit_cycle <= cycle;
      first_commit_pc    <= dut.commit_trace.lane0.pc;
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_debug: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Program: encodings and backdoor load
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] addi(int rd, int rs1, int imm);
    return {12'(imm), 5'(rs1), 3'b000, 5'(rd), 7'b0010011};
  endfunction

  function automatic logic [31:0] jal(int rd, int offset);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), 7'b1101111};
  endfunction

  function automatic logic [31:0] div(int rd, int rs1, int rs2);
    return {7'b0000001, 5'(rs2), 5'(rs1), 3'b100, 5'(rd), 7'b0110011};
  endfunction

  localparam logic [31:0] EBREAK = 32'h0010_0073;
  localparam logic [31:0] MRET = 32'h3020_0073;

  logic [31:0] program_words[logic [31:0]];

  function automatic logic [SECDED_WORD_W-1:0] encode(logic [63:0] data);
    logic [SECDED_CHECK_W-1:0] check_bits;
    check_bits = '0;
    for (int i = 0; i < SECDED_DATA_W; i++) begin
      if (data[i]) check_bits ^= SECDED_COLUMN[i];
    end
    return {check_bits, data};
  endfunction

  task automatic load_program();
    logic [31:0] base;
    logic [63:0] data;
    int unsigned word;

    // Loop: x5 counts up, x6 by threes
    program_words[BOOT_ADDR+32'h00] = addi(5, 0, 0);
    program_words[BOOT_ADDR+32'h04] = addi(6, 0, 0);
    program_words[BOOT_ADDR+32'h08] = addi(5, 5, 1);
    program_words[BOOT_ADDR+32'h0C] = addi(6, 6, 3);
    program_words[BOOT_ADDR+32'h10] = jal(0, -8);
    program_words[EBREAK_ADDR] = EBREAK;
    program_words[DIVIDE_ADDR+32'h0] = div(8, 9, 10);
    program_words[DIVIDE_ADDR+32'h4] = addi(11, 11, 1);
    program_words[DIVIDE_ADDR+32'h8] = jal(0, -8);
    program_words[HANDLER_ADDR] = jal(0, 0);

    // Interrupt source 0: its handler counts in x12
    program_words[VECTOR_BASE] = IRQ_HANDLER_ADDR;
    program_words[IRQ_HANDLER_ADDR] = addi(12, 12, 1);
    program_words[IRQ_HANDLER_ADDR+4] = MRET;

    for (base = ITCM_BASE; base < ITCM_BASE + 32'h200; base += 8) begin
      data = {
        program_words.exists(base + 4) ? program_words[base+4] : 32'h0,
        program_words.exists(base) ? program_words[base] : 32'h0
      };
      word = (base - ITCM_BASE) >> 3;
      if (word[0]) dut.u_itcm.u_ram_odd.backdoor_write(word >> 1, encode(data));
      else dut.u_itcm.u_ram_even.backdoor_write(word >> 1, encode(data));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Debug module model
  // ---------------------------------------------------------------------------

  task automatic reg_access(input bit write, input logic [15:0] regno, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int unsigned waited;

    @(negedge clk);
    reg_req   = 1'b1;
    reg_we    = write;
    reg_regno = regno;
    reg_wdata = wdata;
    waited    = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_done && waited < 20);
    check(reg_done, $sformatf("register access 0x%04h never finished", regno));
    check(waited == REG_LATENCY, $sformatf(
          "register access 0x%04h took %0d cycles, expected %0d", regno, waited, REG_LATENCY));
    rdata   = reg_rdata;
    error   = reg_error;
    reg_req = 1'b0;
    reg_we  = 1'b0;
  endtask

  task automatic read_reg(logic [15:0] regno, output logic [31:0] value);
    bit error;
    reg_access(1'b0, regno, '0, value, error);
    check(!error, $sformatf("read of 0x%04h failed", regno));
  endtask

  task automatic write_reg(logic [15:0] regno, logic [31:0] value);
    logic [31:0] unused;
    bit          error;
    reg_access(1'b1, regno, value, unused, error);
    check(!error, $sformatf("write of 0x%04h failed", regno));
  endtask

  task automatic expect_error(bit write, logic [15:0] regno);
    logic [31:0] value;
    bit          error;
    reg_access(write, regno, 32'h1234_5678, value, error);
    check(error, $sformatf("access to 0x%04h did not fail", regno));
  endtask

  function automatic logic [15:0] gpr(int index);
    return REGNO_GPR + 16'(index);
  endfunction

  task automatic halt_hart();
    int unsigned waited;

    @(negedge clk);
    halt_req = 1'b1;
    waited   = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!halted && waited < 100);
    check(halted && !running, "the hart did not halt");
    check(waited == HALT_LATENCY, $sformatf(
          "halt took %0d cycles, expected %0d", waited, HALT_LATENCY));
    halt_req = 1'b0;
  endtask

  // Resume and wait for the hart to leave debug mode; a step also waits
  // for it to halt again
  task automatic resume_hart(bit step, int unsigned expected_halt);
    int unsigned waited;

    @(negedge clk);
    resume_req        = 1'b1;
    resume_cycle      = cycle;
    first_commit_seen = 1'b0;
    waited            = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (halted && waited < 100);
    check(!halted && running, "the hart did not resume");
    check(waited == RESUME_LATENCY, $sformatf(
          "resume took %0d cycles, expected %0d", waited, RESUME_LATENCY));
    resume_req = 1'b0;
    if (step || (expected_halt != 0)) begin
      do begin
        @(negedge clk);
        waited++;
      end while (!halted && waited < 200);
      check(halted, "the hart did not halt after the step");
      if (expected_halt != 0) begin
        check(waited == expected_halt, $sformatf(
              "halted %0d cycles after the resume, expected %0d", waited, expected_halt));
      end
    end
  endtask

  function automatic logic [31:0] dcsr_of(int cause, int prv, bit step, bit ebreakm, bit ebreaku);
    return (32'd4 << 28) | (32'(ebreakm) << 15) | (32'(ebreaku) << 12) | (32'(cause) << 6) |
        (32'(step) << 2) | 32'(prv);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the loop program
  // ---------------------------------------------------------------------------

  logic [31:0] model_pc;
  logic [31:0] model_x5;
  logic [31:0] model_x6;

  function automatic void model_step();
    unique case (model_pc - BOOT_ADDR)
      32'h00: begin
        model_x5 = 0;
        model_pc += 4;
      end
      32'h04: begin
        model_x6 = 0;
        model_pc += 4;
      end
      32'h08: begin
        model_x5 += 1;
        model_pc += 4;
      end
      32'h0C: begin
        model_x6 += 3;
        model_pc += 4;
      end
      default: model_pc = BOOT_ADDR + 32'h08;
    endcase
  endfunction

  // Loop state after a halt at any point: dpc inside the loop, x6 three
  // times the x5 of the last finished iteration
  task automatic check_loop_state();
    logic [31:0] dpc;
    logic [31:0] x5;
    logic [31:0] x6;
    logic [31:0] done;

    read_reg(16'(CSR_DPC), dpc);
    read_reg(gpr(5), x5);
    read_reg(gpr(6), x6);
    check(dpc inside {BOOT_ADDR + 32'h08, BOOT_ADDR + 32'h0C, BOOT_ADDR + 32'h10}, $sformatf(
          "dpc %08h outside the loop", dpc));
    done = (dpc == BOOT_ADDR + 32'h0C) ? x5 - 1 : x5;
    check(x6 == 3 * done, $sformatf("x5 %0d and x6 %0d disagree at dpc %08h", x5, x6, dpc));
    model_pc = dpc;
    model_x5 = x5;
    model_x6 = x6;
  endtask

  task automatic step_and_check(int unsigned count);
    logic [31:0] dcsr;
    logic [31:0] dpc;
    logic [31:0] x5;
    logic [31:0] x6;

    for (int unsigned i = 0; i < count; i++) begin
      resume_hart(1'b1, STEP_LATENCY);
      check(first_commit_seen && (first_commit_cycle == resume_cycle + FIRST_COMMIT_LATENCY),
            $sformatf(
            "stepped instruction committed %0d cycles after the resume, expected %0d",
            first_commit_cycle - resume_cycle,
            FIRST_COMMIT_LATENCY
            ));
      model_step();
      read_reg(16'(CSR_DCSR), dcsr);
      read_reg(16'(CSR_DPC), dpc);
      read_reg(gpr(5), x5);
      read_reg(gpr(6), x6);
      check(dcsr == dcsr_of(4, 3, 1'b1, 1'b0, 1'b0), $sformatf("dcsr %08h after a step", dcsr));
      check(dpc == model_pc, $sformatf("step %0d: dpc %08h, expected %08h", i, dpc, model_pc));
      check(x5 == model_x5, $sformatf("step %0d: x5 %0d, expected %0d", i, x5, model_x5));
      check(x6 == model_x6, $sformatf("step %0d: x6 %0d, expected %0d", i, x6, model_x6));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    logic        [31:0] value;
    logic        [31:0] x5_before;
    logic        [31:0] x6_before;
    logic        [31:0] dpc_value;
    bit                 divide_done;
    int unsigned        seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle        = 0;
    errors       = 0;
    checks       = 0;
    rst_n        = 1'b0;
    core_rst_n   = 1'b0;
    halt_req     = 1'b0;
    resume_req   = 1'b0;
    ackhavereset = 1'b0;
    reg_req      = 1'b0;
    reg_we       = 1'b0;
    reg_regno    = '0;
    reg_wdata    = '0;
    irq          = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (dut.itcm_init_done && dut.dtcm_init_done);
    @(negedge clk);
    load_program();
    check(havereset, "havereset low after the reset");
    core_rst_n = 1'b1;
    repeat (10) @(negedge clk);

    // havereset until acknowledged
    ackhavereset = 1'b1;
    @(negedge clk);
    ackhavereset = 1'b0;
    @(negedge clk);
    check(!havereset, "havereset still high after the acknowledge");

    // Register access while running fails
    check(running && !halted, "the hart does not run");
    expect_error(1'b0, gpr(5));

    // Halt in the loop at random points
    for (int unsigned round = 0; round < 6; round++) begin
      repeat ($urandom_range(40, 5)) @(negedge clk);
      halt_hart();
      read_reg(16'(CSR_DCSR), value);
      check(value == dcsr_of(3, 3, 1'b0, 1'b0, 1'b0), $sformatf("dcsr %08h after a halt", value));
      check_loop_state();
      resume_hart(1'b0, 0);
      repeat (FIRST_COMMIT_LATENCY) @(negedge clk);
      check(
          first_commit_seen && (first_commit_cycle == resume_cycle + FIRST_COMMIT_LATENCY) &&
                (first_commit_pc == model_pc),
          $sformatf(
          "first commit after the resume at %08h in +%0d, expected %08h in +%0d",
          first_commit_pc,
          first_commit_cycle - resume_cycle,
          model_pc,
          FIRST_COMMIT_LATENCY
          ));
    end

    // Register writes are seen by the program
    halt_hart();
    check_loop_state();
    write_reg(gpr(5), 32'd1000);
    write_reg(gpr(6), 32'd3000);
    write_reg(16'(CSR_DPC), BOOT_ADDR + 32'h08);
    write_reg(gpr(0), 32'hFFFF_FFFF);
    read_reg(gpr(0), value);
    check(value == 0, "x0 took a write");
    write_reg(16'(CSR_DSCRATCH0), 32'hA5A5_0F0F);
    read_reg(16'(CSR_DSCRATCH0), value);
    check(value == 32'hA5A5_0F0F, $sformatf("dscratch0 reads %08h", value));
    read_reg(16'(CSR_MISA), value);
    check(value == MISA_VALUE, $sformatf("misa reads %08h", value));
    expect_error(1'b0, 16'(CSR_TSELECT));
    expect_error(1'b1, 16'(CSR_MVENDORID));
    expect_error(1'b0, 16'h2000);
    resume_hart(1'b0, 0);
    repeat (30) @(negedge clk);
    halt_hart();
    check_loop_state();
    check(model_x5 > 1000, $sformatf("x5 %0d did not count on from 1000", model_x5));

    // Single steps through the loop
    write_reg(16'(CSR_DCSR), dcsr_of(0, 3, 1'b1, 1'b0, 1'b0));
    step_and_check(8);
    write_reg(16'(CSR_DPC), BOOT_ADDR);
    model_pc = BOOT_ADDR;
    step_and_check(3);

    // ebreak enters debug mode with ebreakm, in M-mode
    write_reg(16'(CSR_DCSR), dcsr_of(0, 3, 1'b0, 1'b1, 1'b0));
    write_reg(16'(CSR_DPC), EBREAK_ADDR);
    resume_hart(1'b0, 0);
    repeat (20) @(negedge clk);
    check(halted, "ebreak with ebreakm did not halt");
    read_reg(16'(CSR_DCSR), value);
    check(value == dcsr_of(1, 3, 1'b0, 1'b1, 1'b0), $sformatf("dcsr %08h after ebreak", value));
    read_reg(16'(CSR_DPC), value);
    check(value == EBREAK_ADDR, $sformatf("dpc %08h after ebreak", value));

    // and in U-mode with ebreaku, where the halted hart still reaches
    // machine CSRs
    // U-mode fetches need a PMP entry: TOR over the whole space, RWX
    write_reg(16'(CSR_PMPADDR0), 32'h3FFF_FFFF);
    write_reg(16'(CSR_PMPCFG0), 32'h0F);
    write_reg(16'(CSR_DCSR), dcsr_of(0, 0, 1'b0, 1'b0, 1'b1));
    write_reg(16'(CSR_DPC), EBREAK_ADDR);
    resume_hart(1'b0, 0);
    repeat (20) @(negedge clk);
    check(halted, "ebreak with ebreaku did not halt");
    read_reg(16'(CSR_DCSR), value);
    check(value == dcsr_of(1, 0, 1'b0, 1'b0, 1'b1), $sformatf(
          "dcsr %08h after a U-mode ebreak", value));
    read_reg(16'(CSR_MSTATUS), value);

    // Without ebreakm it is the breakpoint exception
    write_reg(16'(CSR_MTVEC), HANDLER_ADDR);
    write_reg(16'(CSR_DCSR), dcsr_of(0, 3, 1'b0, 1'b0, 1'b0));
    write_reg(16'(CSR_DPC), EBREAK_ADDR);
    resume_hart(1'b0, 0);
    repeat (20) @(negedge clk);
    halt_hart();
    read_reg(16'(CSR_DPC), value);
    check(value == HANDLER_ADDR, $sformatf("dpc %08h in the handler", value));
    read_reg(16'(CSR_MCAUSE), value);
    check(value == 32'd3, $sformatf("mcause %08h after ebreak", value));
    read_reg(16'(CSR_MEPC), value);
    check(value == EBREAK_ADDR, $sformatf("mepc %08h after ebreak", value));
    read_reg(16'(CSR_MTVAL), value);
    check(value == EBREAK_ADDR, $sformatf("mtval %08h after ebreak", value));

    // Breakpoint comparator 2 entering debug mode: addi x6 at 0x0C does not
    // execute, and its partner at 0x08 does
    write_reg(16'(CSR_MBPADDR0) + 16'd2, BOOT_ADDR + 32'h0C);
    write_reg(16'(CSR_MBPCTRL), 32'h44);
    read_reg(16'(CSR_MBPCTRL), value);
    check(value == 32'h44, $sformatf("mbpctrl reads %08h", value));
    read_reg(gpr(5), x5_before);
    read_reg(gpr(6), x6_before);
    write_reg(16'(CSR_DPC), BOOT_ADDR + 32'h08);
    resume_hart(1'b0, 10);
    read_reg(16'(CSR_DCSR), value);
    check(value == dcsr_of(2, 3, 1'b0, 1'b0, 1'b0), $sformatf("dcsr %08h after a trigger", value));
    read_reg(16'(CSR_DPC), value);
    check(value == BOOT_ADDR + 32'h0C, $sformatf("dpc %08h after a trigger", value));
    read_reg(gpr(5), value);
    check(value == x5_before + 1, "the instruction before the breakpoint did not execute");
    read_reg(gpr(6), value);
    check(value == x6_before, "the instruction at the breakpoint executed");

    // The same comparator raising a breakpoint exception
    write_reg(16'(CSR_MBPCTRL), 32'h04);
    write_reg(16'(CSR_DPC), BOOT_ADDR + 32'h08);
    resume_hart(1'b0, 0);
    repeat (20) @(negedge clk);
    halt_hart();
    read_reg(16'(CSR_DPC), value);
    check(value == HANDLER_ADDR, $sformatf("dpc %08h after the breakpoint exception", value));
    read_reg(16'(CSR_MCAUSE), value);
    check(value == 32'd3, $sformatf("mcause %08h after the breakpoint exception", value));
    read_reg(16'(CSR_MEPC), value);
    check(value == BOOT_ADDR + 32'h0C, $sformatf("mepc %08h after the breakpoint exception", value
          ));
    read_reg(16'(CSR_MTVAL), value);
    check(value == BOOT_ADDR + 32'h0C, $sformatf("mtval %08h after the breakpoint exception", value
          ));
    write_reg(16'(CSR_MBPCTRL), 32'h0);

    // A halt abandons a running divide, which runs again after the resume
    write_reg(gpr(8), 32'd0);
    write_reg(gpr(9), 32'd100);
    write_reg(gpr(10), 32'd7);
    write_reg(16'(CSR_DPC), DIVIDE_ADDR);
    // Until the divide has finished once, a halt must find it abandoned at
    // its own pc. The last round waits long enough for it to finish.
    divide_done = 1'b0;
    for (int unsigned round = 0; round < 10; round++) begin
      resume_hart(1'b0, 0);
      repeat ((round == 9) ? 60 : $urandom_range(40, 1)) @(negedge clk);
      halt_hart();
      read_reg(16'(CSR_DPC), dpc_value);
      check(dpc_value inside {DIVIDE_ADDR, DIVIDE_ADDR + 32'h4, DIVIDE_ADDR + 32'h8}, $sformatf(
            "dpc %08h outside the divide loop", dpc_value));
      read_reg(gpr(8), value);
      if (divide_done) begin
        check(value == 32'd14, $sformatf("x8 %0d, expected 14", value));
      end else begin
        check((value == 32'd14) || ((value == 0) && (dpc_value == DIVIDE_ADDR)), $sformatf(
              "x8 %0d at dpc %08h: an unfinished divide must run again", value, dpc_value));
        divide_done = value == 32'd14;
      end
    end
    check(divide_done, "the divide never finished");

    // An interrupt that becomes pending while the hart is halted waits for
    // the resume, and a step does not take it
    write_reg(16'(CSR_DPC), BOOT_ADDR + 32'h08);
    write_reg(gpr(12), 32'd0);
    write_reg(gpr(5), 32'd0);
    write_reg(gpr(6), 32'd0);
    write_reg(16'(CSR_MIRQVEC), VECTOR_BASE);
    write_reg(16'(CSR_MIRQTRIG0), 32'h1);
    write_reg(16'(CSR_MIRQPRIO0), 32'h1);
    write_reg(16'(CSR_MIRQEN0), 32'h1);
    write_reg(16'(CSR_MIE), 32'h800);
    write_reg(16'(CSR_MSTATUS), 32'h8);
    irq[0] = 1'b1;
    repeat (30) @(negedge clk);
    check(halted, "the hart left debug mode on an interrupt");
    read_reg(16'(CSR_MIRQPEND0), value);
    check(value[0], "source 0 is not pending");
    read_reg(gpr(12), value);
    check(value == 0, "the interrupt handler ran while halted");
    read_reg(gpr(5), model_x5);
    read_reg(gpr(6), model_x6);
    model_pc = BOOT_ADDR + 32'h08;
    write_reg(16'(CSR_DCSR), dcsr_of(0, 3, 1'b1, 1'b0, 1'b0));
    step_and_check(2);
    read_reg(gpr(12), value);
    check(value == 0, "the interrupt was taken in a step");
    write_reg(16'(CSR_DCSR), dcsr_of(0, 3, 1'b0, 1'b0, 1'b0));
    resume_hart(1'b0, 0);
    repeat (60) @(negedge clk);
    halt_hart();
    read_reg(gpr(12), value);
    check(value == 1, $sformatf("the interrupt handler ran %0d times after the resume", value));
    read_reg(16'(CSR_MCAUSE), value);
    check(value == 32'h8000_000B, $sformatf("mcause %08h after the interrupt", value));
    check_loop_state();
    irq[0] = 1'b0;

    // A hart reset sets havereset again
    core_rst_n = 1'b0;
    repeat (5) @(negedge clk);
    check(havereset && !halted && !running, "hart reset did not set havereset");
    core_rst_n = 1'b1;
    repeat (10) @(negedge clk);
    check(running, "the hart did not restart");

    $display("tb_debug: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("tb_debug: PASS");
    else $fatal(1, "tb_debug: FAIL");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "tb_debug: time-out");
  end

endmodule
