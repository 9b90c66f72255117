// Fetch front end, from the ITCM read to the two instructions offered to ID.
// IF1 reads a redirect target and the packet after it, then one packet a
// cycle. IF2 takes the raw words and their syndromes, and IF3 corrects and
// predecodes them and sends the first predicted-taken transfer's target back
// to IF1, which looks it up in the BTIC before it reads.
module ams_fetch
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned FETCH_QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
    parameter int unsigned BTIC_ENTRIES      = ams_pkg::BTIC_ENTRIES_DEFAULT
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     freeze_i,
    input  ams_pkg::fetch_redirect_t                                 redirect_i,
    output ams_pkg::itcm_fetch_req_t                                 itcm_req_o,
    input  logic                                                     itcm_gnt_i,
    input  logic                     [ ams_pkg::TCM_WORD_W-1:0]      itcm_even_rdata_i,
    input  logic                     [ ams_pkg::TCM_WORD_W-1:0]      itcm_odd_rdata_i,
    output ams_pkg::tcm_ecc_report_t                                 ecc_even_o,
    output ams_pkg::tcm_ecc_report_t                                 ecc_odd_o,
    output ams_pkg::fetch_instr_t    [                     1:0]      id_instr_o,
    input  logic                     [                     1:0]      id_issue_cnt_i,
    // BTIC notices and CSRs
    input  btic_notice_t                                             btic_notice_i,
    input  logic                                                     slave_flush_i,
    input  logic                     [$clog2(BTIC_ENTRIES)-1:0]      btic_csr_index_i,
    input  logic                                                     btic_csr_we_i,
    input  logic                     [                    31:0]      btic_csr_wdata_i,
    output logic                     [                    31:0]      btic_csr_rdata_o,
    // Execute check of the packets a hit supplied, answered a cycle later
    output logic                     [        BTIC_PACKETS-1:0]      btic_check_valid_o,
    output packet_addr_t             [        BTIC_PACKETS-1:0]      btic_check_addr_o,
    input  logic                     [        BTIC_PACKETS-1:0]      btic_check_fault_i,
    // Execute check of the same packets per word, beside the whole-packet fault
    input  logic                     [        BTIC_PACKETS-1:0][1:0] btic_check_word_fault_i = '0,
    // Execute check of the packets in IF2, per word and in the same cycle
    output packet_addr_t             [                     1:0]      pmp_if2_addr_o,
    input  logic                     [                     1:0][1:0] pmp_if2_deny_i = '0,
    // Interrupt vector read, and where a bad vector entry goes instead
    input  logic                                                     redirect_vector_i = 1'b0,
    input  logic                     [                    31:0]      trap_vector_i = '0,
    output logic                                                     vector_done_o,
    output logic                                                     vector_fault_o,
    output logic                                                     vector_ecc_o,
    output logic                     [                    31:0]      vector_target_o
);

  // The queue holds one packet more than the depth, so that a hit's three
  // packets fit behind the two head packets in the cycle its transfer issues
  localparam int unsigned QUEUE_SLOTS = FETCH_QUEUE_DEPTH + 1;
  localparam int unsigned COUNT_W = $clog2(QUEUE_SLOTS + 1);
  localparam int unsigned CREDIT_W = $clog2(QUEUE_SLOTS + 8);

  // Between stages
  logic                           lookahead_valid;
  logic        [       31:1]      lookahead_target;
  logic        [COUNT_W-1:0]      queue_count;
  logic        [        1:0]      queue_push_cnt;
  logic                           queue_flush;
  logic                           if3_hold;
  fetch_lane_t [        1:0]      if2_lane_q;
  fetch_lane_t [        1:0]      if3_lane_q;
  logic                           advance;
  logic                           vector_go;

  // Only the checker looks at the release count chosen
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        1:0]      queue_pop_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outcomes for each issue count
  logic        [        2:0][1:0] queue_push_by_issue;
  logic        [        2:0][1:0] queue_pop_by_issue;
  logic        [        2:0]      if3_hold_by_issue;

  assign advance     = !freeze_i;
  assign queue_flush = redirect_i.valid;

  // ---------------------------------------------------------------------------
  // IF1
  // ---------------------------------------------------------------------------

  // Only the checker looks at these two
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          if1_active;
  logic                          if1_lookup;  // target waits for its BTIC lookup
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          if1_first;
  logic         [           1:0] if1_start;
  logic                          if1_lead;
  logic         [HALFWORD_W-1:0] if1_lead_hw;
  logic                          if1_vector;
  fetch_lane_t  [           1:0] if1_lane;
  logic         [           1:0] if1_read;
  logic                          if1_done;

  logic                          btic_lookup_valid;
  logic         [          31:1] btic_lookup_target;
  logic                          btic_hit;
  logic                          btic_fill_free;
  btic_supply_t                  btic_supply;
  logic                          btic_hit_take;
  logic                          btic_miss_take;
  logic                          btic_supply_now;

  ams_fetch_if1 #(
      .QUEUE_SLOTS(QUEUE_SLOTS)
  ) u_if1 (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .advance_i           (advance),
      .redirect_i          (redirect_i),
      .redirect_vector_i   (redirect_vector_i),
      .lookahead_valid_i   (lookahead_valid),
      .lookahead_target_i  (lookahead_target),
      .vector_go_i         (vector_go),
      .vector_target_i     (vector_target_o[31:1]),
      .queue_count_i       (queue_count),
      .if2_lane_i          (if2_lane_q),
      .if3_lane_i          (if3_lane_q),
      .btic_hit_i          (btic_hit),
      .btic_fill_free_i    (btic_fill_free),
      .btic_supply_i       (btic_supply),
      .btic_lookup_valid_o (btic_lookup_valid),
      .btic_lookup_target_o(btic_lookup_target),
      .btic_hit_take_o     (btic_hit_take),
      .btic_miss_take_o    (btic_miss_take),
      .btic_supply_now_o   (btic_supply_now),
      .itcm_req_o          (itcm_req_o),
      .itcm_gnt_i          (itcm_gnt_i),
      .lane_o              (if1_lane),
      .read_o              (if1_read),
      .done_o              (if1_done),
      .first_o             (if1_first),
      .start_o             (if1_start),
      .lead_o              (if1_lead),
      .lead_hw_o           (if1_lead_hw),
      .vector_o            (if1_vector),
      .active_o            (if1_active),
      .lookup_pending_o    (if1_lookup)
  );

  // ---------------------------------------------------------------------------
  // IF2
  // ---------------------------------------------------------------------------

  logic                  if2_first_q;
  logic [           1:0] if2_start_q;
  logic                  if2_lead_q;
  logic [HALFWORD_W-1:0] if2_lead_hw_q;
  logic                  if2_vector_q;
  logic                  if2_kill;

  // A back end redirect or a lookahead redirect drops the packets now in IF1
  // and IF2. Their reads still go on to IF3 for the ECC check.
  assign if2_kill = redirect_i.valid || lookahead_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if2_lane_q    <= '0;
      if2_first_q   <= 1'b0;
      if2_start_q   <= '0;
      if2_lead_q    <= 1'b0;
      if2_lead_hw_q <= '0;
      if2_vector_q  <= 1'b0;
    end else if (advance) begin
      for (int unsigned l = 0; l < 2; l++) begin
        if2_lane_q[l] <= if1_lane[l];
        if2_lane_q[l].read <= if1_done && if1_read[l];
        if2_lane_q[l].live  <= if1_done && if1_lane[l].live
                               && (redirect_i.valid || !lookahead_valid);
      end
      if2_first_q   <= if1_first;
      if2_start_q   <= if1_start;
      if2_lead_q    <= if1_lead;
      if2_lead_hw_q <= if1_lead_hw;
      if2_vector_q  <= if1_done && if1_vector;
    end
  end

  // The read data of a granted read shows for one cycle only. A slot cycle
  // lets the slave port read, so a word that arrives in a frozen cycle is
  // kept here until IF2 moves on.
  logic                  if2_hold_valid_q;
  logic [TCM_WORD_W-1:0] if2_hold_even_q;
  logic [TCM_WORD_W-1:0] if2_hold_odd_q;
  logic                  if2_hold_capture;

  assign if2_hold_capture = freeze_i && !if2_hold_valid_q
                          && (if2_lane_q[0].read || if2_lane_q[1].read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if2_hold_valid_q <= 1'b0;
    end else if (if2_hold_capture) begin
      if2_hold_valid_q <= 1'b1;
    end else if (advance) begin
      if2_hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if2_hold_even_q <= '0;
      if2_hold_odd_q  <= '0;
    end else if (if2_hold_capture) begin
      if2_hold_even_q <= itcm_even_rdata_i;
      if2_hold_odd_q  <= itcm_odd_rdata_i;
    end
  end

  logic [TCM_WORD_W-1:0]                  if2_even_word;
  logic [TCM_WORD_W-1:0]                  if2_odd_word;
  logic [           1:0][ TCM_WORD_W-1:0] if2_word;
  logic [           1:0][TCM_CHECK_W-1:0] if2_syndrome;

  assign if2_even_word = if2_hold_valid_q ? if2_hold_even_q : itcm_even_rdata_i;
  assign if2_odd_word  = if2_hold_valid_q ? if2_hold_odd_q : itcm_odd_rdata_i;

  for (genvar l = 0; l < 2; l++) begin : gen_if2_lane
    assign if2_word[l] = if2_lane_q[l].addr[0] ? if2_odd_word : if2_even_word;

    ams_secded_syndrome u_syndrome (
        .word_i    (if2_word[l]),
        .syndrome_o(if2_syndrome[l])
    );
  end

  // Execute check of both words of every packet read. The answer only marks
  // halfwords as faulted and never changes the predecode, so a BTIC fill holds
  // the same stream whatever the privilege was when it was fetched.
  assign pmp_if2_addr_o = {if2_lane_q[1].addr, if2_lane_q[0].addr};

  // ---------------------------------------------------------------------------
  // IF3
  // ---------------------------------------------------------------------------

  logic [           1:0][ TCM_WORD_W-1:0] if3_word_q;
  logic [           1:0][TCM_CHECK_W-1:0] if3_syndrome_q;
  logic                                   if3_first_q;
  logic [           1:0]                  if3_start_q;
  logic                                   if3_lead_q;
  logic [HALFWORD_W-1:0]                  if3_lead_hw_q;
  logic                                   if3_fresh_q;
  logic                                   if3_vector_q;
  logic                                   if3_carry_valid_q;
  logic [HALFWORD_W-1:0]                  if3_carry_hw_q;
  logic [           1:0][            1:0] if3_pmp_deny_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if3_lane_q    <= '0;
      if3_pmp_deny_q <= '0;
      if3_first_q   <= 1'b0;
      if3_start_q   <= '0;
      if3_lead_q    <= 1'b0;
      if3_lead_hw_q <= '0;
      if3_fresh_q   <= 1'b0;
      if3_vector_q  <= 1'b0;
    end else if (advance) begin
      if (!if3_hold) begin
        for (int unsigned l = 0; l < 2; l++) begin
          if3_lane_q[l]      <= if2_lane_q[l];
          if3_lane_q[l].live <= if2_lane_q[l].live && !if2_kill;
        end
        if3_pmp_deny_q <= pmp_if2_deny_i;
        if3_first_q   <= if2_first_q;
        if3_start_q   <= if2_start_q;
        if3_lead_q    <= if2_lead_q;
        if3_lead_hw_q <= if2_lead_hw_q;
        if3_fresh_q   <= 1'b1;
        if3_vector_q  <= if2_vector_q && !redirect_i.valid;
      end else begin
        if3_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && !if3_hold) begin
      if3_word_q     <= if2_word;
      if3_syndrome_q <= if2_syndrome;
    end
  end

  // Correction
  logic [1:0][TCM_DATA_W-1:0] if3_corrected;
  logic [1:0]                 if3_corrected_flag;
  logic [1:0]                 if3_uncorrectable_flag;
  logic [1:0][TCM_DATA_W-1:0] if3_data;
  logic [1:0]                 if3_error;
  logic [1:0]                 if3_ecc_fault;
  logic [1:0]                 if3_fault;

  for (genvar l = 0; l < 2; l++) begin : gen_if3_lane
    ams_secded_correct u_correct (
        .word_i         (if3_word_q[l]),
        .syndrome_i     (if3_syndrome_q[l]),
        .data_o         (if3_corrected[l]),
        .corrected_o    (if3_corrected_flag[l]),
        .uncorrectable_o(if3_uncorrectable_flag[l])
    );

    assign if3_error[l]     = if3_lane_q[l].read
                            && (if3_corrected_flag[l] || if3_uncorrectable_flag[l]);
    assign if3_ecc_fault[l] = if3_lane_q[l].read && if3_uncorrectable_flag[l];
    assign if3_fault[l] = if3_lane_q[l].fault || if3_ecc_fault[l];
    assign if3_data[l] = if3_lane_q[l].fault ? '0 : if3_corrected[l];
  end

  // ECC reports, once per read and wrong path included
  tcm_ecc_report_t [1:0] if3_report;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      if3_report[l].valid         = if3_error[l] && if3_fresh_q && advance;
      if3_report[l].uncorrectable = if3_uncorrectable_flag[l];
      if3_report[l].addr          = if3_lane_q[l].addr[TCM_WORD_AW-1:0];
      if3_report[l].syndrome      = if3_syndrome_q[l];
      if3_report[l].data          = if3_corrected[l];
    end
    ecc_even_o = '0;
    ecc_odd_o  = '0;
    for (int unsigned l = 0; l < 2; l++) begin
      if (if3_lane_q[l].addr[0]) begin
        if (if3_report[l].valid) ecc_odd_o = if3_report[l];
      end else begin
        if (if3_report[l].valid) ecc_even_o = if3_report[l];
      end
    end
  end

  // Handler address from the vector word, or the trap vector for a bad entry
  logic [31:1] if3_vector_word;

  assign if3_vector_word = if3_start_q[1] ? if3_corrected[0][63:33] : if3_corrected[0][31:1];
  assign vector_done_o   = if3_vector_q && if3_fresh_q && !redirect_i.valid;
  assign vector_fault_o  = if3_lane_q[0].fault || if3_uncorrectable_flag[0];
  assign vector_ecc_o    = !if3_lane_q[0].fault && if3_uncorrectable_flag[0];
  assign vector_target_o = vector_fault_o ? trap_vector_i : {if3_vector_word, 1'b0};
  assign vector_go       = vector_done_o && advance;

  // Lookahead decoder
  hw_mask_t [           1:0] if3_hw_valid;
  hw_mask_t [           1:0] if3_hw_is32;
  hw_mask_t [           1:0] if3_hw_taken;
  logic                      if3_redirect;
  logic     [          31:1] if3_target;
  logic                      if3_carry_valid;
  logic     [HALFWORD_W-1:0] if3_carry_hw;

  ams_fetch_predecode u_predecode (
      .addr_i       (if3_lane_q[0].addr),
      .data_i       (if3_data),
      .present_i    ({if3_lane_q[1].live, if3_lane_q[0].live}),
      .fault_i      (if3_fault),
      .first_i      (if3_first_q),
      .start_hw_i   (if3_start_q),
      .carry_valid_i(if3_carry_valid_q),
      .lead_i       (if3_lead_q),
      .carry_hw_i   ((if3_first_q && if3_lead_q) ? if3_lead_hw_q : if3_carry_hw_q),
      .hw_valid_o   (if3_hw_valid),
      .hw_is32_o    (if3_hw_is32),
      .hw_taken_o   (if3_hw_taken),
      .redirect_o   (if3_redirect),
      .target_o     (if3_target),
      .carry_valid_o(if3_carry_valid),
      .carry_hw_o   (if3_carry_hw)
  );

  // The redirect goes out once, in the first IF3 cycle of the packet
  assign lookahead_valid  = if3_redirect && if3_fresh_q && if3_lane_q[0].live;
  assign lookahead_target = if3_target;

  // Packets for the queue
  fetch_packet_t [1:0] if3_packet;
  fetch_packet_t [1:0] if3_checked_packet;
  logic          [1:0] if3_push;
  logic          [1:0] if3_push_cnt;
  logic                if3_merge;
  logic          [2:0] if3_room_by_pop;
  logic          [2:0] if3_room_by_issue;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      if3_packet[l].addr         = if3_lane_q[l].addr;
      if3_packet[l].data         = if3_data[l];
      if3_packet[l].hw_valid     = if3_hw_valid[l];
      if3_packet[l].hw_is32      = if3_hw_is32[l];
      if3_packet[l].hw_taken     = if3_hw_taken[l];
      if3_packet[l].hw_fault     = {PACKET_SLOTS{if3_fault[l]}};
      if3_packet[l].hw_fault_ecc = {PACKET_SLOTS{if3_ecc_fault[l] && !if3_lane_q[l].fault}};
      if3_packet[l].btic_hit     = 1'b0;
      if3_packet[l].hold         = 1'b0;
      if3_packet[l].odd          = if3_lane_q[l].odd;
      if3_push[l]                = if3_lane_q[l].live && if3_hw_valid[l] != '0;
    end
    for (int unsigned l = 0; l < 2; l++) begin
      if3_checked_packet[l] = if3_packet[l];
      for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
        if (if3_pmp_deny_q[l][k/2]) if3_checked_packet[l].hw_fault[k] = 1'b1;
      end
    end
    if3_push_cnt = 2'(if3_push[0]) + 2'(if3_push[1]);
    if3_merge = if3_push[0] && if3_lane_q[0].merge;
    // Room for every release count
    for (int unsigned p = 0; p < 3; p++) begin
      if3_room_by_pop[p] = CREDIT_W'(queue_count) + CREDIT_W'(if3_push_cnt)
                         - CREDIT_W'(if3_merge) <= CREDIT_W'(QUEUE_SLOTS + p);
    end
    // Both packets go in together or IF3 holds them
    for (int unsigned c = 0; c < 3; c++) begin
      unique case (queue_pop_by_issue[c])
        2'd0:    if3_room_by_issue[c] = if3_room_by_pop[0];
        2'd1:    if3_room_by_issue[c] = if3_room_by_pop[1];
        default: if3_room_by_issue[c] = if3_room_by_pop[2];
      endcase
      if3_hold_by_issue[c] = if3_push_cnt != 2'd0 && !if3_room_by_issue[c] && !redirect_i.valid;
    end
  end

  // Queue input: a BTIC hit's packets or what IF3 holds, never both, because
  // a lookup waits for IF3 to be empty
  fetch_packet_t [BTIC_PACKETS-1:0] queue_push_packet;
  logic                             queue_push_merge;
  logic                             queue_push_supply;
  logic          [             1:0] if3_push_done;

  always_comb begin
    queue_push_supply = btic_supply_now && !redirect_i.valid;
    if (queue_push_supply) begin
      queue_push_packet = btic_supply.packet;
      queue_push_merge  = 1'b0;
    end else begin
      queue_push_packet = {fetch_packet_t'('0), if3_checked_packet[1], if3_checked_packet[0]};
      queue_push_merge  = if3_merge;
    end
    for (int unsigned c = 0; c < 3; c++) begin
      if (queue_push_supply) begin
        queue_push_by_issue[c] = btic_supply.packet_cnt;
      end else begin
        queue_push_by_issue[c] = (if3_hold_by_issue[c] || redirect_i.valid) ? 2'd0 : if3_push_cnt;
      end
    end
  end

  // The late issue count picks the outcome. A count of three never comes, and
  // it picks the same as one.
  always_comb begin
    unique case (id_issue_cnt_i)
      2'd0: begin
        if3_hold       = if3_hold_by_issue[0];
        queue_push_cnt = queue_push_by_issue[0];
        queue_pop_cnt  = queue_pop_by_issue[0];
      end
      2'd2: begin
        if3_hold       = if3_hold_by_issue[2];
        queue_push_cnt = queue_push_by_issue[2];
        queue_pop_cnt  = queue_pop_by_issue[2];
      end
      default: begin
        if3_hold       = if3_hold_by_issue[1];
        queue_push_cnt = queue_push_by_issue[1];
        queue_pop_cnt  = queue_pop_by_issue[1];
      end
    endcase
    for (int unsigned l = 0; l < 2; l++) begin
      if3_push_done[l] = !queue_push_supply && queue_push_cnt != 2'd0 && if3_push[l];
    end
  end

  // Halfwords for the open fill are taken in a packet's first IF3 cycle,
  // whether or not the queue takes it then, and reach the fill a cycle later.
  // Taking them at the push would hang the fill on the late issue count.
  logic          [ 1:0] collect_valid_q;
  fetch_packet_t [ 1:0] collect_packet_q;
  logic          [31:1] collect_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_valid_q  <= '0;
      collect_packet_q <= '0;
      collect_target_q <= '0;
    end else if (advance) begin
      for (int unsigned l = 0; l < 2; l++) begin
        collect_valid_q[l] <= if3_fresh_q && if3_lane_q[l].live && if3_lane_q[l].collect
                              && if3_hw_valid[l] != '0 && !redirect_i.valid;
      end
      collect_packet_q <= if3_packet;
      collect_target_q <= if3_target;
    end
  end

  // Target of a missed transfer issued. The issue count comes late in the
  // cycle, so we register it and the BTIC sees the release a cycle later.
  logic [1:0] btic_issue_miss;
  logic       btic_miss_issued_q;
  logic       btic_target_issued_q;

  assign btic_issue_miss[0] = id_instr_o[0].pred_taken && !id_instr_o[0].btic_hit;
  assign btic_issue_miss[1] = id_instr_o[1].pred_taken && !id_instr_o[1].btic_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btic_miss_issued_q   <= 1'b0;
      btic_target_issued_q <= 1'b0;
    end else if (advance) begin
      btic_target_issued_q <= btic_miss_issued_q && id_issue_cnt_i != '0 && !redirect_i.valid;
      if (redirect_i.valid) begin
        btic_miss_issued_q <= 1'b0;
      end else if (id_issue_cnt_i != '0) begin
        btic_miss_issued_q <= btic_issue_miss[id_issue_cnt_i[1]];
      end
    end
  end

  // BTIC
  ams_btic #(
      .ENTRIES(BTIC_ENTRIES)
  ) u_btic (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .en_i            (advance),
      .lookup_valid_i  (btic_lookup_valid),
      .lookup_target_i (btic_lookup_target),
      .lookup_take_i   (btic_hit_take || btic_miss_take),
      .lookup_hit_o    (btic_hit),
      .fill_free_o     (btic_fill_free),
      .supply_o        (btic_supply),
      .collect_valid_i (collect_valid_q),
      .collect_packet_i(collect_packet_q),
      .collect_target_i(collect_target_q),
      .stream_end_i    (redirect_i.valid),
      .notice_i        (btic_notice_i),
      .target_issued_i (btic_target_issued_q),
      .slave_flush_i   (slave_flush_i),
      .csr_index_i     (btic_csr_index_i),
      .csr_we_i        (btic_csr_we_i),
      .csr_wdata_i     (btic_csr_wdata_i),
      .csr_rdata_o     (btic_csr_rdata_o)
  );

  // Packets of the last hit for the execute check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btic_check_valid_o <= '0;
      btic_check_addr_o  <= '0;
    end else if (advance) begin
      for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
        btic_check_valid_o[p] <= btic_supply_now && !redirect_i.valid
                                 && 32'(p) < 32'(btic_supply.packet_cnt);
        btic_check_addr_o[p] <= btic_supply.packet[p].addr;
      end
    end
  end

  // Execute check of the packets the last hit supplied, against the settings
  // and privilege of this cycle. The fill kept only the faults that do not
  // depend on them (outside ITCM, uncorrectable).
  hw_mask_t [BTIC_PACKETS-1:0] btic_supply_fault;

  always_comb begin
    for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
      for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
        btic_supply_fault[p][k] = btic_check_valid_o[p]
            && (btic_check_fault_i[p] || btic_check_word_fault_i[p][k/2]);
      end
    end
  end

  // Boundary for the next packet of the stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if3_carry_valid_q <= 1'b0;
      if3_carry_hw_q    <= '0;
    end else if (advance && |if3_push_done) begin
      if3_carry_valid_q <= if3_carry_valid;
      if3_carry_hw_q    <= if3_carry_hw;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue and aligner
  // ---------------------------------------------------------------------------

  fetch_packet_t [1:0]      queue_head;
  logic          [1:0]      queue_head_valid;
  hw_mask_t      [2:0][1:0] aligner_hw_valid;
  logic          [2:0][1:0] aligner_pop_cnt;

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      queue_pop_by_issue[c] = redirect_i.valid ? 2'd0 : aligner_pop_cnt[c];
    end
  end

  ams_fetch_queue #(
      .DEPTH(QUEUE_SLOTS)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .en_i           (advance),
      .flush_i        (queue_flush),
      .issue_cnt_i    (id_issue_cnt_i),
      .push_cnt_i     (queue_push_by_issue),
      .pop_cnt_i      (queue_pop_by_issue),
      .head_hw_valid_i(aligner_hw_valid),
      .push_packet_i  (queue_push_packet),
      .push_merge_i   (queue_push_merge),
      .push_supply_i  (queue_push_supply),
      .tail_hit_i     (btic_lookup_valid && btic_hit),
      .tail_hit_we_i  (btic_supply_now && !redirect_i.valid),
      .supply_fault_i (btic_supply_fault),
      .head_o         (queue_head),
      .head_valid_o   (queue_head_valid),
      .count_o        (queue_count)
  );

  ams_fetch_aligner u_aligner (
      .head_i         (queue_head),
      .head_valid_i   (queue_head_valid),
      .instr_o        (id_instr_o),
      .head_hw_valid_o(aligner_hw_valid),
      .pop_cnt_o      (aligner_pop_cnt)
  );

endmodule
