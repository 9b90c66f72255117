// Fetch order harness: ams_fetch against a free ITCM and a free back end.
// A reference pc follows every redirect and every instruction that ID takes,
// using the offered instruction's own length and static prediction, and each
// offered slot must sit at the reference pc. One symbolic packet of the ITCM
// holds fixed data, so that every offered halfword from it can be compared.
module ams_fetch_order_harness
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned FETCH_QUEUE_DEPTH = 2,
    parameter int unsigned BTIC_ENTRIES      = 4,
    parameter bit          SMALL_DATA        = 1'b1,
    parameter bit          COVER_HIT         = 1'b0,
    parameter bit          CALM              = 1'b0,
    parameter bit          CHECK_FRESH       = 1'b0,
    parameter bit          COVER_SEQUENCE    = 1'b0,
    parameter bit          WARM_BTIC         = 1'b0,
    parameter bit          CHECK_BYTES       = 1'b1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         freeze_i,
    input logic                                         redirect_valid_i,
    input logic         [                    31:0]      redirect_target_i,
    input logic                                         itcm_gnt_i,
    input logic         [          TCM_WORD_W-1:0]      free_even_word_i,
    input logic         [          TCM_WORD_W-1:0]      free_odd_word_i,
    input logic         [                     1:0]      id_issue_cnt_i,
    input btic_notice_t                                 btic_notice_i,
    input logic                                         slave_flush_i,
    input logic         [$clog2(BTIC_ENTRIES)-1:0]      btic_csr_index_i,
    input logic                                         btic_csr_we_i,
    input logic         [                    31:0]      btic_csr_wdata_i,
    input logic         [        BTIC_PACKETS-1:0]      btic_check_fault_i,
    input logic         [        BTIC_PACKETS-1:0][1:0] btic_check_word_fault_i,
    input logic         [                     1:0][1:0] pmp_if2_deny_i
);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Reset once, at the start
  always_comb begin
    if (started) assume (rst_ni);
  end

  // Symbolic packet and its data. Flops without reset or initial value start
  // from any value and keep it. A zero check field reads as a clean word under
  // the SECDED stand-ins of the proof.
  packet_addr_t                  tracked_packet;
  logic         [TCM_DATA_W-1:0] tracked_choice;
  logic         [TCM_DATA_W-1:0] tracked_data;
  logic         [TCM_WORD_W-1:0] tracked_word;

  always_ff @(posedge clk_i) begin
    tracked_packet <= tracked_packet;
    tracked_choice <= tracked_choice;
  end

  assign tracked_word = {TCM_CHECK_W'(0), tracked_data};

  // Small data: each halfword read is one of eight values picked by three
  // free bits, and redirects land in the first 128 bytes of ITCM or of
  // address zero, which faults. The shaping is structural so that the
  // unrolled model folds the constants.
  localparam int unsigned ALPHABET_SIZE = 8;
  localparam logic [ALPHABET_SIZE-1:0][15:0] ALPHABET = {
    16'h8001,  // 16-bit, not a transfer, bit 15 set
    16'h0063,  // lower half of beq, taken when the upper half has bit 15 set
    16'h006F,  // lower half of jal
    16'h0013,  // lower half of addi
    16'hFCFD,  // c.bnez -2
    16'hC019,  // c.beqz +6
    16'hBFF5,  // c.j -4
    16'h0001  // c.nop
  };

  function automatic logic [TCM_DATA_W-1:0] shape_data(logic [TCM_DATA_W-1:0] choice);
    logic [TCM_DATA_W-1:0] data;
    for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
      data[16*k+:16] = ALPHABET[choice[3*k+:3]];
    end
    return data;
  endfunction

  fetch_redirect_t                  redirect;
  logic            [TCM_WORD_W-1:0] free_even_rdata;
  logic            [TCM_WORD_W-1:0] free_odd_rdata;

  assign redirect.valid = redirect_valid_i;

  if (SMALL_DATA) begin : gen_small_data
    assign redirect.target = {
      redirect_target_i[7] ? ITCM_BASE[31:7] : 25'd0, redirect_target_i[6:0]
    };
    assign free_even_rdata = {
      free_even_word_i[TCM_WORD_W-1:TCM_DATA_W], shape_data(free_even_word_i[TCM_DATA_W-1:0])
    };
    assign free_odd_rdata = {
      free_odd_word_i[TCM_WORD_W-1:TCM_DATA_W], shape_data(free_odd_word_i[TCM_DATA_W-1:0])
    };
    assign tracked_data = shape_data(tracked_choice);
  end else begin : gen_free_data
    assign redirect.target = redirect_target_i;
    assign free_even_rdata = free_even_word_i;
    assign free_odd_rdata  = free_odd_word_i;
    assign tracked_data    = tracked_choice;
  end

  // Device under proof
  itcm_fetch_req_t                    itcm_req;
  tcm_ecc_report_t                    ecc_even;
  tcm_ecc_report_t                    ecc_odd;
  fetch_instr_t    [             1:0] id_instr;
  logic            [  TCM_WORD_W-1:0] itcm_even_rdata;
  logic            [  TCM_WORD_W-1:0] itcm_odd_rdata;
  logic            [            31:0] btic_csr_rdata;
  logic            [BTIC_PACKETS-1:0] btic_check_valid;
  packet_addr_t    [BTIC_PACKETS-1:0] btic_check_addr;
  packet_addr_t    [             1:0] pmp_if2_addr;

  ams_fetch #(
      .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .BTIC_ENTRIES     (BTIC_ENTRIES)
  ) u_fetch (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .freeze_i               (freeze_i),
      .redirect_i             (redirect),
      .itcm_req_o             (itcm_req),
      .itcm_gnt_i             (itcm_gnt_i),
      .itcm_even_rdata_i      (itcm_even_rdata),
      .itcm_odd_rdata_i       (itcm_odd_rdata),
      .ecc_even_o             (ecc_even),
      .ecc_odd_o              (ecc_odd),
      .id_instr_o             (id_instr),
      .id_issue_cnt_i         (id_issue_cnt_i),
      .btic_notice_i          (btic_notice_i),
      .slave_flush_i          (slave_flush_i),
      .btic_csr_index_i       (btic_csr_index_i),
      .btic_csr_we_i          (btic_csr_we_i),
      .btic_csr_wdata_i       (btic_csr_wdata_i),
      .btic_csr_rdata_o       (btic_csr_rdata),
      .btic_check_valid_o     (btic_check_valid),
      .btic_check_addr_o      (btic_check_addr),
      .btic_check_fault_i     (btic_check_fault_i),
      .btic_check_word_fault_i(btic_check_word_fault_i),
      .pmp_if2_addr_o         (pmp_if2_addr),
      .pmp_if2_deny_i         (pmp_if2_deny_i)
  );

  // ITCM model: a granted bank read of the symbolic packet returns its word
  // in the next cycle, and every other read data is free
  logic tracked_in_itcm;
  logic tracked_odd;
  logic even_tracked_read;
  logic odd_tracked_read;
  logic even_tracked_q;
  logic odd_tracked_q;

  assign tracked_in_itcm = tracked_packet[PACKET_AW-1:ITCM_WORD_AW] == ITCM_BASE[31:16];
  assign tracked_odd = tracked_packet[0];
  assign even_tracked_read = itcm_req.req && itcm_gnt_i && itcm_req.even_en && tracked_in_itcm
                           && !tracked_odd && itcm_req.even_addr == tracked_packet[ITCM_BANK_AW:1];
  assign odd_tracked_read  = itcm_req.req && itcm_gnt_i && itcm_req.odd_en && tracked_in_itcm
                           && tracked_odd && itcm_req.odd_addr == tracked_packet[ITCM_BANK_AW:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_tracked_q <= 1'b0;
      odd_tracked_q  <= 1'b0;
    end else begin
      even_tracked_q <= even_tracked_read;
      odd_tracked_q  <= odd_tracked_read;
    end
  end

  assign itcm_even_rdata = even_tracked_q ? tracked_word : free_even_rdata;
  assign itcm_odd_rdata  = odd_tracked_q ? tracked_word : free_odd_rdata;

  // Back end contract
  logic [1:0] slots_valid;

  assign slots_valid = 2'(id_instr[0].valid) + 2'(id_instr[1].valid);

  always_comb begin
    if (rst_ni) begin
      issue_within_slots : assume (id_issue_cnt_i <= slots_valid);
      no_issue_on_redirect_or_freeze :
      assume (!(redirect.valid || freeze_i) || id_issue_cnt_i == 2'd0);
      grant_needs_request : assume (!itcm_gnt_i || itcm_req.req);
    end
  end

  // Calm back end: every read granted, no slot cycle, and ID takes every
  // offered instruction, so that a deeper bound fits the time limit
  if (CALM) begin : gen_calm
    always_comb begin
      if (rst_ni) begin
        calm_grant : assume (itcm_gnt_i == itcm_req.req);
        calm_no_freeze : assume (!freeze_i);
        calm_issue : assume (redirect.valid || id_issue_cnt_i == slots_valid);
      end
    end
  end

  // Reference pc and the successor of each slot. The first instruction of a
  // stream keeps bit 0 of its target, and its successor does not.
  logic                           expect_valid_q;
  logic              [31:0]       expect_pc_q;
  logic              [ 1:0][31:0] next_pc;
  fetch_prediction_t [ 1:0]       prediction;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      prediction[s] = static_prediction(id_instr[s].instr);
      if (id_instr[s].pred_taken) begin
        next_pc[s] = {id_instr[s].pc[31:1], 1'b0} + prediction[s].offset;
      end else begin
        next_pc[s] = {id_instr[s].pc[31:1], 1'b0} + (id_instr[s].compressed ? 32'd2 : 32'd4);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      expect_pc_q    <= '0;
    end else if (!freeze_i) begin
      if (redirect.valid) begin
        expect_valid_q <= 1'b1;
        expect_pc_q    <= redirect.target;
      end else if (id_issue_cnt_i == 2'd1) begin
        expect_pc_q <= next_pc[0];
      end else if (id_issue_cnt_i == 2'd2) begin
        expect_pc_q <= next_pc[1];
      end
    end
  end

  // Offered halfwords against the symbolic packet
  logic [1:0][31:0] upper_pc;
  logic [1:0]       lower_tracked;
  logic [1:0]       upper_tracked;
  logic [1:0][15:0] lower_expected;
  logic [1:0][15:0] upper_expected;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      upper_pc[s]       = id_instr[s].pc + 32'd2;
      lower_tracked[s]  = id_instr[s].pc[31:3] == tracked_packet;
      upper_tracked[s]  = upper_pc[s][31:3] == tracked_packet;
      lower_expected[s] = tracked_data[16*id_instr[s].pc[2:1]+:16];
      upper_expected[s] = tracked_data[16*upper_pc[s][2:1]+:16];
    end
  end

  // Properties
  always_comb begin
    if (started && rst_ni) begin
      nothing_before_first_redirect : assert (expect_valid_q || !id_instr[0].valid);
      slot1_needs_slot0 : assert (!id_instr[1].valid || id_instr[0].valid);
      slot0_at_reference_pc : assert (!id_instr[0].valid || id_instr[0].pc == expect_pc_q);
      slot1_follows_slot0 : assert (!id_instr[1].valid || id_instr[1].pc == next_pc[0]);
      no_slot1_after_transfer : assert (!id_instr[1].valid || !id_instr[0].pred_taken);
    end
  end

  // Each slot's own bytes
  for (genvar s = 0; s < 2; s++) begin : gen_slot
    always_comb begin
      if (CHECK_BYTES && started && rst_ni && id_instr[s].valid && !id_instr[s].fault) begin
        length_matches_encoding :
        assert (id_instr[s].compressed == (id_instr[s].instr[1:0] != 2'b11));
        compressed_upper_zero :
        assert (!id_instr[s].compressed || id_instr[s].instr[31:16] == 16'h0000);
        prediction_matches_rule : assert (id_instr[s].pred_taken == prediction[s].taken);
        lower_half_from_itcm :
        assert (!lower_tracked[s] || id_instr[s].instr[15:0] == lower_expected[s]);
        upper_half_from_itcm :
        assert (id_instr[s].compressed || !upper_tracked[s]
                                       || id_instr[s].instr[31:16] == upper_expected[s]);
      end
    end
  end

  // BTIC freshness through the read path. A lane is stale once a flush comes
  // in or after its read cycle, and no stale halfword may reach a live fill.
  // The back end refetches in the cycle after every flush, and a slave write
  // owns ITCM in its cycle, as in the hart.
  if (CHECK_FRESH) begin : gen_fresh
    logic       flush_now;
    logic       flush_q;
    logic [1:0] if2_stale_q;
    logic [1:0] if3_stale_q;
    logic [1:0] collect_stale_q;
    logic       flushed_q;

    assign flush_now = u_fetch.u_btic.flush_any;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_q         <= 1'b0;
        if2_stale_q     <= '0;
        if3_stale_q     <= '0;
        collect_stale_q <= '0;
        flushed_q       <= 1'b0;
      end else begin
        flush_q   <= flush_now;
        flushed_q <= flushed_q || flush_now;
        if (!freeze_i) begin
          if2_stale_q     <= {2{flush_now}};
          collect_stale_q <= if3_stale_q | {2{flush_now}};
          if (!u_fetch.if3_hold) begin
            if3_stale_q <= if2_stale_q | {2{flush_now}};
          end else begin
            if3_stale_q <= if3_stale_q | {2{flush_now}};
          end
        end else begin
          if2_stale_q     <= if2_stale_q | {2{flush_now}};
          if3_stale_q     <= if3_stale_q | {2{flush_now}};
          collect_stale_q <= collect_stale_q | {2{flush_now}};
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        refetch_after_flush : assume (!flush_q || redirect.valid);
        slave_write_owns_itcm : assume (!slave_flush_i || !itcm_gnt_i);
      end
      if (started && rst_ni && u_fetch.u_btic.collect_now && !flush_now) begin
        collected_lane0_fresh : assert (!u_fetch.collect_valid_q[0] || !collect_stale_q[0]);
        collected_lane1_fresh : assert (!u_fetch.collect_valid_q[1] || !collect_stale_q[1]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (started && rst_ni) begin
        cover_collect_after_flush : cover (flushed_q && u_fetch.u_btic.collect_now);
      end
    end
  end

  // Reachability
  if (COVER_HIT) begin : gen_cover_hit
    always_ff @(posedge clk_i) begin
      if (started && rst_ni) begin
        cover_btic_hit :
        cover (id_instr[0].valid && id_instr[0].btic_hit && id_issue_cnt_i != 2'd0);
      end
    end
  end

  // A miss, its fill written into an entry, a hit on that entry, ID taking
  // the hit's target and a back end redirect after that
  if (COVER_SEQUENCE) begin : gen_cover_sequence
    logic        entry_filled_q;
    logic        entry_hit_q;
    logic [31:1] entry_hit_target_q;
    logic        hit_stream_taken_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_filled_q     <= 1'b0;
        entry_hit_q        <= 1'b0;
        entry_hit_target_q <= '0;
        hit_stream_taken_q <= 1'b0;
      end else begin
        if (u_fetch.u_btic.retire_write && !u_fetch.u_btic.flush_any) begin
          entry_filled_q <= 1'b1;
        end
        if (entry_filled_q && u_fetch.btic_supply_now && !redirect.valid
            && |u_fetch.u_btic.entry_hit) begin
          entry_hit_q        <= 1'b1;
          entry_hit_target_q <= u_fetch.btic_lookup_target;
        end
        if (entry_hit_q && !freeze_i && !redirect.valid && id_issue_cnt_i != 2'd0
            && id_instr[0].pc[31:1] == entry_hit_target_q) begin
          hit_stream_taken_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (started && rst_ni) begin
        cover_entry_filled : cover (entry_filled_q);
        cover_entry_hit : cover (entry_hit_q);
        cover_hit_target_taken : cover (hit_stream_taken_q);
        cover_redirect_after_hit : cover (hit_stream_taken_q && redirect.valid);
      end
    end
  end

  // Warm BTIC start. The task's script makes the entries' valid, tag and lock
  // bits and the round-robin pointer free out of reset, and the lines have no
  // reset. In cycle 1 every valid entry must hold a line as a fill would have
  // collected it from its tag, with this proof's ITCM data, and valid tags
  // must differ. Fills start empty.
  if (WARM_BTIC) begin : gen_warm
    localparam int unsigned ENTRIES = BTIC_ENTRIES;

    logic                           warm_start_q;
    logic       [ENTRIES-1:0]       entry_sound;
    logic       [ENTRIES-1:0]       entry_valid;
    logic       [ENTRIES-1:0][31:1] entry_tag;
    btic_line_t [ENTRIES-1:0]       entry_line;

    assign entry_valid = u_fetch.u_btic.entry_valid_q;
    assign entry_tag   = u_fetch.u_btic.entry_tag_q;
    assign entry_line  = u_fetch.u_btic.entry_line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        warm_start_q <= 1'b1;
      end else begin
        warm_start_q <= 1'b0;
      end
    end

    for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
      always_comb begin
        logic       [31:1] address;
        logic              in_alphabet;
        btic_line_t        line;

        line = entry_line[e];
        entry_sound[e] = ams_btic_line_pkg::btic_line_sound(entry_tag[e], line);

        // Data as this proof's ITCM returns it
        for (int unsigned i = 0; i < BTIC_HW; i++) begin
          address     = entry_tag[e] + 31'(i);
          in_alphabet = 1'b0;
          for (int unsigned k = 0; k < ALPHABET_SIZE; k++) begin
            if (line.hw[i] == ALPHABET[k]) in_alphabet = 1'b1;
          end
          if (SMALL_DATA && 32'(line.count) > i && address[31:16] == ITCM_BASE[31:16]) begin
            entry_sound[e] &= in_alphabet;
          end
          if (32'(line.count) > i && tracked_in_itcm && address[31:3] == tracked_packet) begin
            entry_sound[e] &= !line.fault[i] && line.hw[i] == tracked_data[16*address[2:1]+:16];
          end
        end
      end
    end

    logic tags_distinct;

    always_comb begin
      tags_distinct = 1'b1;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        for (int unsigned f = e + 1; f < ENTRIES; f++) begin
          if (entry_valid[e] && entry_valid[f] && entry_tag[e] == entry_tag[f]) begin
            tags_distinct = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (warm_start_q && started) begin
        warm_entries_sound : assume ((entry_valid & ~entry_sound) == '0);
        warm_tags_distinct : assume (tags_distinct);
      end
    end

    // A hit on an entry of the start state, then ID taking its target, a back
    // end redirect or a miss that opens a fill
    logic        start_hit;
    logic        start_hit_q;
    logic [31:1] start_hit_target_q;

    assign start_hit = u_fetch.btic_supply_now && !redirect.valid && |u_fetch.u_btic.entry_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_hit_q        <= 1'b0;
        start_hit_target_q <= '0;
      end else if (start_hit) begin
        start_hit_q        <= 1'b1;
        start_hit_target_q <= u_fetch.btic_lookup_target;
      end
    end

    always_ff @(posedge clk_i) begin
      if (started && rst_ni) begin
        cover_start_entry_hit : cover (start_hit);
        cover_start_target_taken :
        cover (start_hit_q && !freeze_i && !redirect.valid && id_issue_cnt_i != 2'd0
               && id_instr[0].pc[31:1] == start_hit_target_q);
        cover_redirect_after_start_hit : cover (start_hit_q && redirect.valid);
        cover_miss_opens_fill : cover (u_fetch.u_btic.open_now);
        cover_miss_after_start_hit : cover (start_hit_q && u_fetch.u_btic.open_now);
      end
    end
  end

  // Last instruction taken by ID was a predicted-taken transfer
  logic last_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= 1'b0;
    end else if (!freeze_i) begin
      if (redirect.valid) begin
        last_taken_q <= 1'b0;
      end else if (id_issue_cnt_i != 2'd0) begin
        last_taken_q <= id_instr[id_issue_cnt_i==2'd2].pred_taken;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      cover_target_taken :
      cover (last_taken_q && id_instr[0].valid && id_issue_cnt_i != 2'd0 && !id_instr[0].fault);
      cover_split_instr :
      cover (id_instr[0].valid && id_issue_cnt_i != 2'd0
                                 && !id_instr[0].compressed && id_instr[0].pc[2:1] == 2'd3
                                 && !id_instr[0].fault);
      cover_two_issued : cover (id_issue_cnt_i == 2'd2 && !id_instr[1].compressed);
      cover_taken_followed :
      cover (id_instr[0].valid && expect_valid_q && id_instr[0].pred_taken
                                    && id_issue_cnt_i != 2'd0 && !id_instr[0].fault);
      cover_tracked_offered :
      cover (id_instr[1].valid && !id_instr[1].fault
                                     && upper_tracked[1] && !id_instr[1].compressed);
    end
  end

endmodule
