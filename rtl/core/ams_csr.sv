// CSR file, privilege state and trap bookkeeping.
// A CSR instruction in WB reads through one flat address decode that also
// yields the illegal and refetch flags in the same cycle, and its write is
// applied at the end of that cycle together with any trap entry or mret.
// mstack keeps the register stacking enable and the frame bits, and a
// stacked mret restores mstatus, mepc and fcsr from its frame at its commit.
// Counters, PMP registers and the float CSRs sit in their own submodules. The debug CSRs
// and the breakpoint comparators live in the debug unit, which says whether
// an address exists and supplies its value, as the interrupt controller does.
module ams_csr
  import ams_pkg::*;
  import ams_fpu_pkg::*;
#(
    parameter  int unsigned PmpEntries  = 16,
    parameter  int unsigned BticEntries = ams_pkg::BTIC_ENTRIES_DEFAULT,
    localparam int unsigned BticIndexW  = $clog2(BticEntries)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        en_i,
    input logic        run_i,
    input logic [31:0] hart_id_i,

    // Access in WB
    input  logic           csr_valid_i,
    input  csr_op_e        csr_op_i,
    input  logic    [11:0] csr_addr_i,
    input  logic    [31:0] csr_operand_i,
    input  logic           csr_write_i,
    output logic    [31:0] csr_rdata_o,
    output logic           csr_illegal_o,
    output logic           csr_refetch_o,

    // Trap entry and mret
    input  logic                                  trap_i,
    input  logic                                  trap_interrupt_i,
    input  logic           [           4:0]       trap_cause_i,
    // mepc holds bits 31:1 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [          31:0]       trap_epc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [          31:0]       trap_tval_i,
    input  logic                                  mret_i,
    // Tail chain: the mret goes straight into an interrupt entry. Vector
    // fault: a bad vector table entry turns the entry into an instruction
    // access fault. Both write mcause and mtval from the trap inputs.
    input  logic                                  chain_i = 1'b0,
    input  logic                                  vector_fault_i = 1'b0,
    // Register stacking: the sequencer's writes of mscratch, a failed frame
    // (FRAME cleared, PFRAME given) and the restore of a stacked mret
    input  logic                                  stack_mscratch_we_i = 1'b0,
    input  logic           [          31:0]       stack_mscratch_wdata_i = '0,
    input  logic                                  stack_fail_i = 1'b0,
    input  logic                                  stack_fail_pframe_i = 1'b0,
    input  logic                                  stack_restore_i = 1'b0,
    input  frame_restore_t                        stack_restore_value_i = '0,
    output logic                                  stack_enable_o,
    output logic                                  stack_frame_o,
    output logic                                  stack_take_o,
    output stack_before_t                         stack_before_o,
    output logic           [          31:0]       mscratch_o,
    output logic                                  mstatus_mpie_o,
    output priv_e                                 mstatus_mpp_o,
    // Debug entry runs the hart in M-mode, and resume restores dcsr.prv
    input  logic                                  debug_enter_i = 1'b0,
    input  logic                                  debug_resume_i = 1'b0,
    input  priv_e                                 debug_resume_priv_i = PRIV_M,
    output logic           [          31:0]       mtvec_o,
    output logic           [          31:0]       mepc_o,
    output priv_e                                 priv_o,
    output priv_e                                 data_priv_o,
    output logic                                  mstatus_mie_o,
    output logic                                  irq_enabled_o,
    output logic                                  mret_irq_enabled_o,
    output logic           [PmpEntries-1:0][ 7:0] pmp_cfg_o,
    output logic           [PmpEntries-1:0][31:0] pmp_addr_o,

    // Counters
    input logic         [1:0] retire_cnt_i,
    input perf_events_t       events_i,

    // Flags of the float ops that commit, and the float CSRs
    input  fpu_flags_t             fflags_set_i = '0,
    output logic       [FRM_W-1:0] frm_o,
    output fpu_flags_t             fflags_o,

    // TCM side
    output logic                   arb_slot_mode_o,
    input  logic             [3:0] slot_count_i,
    input  tcm_ecc_capture_t       itcm_capture_i,
    input  tcm_ecc_capture_t       dtcm_capture_i,
    output logic                   itcm_capture_clear_o,
    output logic                   dtcm_capture_clear_o,

    // BTIC entry select and tag, the entries themselves live in fetch
    output logic [BticIndexW-1:0] btic_index_o,
    output logic                  btic_tag_we_o,
    output logic [          31:0] btic_tag_wdata_o,
    input  logic [          31:0] btic_tag_rdata_i = '0,

    // Interrupt controller CSRs (0xBC0 to 0xBDF) and its request for mip
    output logic        irq_csr_valid_o,
    output logic [31:0] irq_csr_wdata_o,
    input  logic [31:0] irq_csr_rdata_i = '0,
    input  logic        irq_csr_hit_i = 1'b0,
    input  logic        irq_pending_i = 1'b0,

    // Debug CSRs (dcsr, dpc, dscratch0) and breakpoint comparators
    input  logic        debug_csr_hit_i = 1'b0,
    input  logic [31:0] debug_csr_rdata_i = '0,
    output logic        debug_csr_we_o,
    output logic [31:0] debug_csr_wdata_o
);

  localparam int unsigned PmpCfgCsrs = PmpEntries / 4;
  localparam int unsigned HpmCount = 4;
  localparam int unsigned HpmFirst = 3;
  localparam int unsigned CounterIndexW = 5;

  localparam int unsigned MieMeieBit = 11;
  localparam int unsigned MipMeipBit = 11;
  localparam int unsigned McauseIntBit = 31;
  localparam int unsigned McauseCodeW = 5;

  // mcounteren and mcountinhibit: CY, IR, HPM3 to HPM6
  localparam logic [6:0] CounterMask = 7'b111_1101;
  localparam int unsigned CounterBits = 7;

  localparam int unsigned CaptureValidBit = 31;
  localparam int unsigned CaptureUncorrectableBit = 30;
  localparam int unsigned CaptureOverflowBit = 29;

  // A frame's privilege fields hold M or U, and any other value reads as U
  function automatic priv_e frame_priv(priv_e priv);
    return (priv == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  priv_e                           priv_q;
  logic                            mstatus_mie_q;
  logic                            mstatus_mpie_q;
  priv_e                           mstatus_mpp_q;
  logic                            mstatus_mprv_q;
  logic                            mie_meie_q;
  logic  [             31:2]       mtvec_base_q;
  logic  [  CounterBits-1:0]       mcounteren_q;
  logic  [  CounterBits-1:0]       mcountinhibit_q;
  logic  [             31:0]       mscratch_q;
  logic  [             31:1]       mepc_q;
  logic                            mcause_int_q;
  logic  [  McauseCodeW-1:0]       mcause_code_q;
  logic  [             31:0]       mtval_q;
  logic                            tcm_arb_slot_q;
  logic  [   BticIndexW-1:0]       mbticsel_q;
  logic                            run_q;
  logic  [             31:0]       mhartid_q;
  logic                            mstack_en_q;
  logic                            mstack_frame_q;
  logic                            mstack_pframe_q;

  logic  [             63:0]       mcycle;
  logic  [             63:0]       minstret;
  logic  [     HpmCount-1:0][63:0] hpm;

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------

  logic  [             31:0]       mstatus_value;
  logic  [             31:0]       read_value;
  logic                            exists;
  logic                            counter_group;
  logic                            counter_high;
  logic  [CounterIndexW-1:0]       counter_index;
  logic  [             63:0]       counter_value;
  logic                            irq_range;
  logic                            debug_range;
  logic  [             31:0]       float_rdata;

  always_comb begin
    mstatus_value                     = '0;
    mstatus_value[MSTATUS_MIE_BIT]    = mstatus_mie_q;
    mstatus_value[MSTATUS_MPIE_BIT]   = mstatus_mpie_q;
    mstatus_value[MSTATUS_MPP_LSB+:2] = mstatus_mpp_q;
    mstatus_value[MSTATUS_MPRV_BIT]   = mstatus_mprv_q;
  end

  // mcycle, minstret, the event counters and their user shadows share
  // 0xB00, 0xB80, 0xC00 and 0xC80 plus the index in bits 4:0
  assign counter_group = ((csr_addr_i[11:8] == 4'hB) || (csr_addr_i[11:8] == 4'hC))
                         && (csr_addr_i[6:5] == 2'b00);
  assign counter_high = csr_addr_i[7];
  assign irq_range = csr_addr_i[11:5] == CSR_MIRQEN0[11:5];
  assign debug_range = (csr_addr_i[11:4] == CSR_DCSR[11:4]) ||
      (csr_addr_i[11:4] == CSR_MBPADDR0[11:4]);
  assign counter_index = csr_addr_i[CounterIndexW-1:0];

  always_comb begin
    unique case (counter_index)
      5'd0:    counter_value = mcycle;
      5'd2:    counter_value = minstret;
      5'd3:    counter_value = hpm[0];
      5'd4:    counter_value = hpm[1];
      5'd5:    counter_value = hpm[2];
      5'd6:    counter_value = hpm[3];
      default: counter_value = '0;
    endcase
  end

  always_comb begin
    read_value = '0;
    exists     = 1'b1;

    unique case (csr_addr_i)
      CSR_MSTATUS:                   read_value = mstatus_value;
      CSR_MSTATUSH:                  read_value = '0;
      CSR_MISA:                      read_value = MISA_VALUE;
      CSR_MIE:                       read_value[MieMeieBit] = mie_meie_q;
      CSR_MIP:                       read_value[MipMeipBit] = irq_pending_i;
      CSR_MTVEC:                     read_value = {mtvec_base_q, 2'b00};
      CSR_MCOUNTEREN:                read_value = 32'(mcounteren_q);
      CSR_MCOUNTINHIBIT:             read_value = 32'(mcountinhibit_q);
      CSR_MSCRATCH:                  read_value = mscratch_q;
      CSR_MEPC:                      read_value = {mepc_q, 1'b0};
      CSR_MCAUSE: begin
        read_value[McauseIntBit]    = mcause_int_q;
        read_value[McauseCodeW-1:0] = mcause_code_q;
      end
      CSR_MTVAL:                     read_value = mtval_q;
      CSR_MVENDORID:                 read_value = MVENDORID_VALUE;
      CSR_MARCHID:                   read_value = MARCHID_VALUE;
      CSR_MIMPID:                    read_value = MIMPID_VALUE;
      CSR_MHARTID:                   read_value = mhartid_q;
      CSR_MCONFIGPTR:                read_value = '0;
      CSR_MTCMARB:                   read_value[0] = tcm_arb_slot_q;
      CSR_MSTACK: begin
        read_value[MSTACK_EN_BIT]     = mstack_en_q;
        read_value[MSTACK_FRAME_BIT]  = mstack_frame_q;
        read_value[MSTACK_PFRAME_BIT] = mstack_pframe_q;
      end
      CSR_MBTICSEL:                  read_value = 32'(mbticsel_q);
      CSR_MBTICTAG:                  read_value = btic_tag_rdata_i;
      CSR_MITCMERR: begin
        read_value[CaptureValidBit]         = itcm_capture_i.valid;
        read_value[CaptureUncorrectableBit] = itcm_capture_i.uncorrectable;
        read_value[CaptureOverflowBit]      = itcm_capture_i.overflow;
        read_value[TCM_WORD_AW-1:0]         = itcm_capture_i.addr;
      end
      CSR_MITCMSYN:                  read_value[TCM_CHECK_W-1:0] = itcm_capture_i.syndrome;
      CSR_MDTCMERR: begin
        read_value[CaptureValidBit]         = dtcm_capture_i.valid;
        read_value[CaptureUncorrectableBit] = dtcm_capture_i.uncorrectable;
        read_value[CaptureOverflowBit]      = dtcm_capture_i.overflow;
        read_value[TCM_WORD_AW-1:0]         = dtcm_capture_i.addr;
      end
      CSR_MDTCMSYN:                  read_value[TCM_CHECK_W-1:0] = dtcm_capture_i.syndrome;
      CSR_MSLOTCNT:                  read_value = 32'(slot_count_i);
      CSR_FFLAGS, CSR_FRM, CSR_FCSR: read_value = float_rdata;
      default: begin
        if (csr_addr_i[11:5] == CSR_MCOUNTINHIBIT[11:5]) begin
          // mhpmevent3 to mhpmevent31; mhpmevent1 and 2 do not exist
          exists = counter_index >= CounterIndexW'(HpmFirst);
          if ((counter_index >= CounterIndexW'(HpmFirst))
              && (counter_index < CounterIndexW'(HpmFirst + HpmCount))) begin
            read_value = 32'(counter_index) - 32'(HpmFirst - 1);
          end
        end else if (irq_range) begin
          exists     = irq_csr_hit_i;
          read_value = irq_csr_rdata_i;
        end else if (debug_range) begin
          exists     = debug_csr_hit_i;
          read_value = debug_csr_rdata_i;
        end else if (csr_addr_i[11:2] == CSR_PMPCFG0[11:2]) begin
          read_value = pmp_cfg_o[4*csr_addr_i[1:0]+:4];
        end else if (csr_addr_i[11:4] == CSR_PMPADDR0[11:4]) begin
          read_value = pmp_addr_o[csr_addr_i[3:0]];
        end else if (counter_group) begin
          // time and mtime are not implemented
          exists     = counter_index != 5'd1;
          read_value = counter_high ? counter_value[63:32] : counter_value[31:0];
        end else begin
          exists = 1'b0;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access checks
  // ---------------------------------------------------------------------------

  logic user_mode;
  logic priv_too_low;
  logic read_only_write;
  logic user_counter_denied;
  logic illegal;
  logic refetch_addr;

  assign user_mode = priv_q == PRIV_U;
  assign priv_too_low = user_mode && (csr_addr_i[9:8] != 2'b00);
  assign read_only_write = csr_write_i && (csr_addr_i[11:10] == 2'b11);

  // User shadows need the matching mcounteren bit; hpmcounter7 and up never
  // reach user mode
  assign user_counter_denied = user_mode && counter_group && (csr_addr_i[11:8] == 4'hC)
      && ((counter_index >= CounterIndexW'(CounterBits)) || !mcounteren_q[counter_index[2:0]]);

  assign illegal = !exists || priv_too_low || read_only_write || user_counter_denied;

  assign refetch_addr = (csr_addr_i == CSR_MSTATUS)
                     || (csr_addr_i == CSR_MSTATUSH)
                     || (csr_addr_i == CSR_MIE)
                     || (csr_addr_i[11:2] == CSR_PMPCFG0[11:2])
                     || (csr_addr_i[11:4] == CSR_PMPADDR0[11:4])
                     || (csr_addr_i[11:6] == CSR_MBTICSEL[11:6])
                     || (csr_addr_i[11:6] == CSR_MIRQEN0[11:6]);

  assign csr_rdata_o = read_value;
  assign csr_illegal_o = csr_valid_i && illegal;
  assign csr_refetch_o = csr_valid_i && csr_write_i && !illegal && refetch_addr;

  // ---------------------------------------------------------------------------
  // Write value and strobes
  // ---------------------------------------------------------------------------

  // An exception in WB belongs to the instruction in WB, so its write is
  // dropped; an interrupt lets the instruction complete first
  logic        csr_we;
  logic [31:0] wdata;
  logic        trap_take;
  logic        mret_take;
  logic        chain_take;
  logic        fault_take;

  assign trap_take = en_i && trap_i;
  assign chain_take = en_i && chain_i && !trap_i;
  assign mret_take = en_i && mret_i && !trap_i && !chain_i;
  assign fault_take = en_i && vector_fault_i && !trap_i;
  assign csr_we     = en_i && csr_valid_i && csr_write_i && !illegal
                      && !(trap_i && !trap_interrupt_i) && !mret_i;

  always_comb begin
    unique case (csr_op_i)
      CSR_OP_RS: wdata = read_value | csr_operand_i;
      CSR_OP_RC: wdata = read_value & ~csr_operand_i;
      default:   wdata = csr_operand_i;
    endcase
  end

  logic                       we_mstatus;
  logic                       we_mie;
  logic                       we_mtvec;
  logic                       we_mcounteren;
  logic                       we_mcountinhibit;
  logic                       we_mscratch;
  logic                       we_mepc;
  logic                       we_mcause;
  logic                       we_mtval;
  logic                       we_mtcmarb;
  logic                       we_mstack;
  logic [PmpCfgCsrs-1:0]      we_pmpcfg;
  logic [PmpEntries-1:0]      we_pmpaddr;
  logic [           1:0]      we_mcycle;
  logic [           1:0]      we_minstret;
  logic [  HpmCount-1:0][1:0] we_hpm;
  logic                       we_machine_counter;

  assign we_mstatus = csr_we && (csr_addr_i == CSR_MSTATUS);
  assign we_mie = csr_we && (csr_addr_i == CSR_MIE);
  assign we_mtvec = csr_we && (csr_addr_i == CSR_MTVEC);
  assign we_mcounteren = csr_we && (csr_addr_i == CSR_MCOUNTEREN);
  assign we_mcountinhibit = csr_we && (csr_addr_i == CSR_MCOUNTINHIBIT);
  assign we_mscratch = csr_we && (csr_addr_i == CSR_MSCRATCH);
  assign we_mepc = csr_we && (csr_addr_i == CSR_MEPC);
  assign we_mcause = csr_we && (csr_addr_i == CSR_MCAUSE);
  assign we_mtval = csr_we && (csr_addr_i == CSR_MTVAL);
  assign we_mtcmarb = csr_we && (csr_addr_i == CSR_MTCMARB);
  assign we_mstack = csr_we && (csr_addr_i == CSR_MSTACK);
  assign btic_tag_we_o = csr_we && (csr_addr_i == CSR_MBTICTAG);
  assign btic_tag_wdata_o = wdata;
  assign btic_index_o = mbticsel_q;

  // The controller takes reads and writes like any CSR of the file
  assign irq_csr_valid_o = en_i && csr_valid_i && !illegal && irq_range
                           && !(trap_i && !trap_interrupt_i);
  assign irq_csr_wdata_o = wdata;

  assign debug_csr_we_o = csr_we && debug_range;
  assign debug_csr_wdata_o = wdata;

  assign itcm_capture_clear_o = csr_we && (csr_addr_i == CSR_MITCMERR);
  assign dtcm_capture_clear_o = csr_we && (csr_addr_i == CSR_MDTCMERR);

  for (genvar i = 0; i < PmpCfgCsrs; i++) begin : g_we_pmpcfg
    assign we_pmpcfg[i] = csr_we && (csr_addr_i == CSR_PMPCFG0 + 12'(i));
  end

  for (genvar i = 0; i < PmpEntries; i++) begin : g_we_pmpaddr
    assign we_pmpaddr[i] = csr_we && (csr_addr_i == CSR_PMPADDR0 + 12'(i));
  end

  // Only the machine counters at 0xB00 and 0xB80 are writable
  assign we_machine_counter = csr_we && counter_group && (csr_addr_i[11:8] == 4'hB);

  assign we_mcycle[0] = we_machine_counter && !counter_high && (counter_index == 5'd0);
  assign we_mcycle[1] = we_machine_counter && counter_high && (counter_index == 5'd0);
  assign we_minstret[0] = we_machine_counter && !counter_high && (counter_index == 5'd2);
  assign we_minstret[1] = we_machine_counter && counter_high && (counter_index == 5'd2);

  for (genvar i = 0; i < HpmCount; i++) begin : g_we_hpm
    assign we_hpm[i][0] = we_machine_counter && !counter_high
                          && (counter_index == CounterIndexW'(HpmFirst + i));
    assign we_hpm[i][1] = we_machine_counter && counter_high
                          && (counter_index == CounterIndexW'(HpmFirst + i));
  end

  // ---------------------------------------------------------------------------
  // mstatus and privilege
  // ---------------------------------------------------------------------------

  // Fields after the CSR write, before trap entry or mret
  logic  written_mie;
  logic  written_mpie;
  priv_e written_mpp;
  logic  written_mprv;
  logic  mpp_legal;

  assign mpp_legal = (wdata[MSTATUS_MPP_LSB+:2] == PRIV_U) || (wdata[MSTATUS_MPP_LSB+:2] == PRIV_M);

  always_comb begin
    written_mie  = mstatus_mie_q;
    written_mpie = mstatus_mpie_q;
    written_mpp  = mstatus_mpp_q;
    written_mprv = mstatus_mprv_q;
    if (we_mstatus) begin
      written_mie  = wdata[MSTATUS_MIE_BIT];
      written_mpie = wdata[MSTATUS_MPIE_BIT];
      written_mprv = wdata[MSTATUS_MPRV_BIT];
      if (mpp_legal) begin
        written_mpp = priv_e'(wdata[MSTATUS_MPP_LSB+:2]);
      end
    end
  end

  // Debug entry never meets a trap or an mret: WB holds back a halt behind an
  // mret, and traps are dropped in the entry cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
    end else if (en_i && debug_enter_i) begin
      priv_q <= PRIV_M;
    end else if (en_i && debug_resume_i) begin
      priv_q <= debug_resume_priv_i;
    end else if (trap_take || chain_take) begin
      priv_q <= PRIV_M;
    end else if (mret_take && stack_restore_i) begin
      priv_q <= frame_priv(stack_restore_value_i.status.mpp);
    end else if (mret_take) begin
      priv_q <= mstatus_mpp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstatus_mie_q  <= 1'b0;
      mstatus_mpie_q <= 1'b0;
      mstatus_mpp_q  <= PRIV_M;
      mstatus_mprv_q <= 1'b0;
    end else if (trap_take) begin
      mstatus_mie_q  <= 1'b0;
      mstatus_mpie_q <= written_mie;
      mstatus_mpp_q  <= priv_q;
      mstatus_mprv_q <= written_mprv;
    end else if (chain_take) begin
      // The mret and the entry after it: MPIE and MPP end as they were
      mstatus_mie_q  <= 1'b0;
      mstatus_mprv_q <= (mstatus_mpp_q == PRIV_U) ? 1'b0 : mstatus_mprv_q;
    end else if (mret_take && stack_restore_i) begin
      mstatus_mie_q <= stack_restore_value_i.status.mpie;
      mstatus_mpie_q <= stack_restore_value_i.status.pmpie;
      mstatus_mpp_q <= frame_priv(stack_restore_value_i.status.pmpp);
      mstatus_mprv_q <= (frame_priv(
          stack_restore_value_i.status.mpp
      ) == PRIV_U) ? 1'b0 : mstatus_mprv_q;
    end else if (mret_take) begin
      mstatus_mie_q  <= mstatus_mpie_q;
      mstatus_mpie_q <= 1'b1;
      mstatus_mpp_q  <= PRIV_U;
      mstatus_mprv_q <= (mstatus_mpp_q == PRIV_U) ? 1'b0 : mstatus_mprv_q;
    end else if (we_mstatus) begin
      mstatus_mie_q  <= written_mie;
      mstatus_mpie_q <= written_mpie;
      mstatus_mpp_q  <= written_mpp;
      mstatus_mprv_q <= written_mprv;
    end
  end

  // ---------------------------------------------------------------------------
  // Trap registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q <= '0;
    end else if (trap_take) begin
      mepc_q <= trap_epc_i[31:1];
    end else if (mret_take && stack_restore_i) begin
      mepc_q <= stack_restore_value_i.mepc[31:1];
    end else if (we_mepc) begin
      mepc_q <= wdata[31:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcause_int_q  <= 1'b0;
      mcause_code_q <= '0;
    end else if (trap_take || chain_take || fault_take) begin
      mcause_int_q  <= trap_interrupt_i;
      mcause_code_q <= trap_cause_i;
    end else if (we_mcause) begin
      mcause_int_q  <= wdata[McauseIntBit];
      mcause_code_q <= wdata[McauseCodeW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtval_q <= '0;
    end else if (trap_take || chain_take || fault_take) begin
      mtval_q <= trap_tval_i;
    end else if (we_mtval) begin
      mtval_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Other machine registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_meie_q <= 1'b0;
    end else if (we_mie) begin
      mie_meie_q <= wdata[MieMeieBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtvec_base_q <= '0;
    end else if (we_mtvec) begin
      mtvec_base_q <= wdata[31:2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcounteren_q <= '0;
    end else if (we_mcounteren) begin
      mcounteren_q <= wdata[CounterBits-1:0] & CounterMask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcountinhibit_q <= '0;
    end else if (we_mcountinhibit) begin
      mcountinhibit_q <= wdata[CounterBits-1:0] & CounterMask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mscratch_q <= '0;
    end else if (stack_mscratch_we_i) begin
      mscratch_q <= stack_mscratch_wdata_i;
    end else if (we_mscratch) begin
      mscratch_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // mstack
  // ---------------------------------------------------------------------------

  // A write in the take cycle of an interrupt is applied before the take, as
  // for mstatus, so the take sees the written enable and frame bits
  logic written_en;
  logic written_frame;
  logic written_pframe;

  always_comb begin
    written_en     = mstack_en_q;
    written_frame  = mstack_frame_q;
    written_pframe = mstack_pframe_q;
    if (we_mstack) begin
      written_en     = wdata[MSTACK_EN_BIT];
      written_frame  = wdata[MSTACK_FRAME_BIT];
      written_pframe = wdata[MSTACK_PFRAME_BIT];
    end
  end

  assign stack_take_o = trap_take && trap_interrupt_i && written_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstack_en_q <= 1'b0;
    end else if (we_mstack) begin
      mstack_en_q <= written_en;
    end
  end

  // Every trap that does not stack moves FRAME into PFRAME, a chain and a
  // debug entry leave both alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstack_frame_q  <= 1'b0;
      mstack_pframe_q <= 1'b0;
    end else if (stack_take_o) begin
      mstack_frame_q  <= 1'b1;
      mstack_pframe_q <= 1'b0;
    end else if (trap_take) begin
      mstack_frame_q  <= 1'b0;
      mstack_pframe_q <= written_frame;
    end else if (stack_fail_i) begin
      mstack_frame_q  <= 1'b0;
      mstack_pframe_q <= stack_fail_pframe_i;
    end else if (mret_take && stack_restore_i) begin
      mstack_frame_q  <= stack_restore_value_i.status.frame;
      mstack_pframe_q <= stack_restore_value_i.status.pframe;
    end else if (mret_take) begin
      mstack_frame_q <= mstack_pframe_q;
    end else if (we_mstack) begin
      mstack_frame_q  <= written_frame;
      mstack_pframe_q <= written_pframe;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcm_arb_slot_q <= 1'b0;
    end else if (we_mtcmarb) begin
      tcm_arb_slot_q <= wdata[0];
    end
  end

  // Entry index, WARL on the bits that name an entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mbticsel_q <= '0;
    end else if (csr_we && (csr_addr_i == CSR_MBTICSEL)) begin
      mbticsel_q <= wdata[BticIndexW-1:0];
    end
  end

  // Hart id is taken once, when the hart starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      mhartid_q <= '0;
    end else begin
      run_q <= run_i;
      if (run_i && !run_q) begin
        mhartid_q <= hart_id_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and PMP registers
  // ---------------------------------------------------------------------------

  ams_csr_counters #(
      .HpmCount(HpmCount)
  ) u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .en_i         (en_i),
      .run_i        (run_i),
      .inhibit_i    (mcountinhibit_q),
      .retire_cnt_i (retire_cnt_i),
      .events_i     (events_i),
      .mcycle_we_i  (we_mcycle),
      .minstret_we_i(we_minstret),
      .hpm_we_i     (we_hpm),
      .wdata_i      (wdata),
      .mcycle_o     (mcycle),
      .minstret_o   (minstret),
      .hpm_o        (hpm)
  );

  ams_csr_pmp_regs #(
      .Entries(PmpEntries)
  ) u_pmp_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_we_i (we_pmpcfg),
      .addr_we_i(we_pmpaddr),
      .wdata_i  (wdata),
      .cfg_o    (pmp_cfg_o),
      .addr_o   (pmp_addr_o)
  );

  ams_csr_float u_float (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (en_i),
      .addr_i        (csr_addr_i),
      .we_i          (csr_we),
      .wdata_i       (wdata[FRM_W+FFLAGS_W-1:0]),
      .flags_set_i   (fflags_set_i),
      .restore_i     (mret_take && stack_restore_i),
      .restore_fcsr_i(stack_restore_value_i.fcsr),
      .rdata_o       (float_rdata),
      .frm_o         (frm_o),
      .fflags_o      (fflags_o)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign mtvec_o        = {mtvec_base_q, 2'b00};
  assign mscratch_o     = mscratch_q;
  assign mstatus_mpie_o = mstatus_mpie_q;
  assign mstatus_mpp_o  = mstatus_mpp_q;
  assign stack_enable_o = mstack_en_q;
  assign stack_frame_o  = mstack_frame_q;

  always_comb begin
    stack_before_o.frame  = written_frame;
    stack_before_o.pframe = written_pframe;
    stack_before_o.mpie   = written_mpie;
    stack_before_o.mpp    = written_mpp;
  end
  assign mepc_o             = {mepc_q, 1'b0};
  assign priv_o             = priv_q;
  assign data_priv_o        = (mstatus_mprv_q && (priv_q == PRIV_M)) ? mstatus_mpp_q : priv_q;
  assign mstatus_mie_o      = mstatus_mie_q;
  assign arb_slot_mode_o    = tcm_arb_slot_q;

  // Interrupts may enter now, and an mret would return with them enabled
  assign irq_enabled_o      = mie_meie_q && (mstatus_mie_q || (priv_q == PRIV_U));
  assign mret_irq_enabled_o = mie_meie_q && (mstatus_mpie_q || (mstatus_mpp_q == PRIV_U));

endmodule
