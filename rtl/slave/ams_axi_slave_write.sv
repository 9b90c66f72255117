// Write channel of the AXI4 slave port.
// One write burst is open from its address to its response, and its beats
// wait in a two-entry queue and run one at a time. A full beat is one write, a
// partial beat reads its word once, keeps the merge in a held copy that
// follows every other requester's write to that word, and writes it. ITCM
// accesses, the read of a partial beat included, are requested in slot cycles
// only.
module ams_axi_slave_write
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tcm_ready_i,
    input logic slot_i,

    // AXI write address, data and response
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [      ID_W-1:0] s_axi_awid_i,
    input  logic [          31:0] s_axi_awaddr_i,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [TCM_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [      ID_W-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,

    // TCM access
    output beat_req_t                        write_sched_req_o,
    input  logic                             sched_write_gnt_i,
    input  logic            [TCM_WORD_W-1:0] itcm_even_rdata_i,
    input  logic            [TCM_WORD_W-1:0] itcm_odd_rdata_i,
    input  logic            [TCM_WORD_W-1:0] dtcm_rdata_i,
    input  tcm_req_t                         itcm_snoop_i,
    input  tcm_req_t                         dtcm_snoop_i,
    output tcm_ecc_report_t                  write_ecc_o,
    output logic                             write_ecc_dtcm_o,
    output logic                             itcm_write_pending_o,
    output logic                             itcm_write_done_o
);

  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [TCM_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } write_beat_t;

  // Open burst
  logic                     open_q;
  burst_t                   burst_q;
  logic   [       ID_W-1:0] id_q;
  logic   [AXI_BEATS_W-1:0] run_left_q;
  logic   [AXI_BEATS_W-1:0] accept_left_q;
  logic   [            1:0] resp_q;
  logic                     bvalid_q;
  logic   [            1:0] bresp_q;
  logic   [           31:0] next_addr;
  logic                     aw_accept;
  logic                     w_accept;
  logic                     b_accept;

  ams_axi_slave_burst u_burst (
      .burst_i    (burst_q),
      .next_addr_o(next_addr)
  );

  // Beat queue
  write_beat_t       queue_q     [QUEUE_DEPTH];
  logic              write_ptr_q;
  logic              read_ptr_q;
  logic        [1:0] count_q;
  logic              head_valid;
  write_beat_t       head;

  assign s_axi_awready_o = tcm_ready_i && !open_q;
  assign s_axi_wready_o  = tcm_ready_i && open_q && (count_q < 2'(QUEUE_DEPTH))
                           && (accept_left_q != '0);
  assign aw_accept = s_axi_awvalid_i && s_axi_awready_o;
  assign w_accept = s_axi_wvalid_i && s_axi_wready_o;
  assign b_accept = bvalid_q && s_axi_bready_i;

  assign head_valid = count_q != '0;
  assign head = queue_q[read_ptr_q];

  // Beat decode
  target_e                   target;
  logic                      dtcm;
  logic    [TCM_WORD_AW-1:0] word;
  logic                      full;
  logic                      empty_strobe;

  assign target       = decode_target(burst_q.addr);
  assign dtcm         = target == TARGET_DTCM;
  assign word         = word_addr(burst_q.addr, dtcm);
  assign full         = &head.strb;
  assign empty_strobe = head.strb == '0;

  // Held copy and its snoop. The granted write is registered before it is
  // compared and merged, because the grant waits on fetch's request and the
  // BTIC lookup behind it. A write seen a cycle late is merged into the held
  // copy, and into the write itself when that goes out in the next cycle.
  beat_state_e                  state_q;
  logic        [TCM_DATA_W-1:0] held_q;
  tcm_req_t                     snoop;
  tcm_req_t                     snoop_q;
  logic                         snoop_hit;
  logic        [TCM_DATA_W-1:0] snoop_merged;

  assign snoop = dtcm ? dtcm_snoop_i : itcm_snoop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_q <= '0;
    end else begin
      snoop_q <= snoop;
    end
  end

  assign snoop_hit    = snoop_q.req && snoop_q.we && (snoop_q.addr == word);
  assign snoop_merged = merge_bytes(snoop_q.wdata[TCM_DATA_W-1:0], head.data, head.strb);

  // Returned word of a partial beat
  logic [ TCM_WORD_W-1:0] raw_word;
  logic [ TCM_DATA_W-1:0] corrected_data;
  logic [TCM_CHECK_W-1:0] syndrome;
  logic                   corrected;
  logic                   uncorrectable;

  always_comb begin
    if (dtcm) begin
      raw_word = dtcm_rdata_i;
    end else if (word[0]) begin
      raw_word = itcm_odd_rdata_i;
    end else begin
      raw_word = itcm_even_rdata_i;
    end
  end

  ams_secded_dec u_dec (
      .word_i         (raw_word),
      .data_o         (corrected_data),
      .syndrome_o     (syndrome),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // Beat sequencing
  logic                         want_write;
  logic                         want_read;
  logic                         slot_ok;
  logic                         beat_done;
  logic        [           1:0] beat_resp;
  beat_state_e                  state_d;
  logic                         held_load;
  logic        [TCM_DATA_W-1:0] held_d;
  logic        [TCM_DATA_W-1:0] write_data;
  logic        [TCM_WORD_W-1:0] write_word;

  assign slot_ok = dtcm || slot_i;

  always_comb begin
    want_write = 1'b0;
    want_read  = 1'b0;
    beat_done  = 1'b0;
    beat_resp  = AXI_RESP_OKAY;
    state_d    = state_q;
    held_load  = 1'b0;
    held_d     = snoop_merged;
    case (state_q)
      BEAT_ISSUE: begin
        if (head_valid) begin
          if (target == TARGET_NONE) begin
            beat_done = 1'b1;
            beat_resp = AXI_RESP_DECERR;
          end else if (empty_strobe) begin
            beat_done = 1'b1;
          end else if (full) begin
            want_write = 1'b1;
            beat_done  = slot_ok && sched_write_gnt_i;
          end else begin
            want_read = 1'b1;
            if (slot_ok && sched_write_gnt_i) begin
              state_d = BEAT_READ;
            end
          end
        end
      end
      BEAT_READ: begin
        // A write granted in the return cycle is newer than the word read, and
        // it is merged from the registered snoop in the first write cycle
        if (uncorrectable) begin
          beat_done = 1'b1;
          beat_resp = AXI_RESP_SLVERR;
          state_d   = BEAT_ISSUE;
        end else begin
          held_load = 1'b1;
          held_d    = merge_bytes(corrected_data, head.data, head.strb);
          state_d   = BEAT_WRITE;
        end
      end
      BEAT_WRITE: begin
        want_write = 1'b1;
        held_load  = snoop_hit;
        if (slot_ok && sched_write_gnt_i) begin
          beat_done = 1'b1;
          state_d   = BEAT_ISSUE;
        end
      end
      default: begin
        state_d = BEAT_ISSUE;
      end
    endcase
  end

  always_comb begin
    if (state_q != BEAT_WRITE) begin
      write_data = head.data;
    end else if (snoop_hit) begin
      write_data = snoop_merged;
    end else begin
      write_data = held_q;
    end
  end

  ams_secded_enc u_enc (
      .data_i(write_data),
      .word_o(write_word)
  );

  always_comb begin
    write_sched_req_o       = '0;
    write_sched_req_o.req   = (want_read || want_write) && slot_ok;
    write_sched_req_o.dtcm  = dtcm;
    write_sched_req_o.we    = want_write;
    write_sched_req_o.addr  = word;
    write_sched_req_o.wdata = write_word;
  end

  // The read of a partial ITCM beat takes a slot as well, so that its write
  // lands one slot period later whatever fetch does in between
  assign itcm_write_pending_o = (want_read || want_write) && (target == TARGET_ITCM);
  assign itcm_write_done_o = want_write && (target == TARGET_ITCM) && slot_i && sched_write_gnt_i;

  always_comb begin
    write_ecc_o               = '0;
    write_ecc_o.valid         = (state_q == BEAT_READ) && (corrected || uncorrectable);
    write_ecc_o.uncorrectable = uncorrectable;
    write_ecc_o.addr          = word;
    write_ecc_o.syndrome      = syndrome;
    write_ecc_o.data          = corrected_data;
  end

  assign write_ecc_dtcm_o = dtcm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BEAT_ISSUE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_load) begin
      held_q <= held_d;
    end
  end

  // Burst bookkeeping
  logic last_done;

  assign last_done = beat_done && (run_left_q == AXI_BEATS_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (aw_accept || b_accept) begin
      open_q <= aw_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q       <= '0;
      id_q          <= '0;
      run_left_q    <= '0;
      accept_left_q <= '0;
      resp_q        <= AXI_RESP_OKAY;
    end else if (aw_accept) begin
      burst_q       <= burst_start(s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i);
      id_q          <= s_axi_awid_i;
      run_left_q    <= AXI_BEATS_W'(s_axi_awlen_i) + 1'b1;
      accept_left_q <= AXI_BEATS_W'(s_axi_awlen_i) + 1'b1;
      resp_q        <= AXI_RESP_OKAY;
    end else begin
      if (beat_done) begin
        burst_q.addr <= next_addr;
        run_left_q   <= run_left_q - 1'b1;
        resp_q       <= resp_worst(resp_q, beat_resp);
      end
      if (w_accept) begin
        accept_left_q <= accept_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AXI_RESP_OKAY;
    end else if (last_done || b_accept) begin
      bvalid_q <= last_done;
      bresp_q  <= resp_worst(resp_q, beat_resp);
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bid_o    = id_q;
  assign s_axi_bresp_o  = bresp_q;

  // Beat queue pointers
  always_ff @(posedge clk_i) begin
    if (w_accept) begin
      queue_q[write_ptr_q] <= '{data: s_axi_wdata_i, strb: s_axi_wstrb_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= '0;
    end else begin
      if (w_accept) begin
        write_ptr_q <= !write_ptr_q;
      end
      if (beat_done) begin
        read_ptr_q <= !read_ptr_q;
      end
      if (w_accept != beat_done) begin
        count_q <= w_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
