// What a stacked mret must do cycle by cycle, worked out from the
// specification and the DTCM words it reads, for the restore proof and its
// simulator form. Cycle m is the first WB cycle of an mret with FRAME set that
// does not chain there, and age bit j is set in cycle m + 1 + j. A read made
// in t has its word on the DTCM data input in t + 1 and is applied in t + 2.
module ams_stack_restore_track
  import ams_pkg::*;
  import ams_secded_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = STACK_PMP_ENTRIES
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         freeze_i,
    // WB: an mret at its commit point, the frame bit and a chain
    input logic                         mret_ready_i,
    input logic                         frame_i,
    input logic                         chain_i,
    input logic [           31:0]       mret_pc_i,
    // State the mret finds in m
    input logic [           31:0]       x2_i,
    input logic [           31:0]       mscratch_i,
    input logic [PMP_ENTRIES-1:0][ 7:0] pmp_cfg_i,
    input logic [PMP_ENTRIES-1:0][31:0] pmp_addr_i,
    // DTCM word of the read made in the cycle before
    input logic [ TCM_WORD_W-1:0]       rdata_i,

    output logic                   start_o,
    output logic                   chain_first_o,
    output logic [           10:0] age_o,
    output logic                   window_o,
    // Reads
    output logic                   read_expected_o,
    output logic [TCM_WORD_AW-1:0] read_addr_o,
    // Register writes of this cycle
    output logic                   write_expected_o,
    output logic [            4:0] write_low_reg_o,
    output logic [            4:0] write_high_reg_o,
    output logic [           63:0] write_data_o,
    output logic                   commit_expected_o,
    output logic [           31:0] x2_commit_o,
    output logic                   fault_expected_o,
    output logic [           31:0] fault_tval_o,
    output logic                   chain_in_window_o,
    output logic [           31:0] fault_tval_held_o,
    // Seen in the cycle after the commit, the fault or the chain
    output logic                   committed_o,
    output logic                   faulted_o,
    output logic                   chained_o,
    output logic                   issue_due_o,
    // A fault's last doubleword may wait over frozen cycles
    output logic                   fault_settling_o,
    // Held from m
    output logic [           31:0] base_o,
    output logic                   good_o,
    output logic [           31:0] mscratch_o,
    output logic [           31:0] mret_pc_o,
    output logic [           63:0] dword0_o,
    output logic [           63:0] last_data_o,
    output logic [           31:0] mscratch_commit_o,
    // Read pipeline, for the induction helpers
    output logic                   stopped_o,
    output logic                   arrive_valid_o,
    output logic                   arrive_refused_o,
    output logic [            3:0] arrive_index_o,
    output logic                   use_valid_o,
    output logic                   use_bad_o,
    output logic                   use_uncorrectable_o,
    output logic [            3:0] use_index_o,
    output logic [           63:0] use_data_o,
    output logic                   dword0_good_o
);

  localparam int unsigned LAST_READ = STACK_DWORDS - 1;
  localparam int unsigned COMMIT_AGE = 10;

  // Machine-mode load of one word under PMP, as in the privileged
  // specification. The lowest-numbered entry that matches decides, an
  // unlocked one always allows, and no match allows.
  function automatic logic pmp_machine_read(
      logic [PMP_ENTRIES-1:0][7:0] cfg, logic [PMP_ENTRIES-1:0][31:0] addr, logic [31:0] byte_addr);
    logic [31:0] word;
    logic [31:0] lower;
    logic [31:0] ignore;
    logic        match;
    logic        allow;
    logic        decided;
    word    = {2'b00, byte_addr[31:2]};
    lower   = '0;
    allow   = 1'b1;
    decided = 1'b0;
    for (int unsigned entry = 0; entry < PMP_ENTRIES; entry++) begin
      ignore = addr[entry] ^ (addr[entry] + 32'd1);
      case (cfg[entry][4:3])
        2'd1: match = (word >= lower) && (word < addr[entry]);
        2'd2: match = word == addr[entry];
        2'd3: match = (word | ignore) == (addr[entry] | ignore);
        default: match = 1'b0;
      endcase
      if (match && !decided) begin
        decided = 1'b1;
        allow   = !cfg[entry][7] || cfg[entry][0];
      end
      lower = addr[entry];
    end
    return allow;
  endfunction

  // Window of the mret
  logic [COMMIT_AGE:0] age_q;
  logic                busy;
  logic                end_now;
  logic                stopped_q;

  assign busy          = |age_q;
  assign start_o       = mret_ready_i && frame_i && !chain_i && !busy;
  assign chain_first_o = mret_ready_i && frame_i && chain_i && !busy;
  assign window_o      = busy;

  logic [31:0] base_q;
  logic        good_q;
  logic [31:0] base;
  logic        good;

  assign base = start_o ? x2_i : base_q;
  assign good = start_o ? base_good(x2_i, DTCM_BASE, DTCM_BYTES) : good_q;

  // Read of this cycle: DW k in m + k while nothing has stopped the reads
  logic [ 3:0] read_index;
  logic        read_slot;
  logic        attempt;
  logic        allowed;
  logic [31:0] read_byte_addr;

  always_comb begin
    read_index = '0;
    read_slot  = start_o;
    for (int unsigned dword = 1; dword <= LAST_READ; dword++) begin
      if (age_q[dword-1]) begin
        read_index = 4'(dword);
        read_slot  = 1'b1;
      end
    end
  end

  assign read_byte_addr = base + 32'(read_index) * 32'd8;
  assign allowed = good && pmp_machine_read(
      pmp_cfg_i, pmp_addr_i, read_byte_addr
  ) && pmp_machine_read(
      pmp_cfg_i, pmp_addr_i, read_byte_addr + 32'd4
  );
  assign attempt = read_slot && !(busy && stopped_q) && !chain_i;
  assign read_expected_o = attempt && allowed;
  assign read_addr_o = TCM_WORD_AW'(read_byte_addr[14:3]);

  // Word of last cycle's read, corrected with the code's parity rows
  logic                      arrive_valid_q;
  logic                      arrive_refused_q;
  logic [               3:0] arrive_index_q;
  logic [SECDED_CHECK_W-1:0] syndrome;
  logic [ SECDED_DATA_W-1:0] flip;
  logic [ SECDED_DATA_W-1:0] corrected;
  logic                      uncorrectable;
  logic                      arrive_bad;

  always_comb begin
    for (int unsigned check = 0; check < SECDED_CHECK_W; check++) begin
      syndrome[check] = ^(rdata_i[SECDED_DATA_W-1:0] & SECDED_ROW_MASK[check])
                      ^ rdata_i[SECDED_DATA_W+check];
    end
    for (int unsigned data_bit = 0; data_bit < SECDED_DATA_W; data_bit++) begin
      logic [SECDED_CHECK_W-1:0] column;
      for (int unsigned check = 0; check < SECDED_CHECK_W; check++) begin
        column[check] = SECDED_ROW_MASK[check][data_bit];
      end
      flip[data_bit] = syndrome == column;
    end
  end

  assign corrected     = rdata_i[SECDED_DATA_W-1:0] ^ flip;
  assign uncorrectable = (syndrome != '0) && (flip == '0) && ($countones(syndrome) != 1);
  assign arrive_bad    = arrive_refused_q || uncorrectable;

  // Doubleword applied this cycle
  logic        use_valid_q;
  logic        use_bad_q;
  logic        use_uncorrectable_q;
  logic [ 3:0] use_index_q;
  logic [63:0] use_data_q;
  logic        in_window;

  assign in_window = busy && !chain_i;

  assign fault_expected_o = in_window && use_valid_q && use_bad_q;
  assign fault_tval_o = base_q + 32'(use_index_q) * 32'd8;
  assign write_expected_o = in_window && use_valid_q && !use_bad_q
                         && (use_index_q != 4'd0) && (use_index_q != 4'(LAST_READ));
  assign write_low_reg_o = low_register(32'(use_index_q));
  assign write_high_reg_o = high_register(32'(use_index_q));
  assign write_data_o = use_data_q;
  assign commit_expected_o = in_window && age_q[COMMIT_AGE] && !fault_expected_o;
  assign chain_in_window_o = busy && chain_i;
  assign end_now = chain_i || fault_expected_o || commit_expected_o;

  // x2 and mscratch at the commit, exchanged when the frame returns to U-mode
  logic [31:0] mscratch_q;
  logic [31:0] mret_pc_q;
  logic [63:0] dword0_q;
  logic        dword0_good_q;
  logic [31:0] frame_top;
  logic        to_user;

  assign frame_top = base_q + STACK_FRAME_BYTES;
  assign to_user = dword0_q[32+STATUS_MPP_LSB+:2] != 2'b11;
  assign x2_commit_o = to_user ? mscratch_q : frame_top;
  assign mscratch_commit_o = to_user ? frame_top : mscratch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!freeze_i) begin
      if (start_o) begin
        age_q <= 11'd1;
      end else if (busy && end_now) begin
        age_q <= '0;
      end else begin
        age_q <= {age_q[COMMIT_AGE-1:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q     <= '0;
      good_q     <= 1'b0;
      mscratch_q <= '0;
      mret_pc_q  <= '0;
    end else if (!freeze_i && start_o) begin
      base_q     <= x2_i;
      good_q     <= good;
      mscratch_q <= mscratch_i;
      mret_pc_q  <= mret_pc_i;
    end
  end

  // A refused read or an uncorrectable word stops the reads. The read
  // already made in the cycle a bad word arrives still goes ahead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (!freeze_i) begin
      if (start_o) begin
        stopped_q <= !allowed;
      end else if ((attempt && !allowed) || (busy && arrive_valid_q && arrive_bad)) begin
        stopped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q      <= 1'b0;
      arrive_refused_q    <= 1'b0;
      arrive_index_q      <= '0;
      use_valid_q         <= 1'b0;
      use_bad_q           <= 1'b0;
      use_uncorrectable_q <= 1'b0;
      use_index_q         <= '0;
      use_data_q          <= '0;
      dword0_q            <= '0;
      dword0_good_q       <= 1'b0;
    end else if (!freeze_i) begin
      arrive_valid_q   <= attempt;
      arrive_refused_q <= !allowed;
      arrive_index_q   <= read_index;
      use_valid_q      <= arrive_valid_q && busy && !chain_i;
      if (arrive_valid_q) begin
        use_bad_q           <= arrive_bad;
        use_uncorrectable_q <= !arrive_refused_q && uncorrectable;
        use_index_q         <= arrive_index_q;
        use_data_q          <= corrected;
      end
      if (arrive_valid_q && arrive_index_q == 4'd0) begin
        dword0_q      <= corrected;
        dword0_good_q <= !arrive_bad && !chain_i;
      end else if (busy && end_now) begin
        dword0_good_q <= 1'b0;
      end
    end
  end

  // Outcome, seen in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_o <= 1'b0;
      faulted_o <= 1'b0;
      chained_o <= 1'b0;
      issue_due_o <= 1'b0;
      fault_settling_o <= 1'b0;
      fault_tval_held_o <= '0;
    end else begin
      if (fault_expected_o && !freeze_i) begin
        fault_tval_held_o <= fault_tval_o;
      end
      committed_o <= commit_expected_o && !freeze_i;
      faulted_o   <= fault_expected_o && !freeze_i;
      chained_o   <= chain_in_window_o && !freeze_i;
      if (commit_expected_o && !freeze_i) begin
        issue_due_o <= 1'b1;
      end else if (!freeze_i) begin
        issue_due_o <= 1'b0;
      end
      if (fault_expected_o && !freeze_i) begin
        fault_settling_o <= 1'b1;
      end else if (!freeze_i) begin
        fault_settling_o <= 1'b0;
      end
    end
  end

  assign age_o               = age_q;
  assign base_o              = base_q;
  assign good_o              = good_q;
  assign mscratch_o          = mscratch_q;
  assign mret_pc_o           = mret_pc_q;
  assign dword0_o            = dword0_q;
  assign last_data_o         = use_data_q;
  assign stopped_o           = stopped_q;
  assign arrive_valid_o      = arrive_valid_q;
  assign arrive_refused_o    = arrive_refused_q;
  assign arrive_index_o      = arrive_index_q;
  assign use_valid_o         = use_valid_q;
  assign use_bad_o           = use_bad_q;
  assign use_uncorrectable_o = use_uncorrectable_q;
  assign use_index_o         = use_index_q;
  assign use_data_o          = use_data_q;
  assign dword0_good_o       = dword0_good_q;

endmodule
