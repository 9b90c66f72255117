// CSR file testbench: random accesses, traps, mret and chains against a model of the CSR rules
module tb_csr;
  import ams_pkg::*;
  import ams_fpu_pkg::*;

  localparam int unsigned PmpEntries = 16;
  localparam int unsigned ResetEvery = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                    en;
  logic                                    run;
  logic             [          31:0]       hart_id;
  logic                                    csr_valid;
  csr_op_e                                 csr_op;
  logic             [          11:0]       csr_addr;
  logic             [          31:0]       csr_operand;
  logic                                    csr_write;
  logic             [          31:0]       csr_rdata;
  logic                                    csr_illegal;
  logic                                    csr_refetch;
  logic                                    trap;
  logic                                    trap_interrupt;
  logic             [           4:0]       trap_cause;
  logic             [          31:0]       trap_epc;
  logic             [          31:0]       trap_tval;
  logic                                    mret;
  logic                                    chain;
  logic                                    vector_fault;
  logic             [          31:0]       mtvec;
  logic             [          31:0]       mepc;
  priv_e                                   priv;
  priv_e                                   data_priv;
  logic                                    mstatus_mie;
  logic                                    irq_enabled;
  logic                                    mret_irq_enabled;
  logic             [PmpEntries-1:0][ 7:0] pmp_cfg;
  logic             [PmpEntries-1:0][31:0] pmp_addr;
  logic             [           1:0]       retire_cnt;
  perf_events_t                            events;
  fpu_flags_t                              fflags_set;
  logic             [     FRM_W-1:0]       frm;
  fpu_flags_t                              fflags;
  logic                                    arb_slot_mode;
  logic             [           3:0]       slot_count;
  tcm_ecc_capture_t                        itcm_capture;
  tcm_ecc_capture_t                        dtcm_capture;
  logic                                    itcm_capture_clear;
  logic                                    dtcm_capture_clear;
  logic             [           3:0]       btic_index;
  logic                                    btic_tag_we;
  logic             [          31:0]       btic_tag_wdata;
  logic             [          31:0]       btic_tag_rdata;
  logic                                    irq_csr_valid;
  logic             [          31:0]       irq_csr_wdata;
  logic             [          31:0]       irq_csr_rdata;
  logic                                    irq_csr_hit;
  logic                                    irq_pending;

  ams_csr dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .en_i                (en),
      .run_i               (run),
      .hart_id_i           (hart_id),
      .csr_valid_i         (csr_valid),
      .csr_op_i            (csr_op),
      .csr_addr_i          (csr_addr),
      .csr_operand_i       (csr_operand),
      .csr_write_i         (csr_write),
      .csr_rdata_o         (csr_rdata),
      .csr_illegal_o       (csr_illegal),
      .csr_refetch_o       (csr_refetch),
      .trap_i              (trap),
      .trap_interrupt_i    (trap_interrupt),
      .trap_cause_i        (trap_cause),
      .trap_epc_i          (trap_epc),
      .trap_tval_i         (trap_tval),
      .mret_i              (mret),
      .chain_i             (chain),
      .vector_fault_i      (vector_fault),
      .mtvec_o             (mtvec),
      .mepc_o              (mepc),
      .priv_o              (priv),
      .data_priv_o         (data_priv),
      .mstatus_mie_o       (mstatus_mie),
      .irq_enabled_o       (irq_enabled),
      .mret_irq_enabled_o  (mret_irq_enabled),
      .pmp_cfg_o           (pmp_cfg),
      .pmp_addr_o          (pmp_addr),
      .retire_cnt_i        (retire_cnt),
      .events_i            (events),
      .fflags_set_i        (fflags_set),
      .frm_o               (frm),
      .fflags_o            (fflags),
      .arb_slot_mode_o     (arb_slot_mode),
      .slot_count_i        (slot_count),
      .itcm_capture_i      (itcm_capture),
      .dtcm_capture_i      (dtcm_capture),
      .itcm_capture_clear_o(itcm_capture_clear),
      .dtcm_capture_clear_o(dtcm_capture_clear),
      .btic_index_o        (btic_index),
      .btic_tag_we_o       (btic_tag_we),
      .btic_tag_wdata_o    (btic_tag_wdata),
      .btic_tag_rdata_i    (btic_tag_rdata),
      .irq_csr_valid_o     (irq_csr_valid),
      .irq_csr_wdata_o     (irq_csr_wdata),
      .irq_csr_rdata_i     (irq_csr_rdata),
      .irq_csr_hit_i       (irq_csr_hit),
      .irq_pending_i       (irq_pending)
  );

  // ---------------------------------------------------------------------------
  // Model of the CSR rules
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned priv;                 // 0 user, 3 machine
    bit          mie;
    bit          mpie;
    int unsigned mpp;
    bit          mprv;
    bit          meie;
    logic [31:0] mtvec;
    logic [31:0] mcounteren;
    logic [31:0] mcountinhibit;
    logic [31:0] mscratch;
    logic [31:0] mepc;
    logic [31:0] mcause;
    logic [31:0] mtval;
    bit          slot_mode;
    logic [3:0]  mbticsel;
    logic [31:0] mhartid;
    logic [7:0]  pmpcfg[PmpEntries];
    logic [31:0] pmpaddr[PmpEntries];
    logic [63:0] counter[7];           // 0 mcycle, 2 minstret, 3 to 6 events
    logic [4:0]  fflags;
    logic [2:0]  frm;
    logic [2:0]  mstack;               // PFRAME, FRAME, EN
  } model_t;

  model_t      model;
  int unsigned cycle_since_run;
  bit          started;

  task automatic model_reset();
    model.priv          = 3;
    model.mie           = 0;
    model.mpie          = 0;
    model.mpp           = 3;
    model.mprv          = 0;
    model.meie          = 0;
    model.mtvec         = 0;
    model.mcounteren    = 0;
    model.mcountinhibit = 0;
    model.mscratch      = 0;
    model.mepc          = 0;
    model.mcause        = 0;
    model.mtval         = 0;
    model.slot_mode     = 0;
    model.mbticsel      = 0;
    model.mhartid       = 0;
    for (int i = 0; i < PmpEntries; i++) begin
      model.pmpcfg[i]  = 0;
      model.pmpaddr[i] = 0;
    end
    for (int i = 0; i < 7; i++) model.counter[i] = 0;
    model.fflags = 0;
    model.frm = 0;
    model.mstack = 0;
    started = 0;
  endtask

  function automatic bit is_counter_index(int unsigned index);
    return index == 0 || (index >= 2 && index <= 6);
  endfunction

  // The interrupt controller's registers, as its csr_hit_o decodes them
  function automatic bit irq_register(logic [11:0] addr);
    return (addr >= 12'hBC0 && addr <= 12'hBC9) || (addr >= 12'hBD0 && addr <= 12'hBD7);
  endfunction

  // The range the CSR file forwards to the controller
  function automatic bit irq_range(logic [11:0] addr);
    return addr >= 12'hBC0 && addr <= 12'hBDF;
  endfunction

  // Existence, whatever the privilege. The controller's range exists where
  // the controller answers with a hit.
  function automatic bit model_exists(logic [11:0] addr);
    int unsigned a = 32'(addr);
    if (irq_range(addr)) return irq_csr_hit;
    if (a >= 'h001 && a <= 'h003) return 1;
    if (a inside {'h300, 'h301, 'h304, 'h305, 'h306, 'h310, 'h320, 'h340, 'h341, 'h342, 'h343,
                  'h344})
      return 1;
    if (a >= 'h323 && a <= 'h33F) return 1;
    if (a >= 'h3A0 && a <= 'h3A3) return 1;
    if (a >= 'h3B0 && a <= 'h3BF) return 1;
    if (a inside {'hB00, 'hB80, 'hC00, 'hC80}) return 1;
    if ((a >= 'hB02 && a <= 'hB1F) || (a >= 'hB82 && a <= 'hB9F)) return 1;
    if ((a >= 'hC02 && a <= 'hC1F) || (a >= 'hC82 && a <= 'hC9F)) return 1;
    if (a >= 'hF11 && a <= 'hF15) return 1;
    if (a inside {'h7C0, 'h7C1, 'h7C8, 'h7C9, 'h7D0, 'h7D1, 'h7D2, 'h7D3, 'hFC0}) return 1;
    return 0;
  endfunction

  // An mret would return with interrupts enabled
  function automatic bit model_mret_enabled();
    return model.meie && (model.mpie || model.mpp == 0);
  endfunction

  function automatic bit model_legal(logic [11:0] addr, bit write);
    int unsigned a = 32'(addr);
    if (!model_exists(addr)) return 0;
    if (write && a >= 'hC00) return 0;
    if (model.priv == 0) begin
      if (a[9:8] != 0) return 0;
      if ((a >= 'hC00 && a <= 'hC1F) || (a >= 'hC80 && a <= 'hC9F)) begin
        if (!is_counter_index(a % 32)) return 0;
        if (!model.mcounteren[a%32]) return 0;
      end
    end
    return 1;
  endfunction

  function automatic logic [31:0] capture_value(tcm_ecc_capture_t capture);
    return {capture.valid, capture.uncorrectable, capture.overflow, 16'd0, capture.addr};
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int unsigned a = 32'(addr);
    int unsigned index = a % 32;
    logic [63:0] count;
    case (a)
      'h001: return {27'd0, model.fflags};
      'h002: return {29'd0, model.frm};
      'h003: return {24'd0, model.frm, model.fflags};
      'h300:
      return {14'd0, model.mprv, 4'd0, 2'(model.mpp), 3'd0, model.mpie, 3'd0, model.mie, 3'd0};
      'h301: return 32'h4010_1104;
      'h304: return {20'd0, model.meie, 11'd0};
      'h305: return model.mtvec;
      'h306: return model.mcounteren;
      'h320: return model.mcountinhibit;
      'h340: return model.mscratch;
      'h341: return model.mepc;
      'h342: return model.mcause;
      'h343: return model.mtval;
      'h344: return {20'd0, irq_pending, 11'd0};
      'h7C0: return {28'd0, model.mbticsel};
      'h7C1: return btic_tag_rdata;
      'hF13: return 1;
      'hF14: return model.mhartid;
      'h7C8: return {31'd0, model.slot_mode};
      'h7C9: return {29'd0, model.mstack};
      'h7D0: return capture_value(itcm_capture);
      'h7D1: return {24'd0, itcm_capture.syndrome};
      'h7D2: return capture_value(dtcm_capture);
      'h7D3: return {24'd0, dtcm_capture.syndrome};
      'hFC0: return {28'd0, slot_count};
      default: ;
    endcase
    if (irq_range(addr)) return irq_csr_rdata;
    if (a >= 'h323 && a <= 'h326) return a - 'h322;
    if (a >= 'h3A0 && a <= 'h3A3) begin
      return {
        model.pmpcfg[4*(a-'h3A0)+3],
        model.pmpcfg[4*(a-'h3A0)+2],
        model.pmpcfg[4*(a-'h3A0)+1],
        model.pmpcfg[4*(a-'h3A0)]
      };
    end
    if (a >= 'h3B0 && a <= 'h3BF) return model.pmpaddr[a-'h3B0];
    if (a >= 'hB00 && a < 'hCA0 && (a % 128) < 32 && is_counter_index(index)) begin
      count = model.counter[index];
      return ((a % 256) >= 128) ? count[63:32] : count[31:0];
    end
    return 0;
  endfunction

  function automatic bit model_refetch(logic [11:0] addr);
    int unsigned a = 32'(addr);
    return a == 'h300 || a == 'h310 || a == 'h304 || (a >= 'h3A0 && a <= 'h3A3)
        || (a >= 'h3B0 && a <= 'h3BF) || (a >= 'h7C0 && a <= 'h7FF) || (a >= 'hBC0 && a <= 'hBFF);
  endfunction

  function automatic bit pmp_addr_locked(int unsigned i);
    if (model.pmpcfg[i][7]) return 1;
    if (i + 1 < PmpEntries && model.pmpcfg[i+1][7] && model.pmpcfg[i+1][4:3] == 2'b01) return 1;
    return 0;
  endfunction

  // Write of a legal access; counter writes are handled with the counting
  task automatic model_write(logic [11:0] addr, logic [31:0] value);
    int unsigned a = 32'(addr);
    case (a)
      'h001: model.fflags = value[4:0];
      'h002: model.frm = value[2:0];
      'h003: begin
        model.frm    = value[7:5];
        model.fflags = value[4:0];
      end
      'h300: begin
        model.mie  = value[3];
        model.mpie = value[7];
        model.mprv = value[17];
        if (value[12:11] == 2'b00 || value[12:11] == 2'b11) model.mpp = 32'(value[12:11]);
      end
      'h304:   model.meie = value[11];
      'h305:   model.mtvec = value & 32'hFFFF_FFFC;
      'h306:   model.mcounteren = value & 32'h7D;
      'h320:   model.mcountinhibit = value & 32'h7D;
      'h340:   model.mscratch = value;
      'h341:   model.mepc = value & 32'hFFFF_FFFE;
      'h342:   model.mcause = value & 32'h8000_001F;
      'h343:   model.mtval = value;
      'h7C0:   model.mbticsel = value[3:0];
      'h7C8:   model.slot_mode = value[0];
      'h7C9:   model.mstack = value[2:0];
      default: ;
    endcase
    if (a >= 'h3A0 && a <= 'h3A3) begin
      for (int unsigned k = 0; k < 4; k++) begin
        int unsigned entry = 4 * (a - 'h3A0) + k;
        logic [7:0] cfg = value[8*k+:8];
        if (!model.pmpcfg[entry][7]) begin
          cfg[6:5] = 0;
          if (!cfg[0]) cfg[1] = 0;
          model.pmpcfg[entry] = cfg;
        end
      end
    end
    if (a >= 'h3B0 && a <= 'h3BF && !pmp_addr_locked(a - 'h3B0)) begin
      model.pmpaddr[a-'h3B0] = value & 32'h3FFF_FFFF;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic [11:0] interesting[] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h004,
      12'h300,
      12'h301,
      12'h304,
      12'h305,
      12'h306,
      12'h310,
      12'h320,
      12'h321,
      12'h323,
      12'h326,
      12'h327,
      12'h33F,
      12'h340,
      12'h341,
      12'h342,
      12'h343,
      12'h344,
      12'h3A0,
      12'h3A1,
      12'h3A3,
      12'h3B0,
      12'h3B5,
      12'h3BF,
      12'h302,
      12'h303,
      12'h30A,
      12'h747,
      12'h7A0,
      12'h7B0,
      12'h7C0,
      12'h7C1,
      12'h7C8,
      12'h7C9,
      12'h7D0,
      12'h7D1,
      12'h7D2,
      12'h7D3,
      12'h7E0,
      12'hBC0,
      12'hBC2,
      12'hBC7,
      12'hBC9,
      12'hBCA,
      12'hBCF,
      12'hBD0,
      12'hBD7,
      12'hBD8,
      12'hBDF,
      12'hBE0,
      12'hB00,
      12'hB01,
      12'hB02,
      12'hB03,
      12'hB04,
      12'hB05,
      12'hB06,
      12'hB07,
      12'hB1F,
      12'hB80,
      12'hB81,
      12'hB82,
      12'hB83,
      12'hB86,
      12'hB9F,
      12'hC00,
      12'hC01,
      12'hC02,
      12'hC03,
      12'hC06,
      12'hC07,
      12'hC1F,
      12'hC80,
      12'hC81,
      12'hC82,
      12'hC86,
      12'hC9F,
      12'hF11,
      12'hF12,
      12'hF13,
      12'hF14,
      12'hF15,
      12'hF16,
      12'hFC0,
      12'h100,
      12'h000
  };

  // PMP and mstatus, where locks and same-cycle traps need many accesses
  logic [11:0] hot[] = '{
      12'h300,
      12'h3A0,
      12'h3A1,
      12'h3A2,
      12'h3A3,
      12'h3B0,
      12'h3B1,
      12'h3B2,
      12'h3B3,
      12'h3B4,
      12'h3B5,
      12'h3B6,
      12'h3B7,
      12'h3B8,
      12'h3B9,
      12'h3BA,
      12'h3BB,
      12'h3BC,
      12'h3BD,
      12'h3BE,
      12'h3BF
  };

  int unsigned errors = 0;
  int unsigned count_legal = 0;
  int unsigned count_illegal = 0;
  int unsigned count_user = 0;
  int unsigned count_trap = 0;
  int unsigned count_mret = 0;
  int unsigned count_refetch = 0;
  int unsigned count_locked = 0;
  int unsigned count_chain = 0;
  int unsigned count_fault = 0;
  int unsigned count_irq_write = 0;
  int unsigned count_btic_write = 0;
  int unsigned count_float_read = 0;
  int unsigned count_float_write = 0;
  int unsigned count_float_user = 0;
  int unsigned count_flag_set = 0;
  int unsigned count_flag_write_set = 0;
  int unsigned count_status_fs = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [31:0] random_operand();
    case ($urandom_range(
        5
    ))
      0: return 32'hFFFF_FFFF;
      1: return 32'(1) << $urandom_range(31);
      2: return 32'($urandom_range(3)) << 11;
      3: return $urandom & 32'h7F7F_7F7F;
      default: return $urandom;
    endcase
  endfunction

  int unsigned cycles;

  initial begin
    bit                 legal;
    bit                 write_applies;
    bit                 trap_applies;
    bit                 mret_applies;
    bit                 chain_applies;
    bit                 fault_applies;
    bit                 committed;
    logic        [31:0] read_value;
    logic        [31:0] write_value;
    logic        [63:0] written_counter[7];
    bit          [ 1:0] counter_written[7];
    int unsigned        run_start;
    int unsigned        pick;
    int unsigned        old_priv;
    bit                 old_mie;

    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    model_reset();

    en             = 0;
    run            = 0;
    hart_id        = $urandom;
    csr_valid      = 0;
    csr_op         = CSR_OP_RW;
    csr_addr       = 0;
    csr_operand    = 0;
    csr_write      = 0;
    trap           = 0;
    trap_interrupt = 0;
    trap_cause     = 0;
    trap_epc       = 0;
    trap_tval      = 0;
    mret           = 0;
    chain          = 0;
    vector_fault   = 0;
    btic_tag_rdata = 0;
    irq_csr_rdata  = 0;
    irq_csr_hit    = 0;
    irq_pending    = 0;
    retire_cnt     = 0;
    events         = '0;
    fflags_set     = '0;
    slot_count     = 0;
    itcm_capture   = '0;
    dtcm_capture   = '0;
    run_start      = 5;

    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Reset in mid-run, with the hart started again a few cycles later
      if (cycle % ResetEvery == ResetEvery - 1) begin
        rst_n = 1'b0;
        run   = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        run_start = cycle + 1 + $urandom_range(4);
      end

      // The hart starts once and runs on; its id is sampled then
      run       = run || (cycle >= run_start);
      hart_id   = $urandom;

      en        = $urandom_range(99) >= 15;
      csr_valid = $urandom_range(99) < 60;
      csr_op    = csr_op_e'($urandom_range(1, 3));
      pick      = $urandom_range(99);
      if (pick < 25) csr_addr = hot[$urandom_range(hot.size()-1)];
      else if (pick < 35) csr_addr = 12'($urandom_range(1, 3));
      else if (pick < 85) csr_addr = interesting[$urandom_range(interesting.size()-1)];
      else csr_addr = 12'($urandom);
      csr_operand    = random_operand();
      csr_write      = $urandom_range(99) < 70;
      trap           = $urandom_range(99) < 6;
      trap_interrupt = $urandom_range(99) < 50;
      trap_cause     = 5'($urandom);
      trap_epc       = $urandom;
      trap_tval      = $urandom;
      mret           = !trap && $urandom_range(99) < 6;

      // The back end chains only an mret that would return with interrupts
      // enabled. It reports a bad vector table entry in a cycle with WB
      // empty, through the trap cause and value.
      chain          = mret && model_mret_enabled() && $urandom_range(99) < 50;
      vector_fault   = en && !csr_valid && !trap && !mret && $urandom_range(99) < 20;
      if (chain) begin
        trap_interrupt = 1'b1;
        trap_cause     = 5'd11;
        trap_tval      = '0;
      end
      if (vector_fault) begin
        trap_interrupt = 1'b0;
        trap_cause     = 5'd1;
      end

      // The controller and the BTIC stand-ins answer the address in WB
      irq_csr_hit    = irq_register(csr_addr);
      irq_csr_rdata  = $urandom;
      irq_pending    = 1'($urandom);
      btic_tag_rdata = $urandom;
      retire_cnt     = 2'($urandom_range(2));
      events         = perf_events_t'(6'($urandom));
      slot_count     = 4'($urandom);
      itcm_capture   = tcm_ecc_capture_t'(24'($urandom));
      dtcm_capture   = tcm_ecc_capture_t'(24'($urandom));

      // A committing float op raises its flags in an enabled WB cycle only
      fflags_set     = (en && $urandom_range(99) < 30) ? fpu_flags_t'(5'($urandom)) : '0;
      #1;

      // Access answer
      legal = model_legal(csr_addr, csr_write);
      read_value = model_read(csr_addr);
      check(csr_illegal == (csr_valid && !legal), $sformatf(
            "csr 0x%03h write %0b priv %0d: illegal %0b, expected %0b",
            csr_addr,
            csr_write,
            model.priv,
            csr_illegal,
            csr_valid && !legal
            ));
      if (csr_valid && legal) begin
        check(csr_rdata == read_value, $sformatf(
              "csr 0x%03h reads 0x%08h, expected 0x%08h", csr_addr, csr_rdata, read_value));
      end
      check(csr_refetch == (csr_valid && legal && csr_write && model_refetch(csr_addr)), $sformatf(
            "csr 0x%03h refetch %0b", csr_addr, csr_refetch));

      unique case (csr_op)
        CSR_OP_RS: write_value = read_value | csr_operand;
        CSR_OP_RC: write_value = read_value & ~csr_operand;
        default:   write_value = csr_operand;
      endcase

      write_applies = en && csr_valid && csr_write && legal && !(trap && !trap_interrupt) && !mret;
      trap_applies  = en && trap;
      mret_applies  = en && mret && !trap;
      chain_applies = mret_applies && chain;
      fault_applies = en && vector_fault;

      check(itcm_capture_clear == (write_applies && csr_addr == 12'h7D0), "ITCM capture clear");
      check(dtcm_capture_clear == (write_applies && csr_addr == 12'h7D2), "DTCM capture clear");

      // The BTIC tag write and the committed access to the controller
      check(btic_tag_we == (write_applies && csr_addr == 12'h7C1), $sformatf(
            "mbtictag write %0b", btic_tag_we));
      if (btic_tag_we) begin
        check(btic_tag_wdata == write_value, $sformatf(
              "mbtictag data 0x%08h, expected 0x%08h", btic_tag_wdata, write_value));
        count_btic_write++;
      end
      // A CSR access and an mret both issue alone, so the pipeline never has
      // them in WB together and the forwarded access is not checked then
      committed = en && csr_valid && legal && irq_range(csr_addr) && !(trap && !trap_interrupt)
          && !mret;
      if (!mret) begin
        check(irq_csr_valid == committed, $sformatf(
              "csr 0x%03h write %0b priv %0d: controller access %0b, expected %0b", csr_addr,
              csr_write, model.priv, irq_csr_valid, committed));
      end
      if (committed && csr_write) begin
        check(irq_csr_wdata == write_value, $sformatf(
              "csr 0x%03h controller data 0x%08h, expected 0x%08h", csr_addr, irq_csr_wdata,
              write_value));
        count_irq_write++;
      end

      if (csr_valid && csr_addr >= 12'h001 && csr_addr <= 12'h003 && legal) begin
        count_float_read++;
        if (model.priv == 0) count_float_user++;
      end
      if (write_applies && csr_addr >= 12'h001 && csr_addr <= 12'h003) begin
        count_float_write++;
        if (fflags_set != '0) count_flag_write_set++;
      end
      if (fflags_set != '0) count_flag_set++;
      if (write_applies && csr_addr == 12'h300 && (write_value[14:13] != 0 || write_value[31]))
        count_status_fs++;

      if (csr_valid) begin
        if (legal) count_legal++;
        else count_illegal++;
        if (model.priv == 0) count_user++;
        if (csr_refetch) count_refetch++;
      end

      @(posedge clk);
      #1;

      // Counters: the written half takes the value, minstret skips the writer
      for (int i = 0; i < 7; i++) counter_written[i] = '0;
      if (write_applies && csr_addr >= 12'hB00 && csr_addr <= 12'hB9F
          && csr_addr[6:5] == 2'b00 && is_counter_index(
              32'(csr_addr[4:0])
          )) begin
        counter_written[csr_addr[2:0]][csr_addr[7]] = 1'b1;
      end
      for (int i = 0; i < 7; i++) written_counter[i] = model.counter[i];
      if (run && !model.mcountinhibit[0]) written_counter[0] += 1;
      if (en && !model.mcountinhibit[2] && counter_written[2] == 0)
        written_counter[2] += 64'(retire_cnt);
      if (en && !model.mcountinhibit[3]) written_counter[3] += 64'(events.btic_miss);
      if (en && !model.mcountinhibit[4]) written_counter[4] += 64'(events.ex_redirect);
      if (!model.mcountinhibit[5]) written_counter[5] += 64'(events.ecc_corrected);
      if (!model.mcountinhibit[6]) written_counter[6] += 64'(events.slot_used);
      for (int i = 0; i < 7; i++) begin
        if (counter_written[i][0]) written_counter[i][31:0] = write_value;
        if (counter_written[i][1]) written_counter[i][63:32] = write_value;
        model.counter[i] = written_counter[i];
      end

      // Registers, then trap entry or mret on top
      old_priv = model.priv;
      if (write_applies) model_write(csr_addr, write_value);

      // Flags of a float op land on top of a CSR write, whatever else WB does
      model.fflags = model.fflags | fflags_set;
      if (trap_applies) begin
        old_mie      = model.mie;
        model.mepc   = trap_epc & 32'hFFFF_FFFE;
        model.mcause = {trap_interrupt, 26'd0, trap_cause};
        model.mtval  = trap_tval;
        model.mpie   = old_mie;
        model.mie    = 0;
        model.mpp    = old_priv;
        model.priv   = 3;
        // An interrupt taken with the stacking enable set has a frame, every
        // other trap moves FRAME into PFRAME
        if (trap_interrupt && model.mstack[0]) model.mstack[2:1] = 2'b01;
        else model.mstack[2:1] = {model.mstack[1], 1'b0};
        count_trap++;
      end else if (chain_applies) begin
        // As an mret followed at once by an entry: mepc stays
        if (model.mpp == 0) model.mprv = 0;
        model.mie    = 0;
        model.priv   = 3;
        model.mcause = 32'h8000_000B;
        model.mtval  = 0;
        count_chain++;
      end else if (mret_applies) begin
        model.priv = model.mpp;
        model.mie  = model.mpie;
        model.mpie = 1;
        model.mpp  = 0;
        if (model.priv == 0) model.mprv = 0;
        model.mstack[1] = model.mstack[2];
        count_mret++;
      end else if (fault_applies) begin
        model.mcause = 32'd1;
        model.mtval  = trap_tval;
        count_fault++;
      end

      if (run && !started) begin
        model.mhartid = hart_id;
        started       = 1;
      end
      hart_id = $urandom;

      // Outputs after the update
      check(mtvec == model.mtvec, $sformatf("mtvec 0x%08h, expected 0x%08h", mtvec, model.mtvec));
      check(mepc == model.mepc, $sformatf("mepc 0x%08h, expected 0x%08h", mepc, model.mepc));
      check(int'(priv) == model.priv, $sformatf("priv %0d, expected %0d", priv, model.priv));
      check(int'(data_priv) == ((model.mprv && model.priv == 3) ? model.mpp : model.priv),
            "data privilege");
      check(mstatus_mie == model.mie, "mstatus.MIE");
      check(irq_enabled == (model.meie && (model.mie || model.priv == 0)), $sformatf(
            "interrupts enabled %0b", irq_enabled));
      check(mret_irq_enabled == model_mret_enabled(), $sformatf(
            "mret returns with interrupts enabled %0b", mret_irq_enabled));
      check(btic_index == model.mbticsel, "mbticsel index");
      check(frm == model.frm, $sformatf("frm 0x%0h, expected 0x%0h", frm, model.frm));
      check(fflags == model.fflags, $sformatf(
            "fflags 0x%02h, expected 0x%02h", fflags, model.fflags));
      check(arb_slot_mode == model.slot_mode, "slot mode");
      for (int i = 0; i < PmpEntries; i++) begin
        check(pmp_cfg[i] == model.pmpcfg[i], $sformatf(
              "pmpcfg entry %0d 0x%02h, expected 0x%02h", i, pmp_cfg[i], model.pmpcfg[i]));
        check(pmp_addr[i] == model.pmpaddr[i], $sformatf("pmpaddr%0d", i));
        if (model.pmpcfg[i][7]) count_locked++;
      end
    end

    $display("csr: %0d legal, %0d illegal, %0d from U-mode, %0d refetch, %0d traps, %0d mret",
             count_legal, count_illegal, count_user, count_refetch, count_trap, count_mret);
    check(count_legal > 1000 && count_illegal > 1000 && count_user > 200, "too few accesses");
    check(count_refetch > 100 && count_trap > 100 && count_mret > 100 && count_locked > 100,
          "too few traps, returns or locks");
    $display("csr: %0d chains, %0d vector faults, %0d controller writes, %0d mbtictag writes",
             count_chain, count_fault, count_irq_write, count_btic_write);
    check(count_chain > cycles / 2000 && count_fault > cycles / 400 &&
          count_irq_write > cycles / 800 && count_btic_write > cycles / 2000,
          "too few chains, vector faults or controller and BTIC writes");

    $display("csr: %0d float CSR reads (%0d from U-mode), %0d writes (%0d with flags raised)",
             count_float_read, count_float_user, count_float_write, count_flag_write_set);
    $display("csr: %0d cycles with flags raised, %0d mstatus writes with FS or SD set",
             count_flag_set, count_status_fs);
    check(count_float_read > cycles / 100 && count_float_user > cycles / 1000 &&
          count_float_write > cycles / 200 && count_flag_write_set > cycles / 1000 &&
          count_flag_set > cycles / 10 && count_status_fs > cycles / 2000,
          "too few float CSR accesses, flag updates or mstatus writes");

    if (errors != 0) $fatal(1, "csr: %0d errors", errors);
    $display("csr: PASS");
    $finish;
  end

endmodule
