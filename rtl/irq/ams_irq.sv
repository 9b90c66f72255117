// Interrupt controller
// Each source arrives synchronized and its pending bit follows the level or is
// set by a rising edge. Enabled pending sources above the threshold enter a
// priority tree that picks eight-source group winners in cycle 0 and the
// overall winner in cycle 1, so req_o and chain_o come from flops in cycle 2
// after comparing the winner with the current and the saved level. A take, an
// mret, an exception entry or a write to any controller CSR empties the tree,
// so a request computed from older state is never shown.
module ams_irq
  import ams_pkg::*;
  import ams_irq_pkg::*;
#(
    parameter int unsigned NUM_IRQ = ams_pkg::NUM_IRQ_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [NUM_IRQ-1:0] irq_i,
    input  logic               csr_valid_i,
    input  logic [       11:0] csr_addr_i,
    input  logic               csr_write_i,
    input  logic [       31:0] csr_wdata_i,
    output logic [       31:0] csr_rdata_o,
    output logic               csr_hit_o,
    output logic               req_o,
    output logic [        5:0] req_id_o,
    output logic [        3:0] req_prio_o,
    input  logic               take_i,
    input  logic               mret_i,
    input  logic               exception_i,
    output logic               chain_o,
    output logic [        5:0] chain_id_o,
    input  logic               chain_take_i,
    output logic [       31:0] req_vector_o,
    output logic [       31:0] chain_vector_o,
    output logic [        3:0] level_o,
    output logic [        3:0] saved_o,
    // A stacked mret puts both levels back from its frame
    input  logic               restore_i = 1'b0,
    input  logic [        3:0] restore_level_i = '0,
    input  logic [        3:0] restore_saved_i = '0,
    output logic               wake_o
);

  localparam int unsigned NUM_GROUPS = NUM_IRQ / IRQ_GROUP_SIZE;
  localparam int unsigned CSR_W = 32;
  localparam int unsigned PRIO_CSRS = IRQ_MAX / IRQ_PRIO_PER_CSR;

  if (NUM_IRQ < IRQ_GROUP_SIZE || NUM_IRQ > IRQ_MAX || NUM_IRQ % IRQ_GROUP_SIZE != 0) begin : gen_size_check
    $error("NUM_IRQ must be a multiple of 8 from 8 to 64");
  end

  // ---------------------------------------------------------------------------
  // Programming registers
  // ---------------------------------------------------------------------------

  logic [   NUM_IRQ-1:0]                 enable_q;
  logic [   NUM_IRQ-1:0]                 trig_q;
  logic [   NUM_IRQ-1:0][IRQ_PRIO_W-1:0] prio_q;
  logic [IRQ_PRIO_W-1:0]                 thresh_q;
  logic [IRQ_PRIO_W-1:0]                 level_q;
  logic [IRQ_PRIO_W-1:0]                 saved_q;
  logic [VEC_BASE_W-1:0]                 vec_base_q;
  logic [  IRQ_ID_W-1:0]                 last_id_q;

  // ---------------------------------------------------------------------------
  // Pending bits
  // ---------------------------------------------------------------------------

  // The lines come synchronized from ams_top, so cycle 0 of a request is the
  // first cycle in which irq_i holds it. Level pending bits and edge
  // detection both use it.
  logic [   NUM_IRQ-1:0]                 irq_sync_c0;
  logic [   NUM_IRQ-1:0]                 irq_prev_q;
  logic [   NUM_IRQ-1:0]                 irq_rise_c0;
  logic [   NUM_IRQ-1:0]                 edge_pend_q;
  logic [   NUM_IRQ-1:0]                 edge_pend_d;
  logic [   NUM_IRQ-1:0]                 edge_clear;
  logic [   NUM_IRQ-1:0]                 pend_c0;

  assign irq_sync_c0 = irq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_prev_q <= '0;
    end else begin
      irq_prev_q <= irq_sync_c0;
    end
  end

  assign irq_rise_c0 = irq_sync_c0 & ~irq_prev_q;

  // An edge arriving in the cycle its bit is cleared stays pending, because
  // it is a new event. Level sources keep their edge bit at zero.
  assign edge_pend_d = trig_q & ((edge_pend_q & ~edge_clear) | irq_rise_c0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_pend_q <= '0;
    end else begin
      edge_pend_q <= edge_pend_d;
    end
  end

  // Pending as software and the tree see it
  assign pend_c0 = (trig_q & (edge_pend_q | irq_rise_c0)) | (~trig_q & irq_sync_c0);

  // ---------------------------------------------------------------------------
  // CSR access
  // ---------------------------------------------------------------------------

  logic                                 csr_write;
  logic [  IRQ_MAX-1:0]                 enable_wide;
  logic [  IRQ_MAX-1:0]                 trig_wide;
  logic [  IRQ_MAX-1:0]                 pend_wide;
  logic [PRIO_CSRS-1:0][     CSR_W-1:0] prio_wide;
  logic [  IRQ_MAX-1:0]                 csr_new_wide;
  logic [  IRQ_MAX-1:0]                 csr_pend_clear_wide;
  logic                                 enable_write;
  logic                                 trig_write;
  logic                                 pend_write;
  logic                                 thresh_write;
  logic                                 level_write;
  logic                                 vec_write;
  logic                                 prio_write;
  logic [  NUM_IRQ-1:0][IRQ_PRIO_W-1:0] prio_d;

  assign enable_wide = IRQ_MAX'(enable_q);
  assign trig_wide   = IRQ_MAX'(trig_q);
  assign pend_wide   = IRQ_MAX'(pend_c0);
  assign prio_wide   = (PRIO_CSRS * CSR_W)'(prio_q);

  // Read and hit
  always_comb begin
    csr_hit_o   = 1'b1;
    csr_rdata_o = '0;
    case (csr_addr_i)
      CSR_MIRQEN0:    csr_rdata_o = enable_wide[CSR_W-1:0];
      CSR_MIRQEN1:    csr_rdata_o = enable_wide[IRQ_MAX-1:CSR_W];
      CSR_MIRQPEND0:  csr_rdata_o = pend_wide[CSR_W-1:0];
      CSR_MIRQPEND1:  csr_rdata_o = pend_wide[IRQ_MAX-1:CSR_W];
      CSR_MIRQTRIG0:  csr_rdata_o = trig_wide[CSR_W-1:0];
      CSR_MIRQTRIG1:  csr_rdata_o = trig_wide[IRQ_MAX-1:CSR_W];
      CSR_MIRQTHRESH: csr_rdata_o = CSR_W'(thresh_q);
      CSR_MIRQLEVEL:  csr_rdata_o = CSR_W'({saved_q, level_q});
      CSR_MIRQVEC:    csr_rdata_o = {vec_base_q, 2'b00};
      CSR_MIRQID:     csr_rdata_o = CSR_W'(last_id_q);
      default: begin
        if (csr_addr_i[11:3] == CSR_MIRQPRIO0[11:3]) begin
          csr_rdata_o = prio_wide[csr_addr_i[2:0]];
        end else begin
          csr_hit_o = 1'b0;
        end
      end
    endcase
  end

  // Write decode
  assign csr_write = csr_valid_i && csr_write_i && csr_hit_o;
  assign enable_write = csr_write && (csr_addr_i[11:1] == CSR_MIRQEN0[11:1]);
  assign pend_write = csr_write && (csr_addr_i[11:1] == CSR_MIRQPEND0[11:1]);
  assign trig_write = csr_write && (csr_addr_i[11:1] == CSR_MIRQTRIG0[11:1]);
  assign thresh_write = csr_write && (csr_addr_i == CSR_MIRQTHRESH);
  assign level_write = csr_write && (csr_addr_i == CSR_MIRQLEVEL);
  assign vec_write = csr_write && (csr_addr_i == CSR_MIRQVEC);
  assign prio_write = csr_write && (csr_addr_i[11:3] == CSR_MIRQPRIO0[11:3]);

  // The written 32 bits placed in their half of a 64-source vector
  assign csr_new_wide = csr_addr_i[0] ? {csr_wdata_i, {CSR_W{1'b0}}} : {{CSR_W{1'b0}}, csr_wdata_i};

  assign csr_pend_clear_wide = pend_write ? csr_new_wide : '0;

  // Priority fields of the written CSR
  for (genvar source = 0; source < NUM_IRQ; source++) begin : gen_prio_d
    localparam int unsigned PRIO_CSR = source / IRQ_PRIO_PER_CSR;
    localparam int unsigned PRIO_LSB = (source % IRQ_PRIO_PER_CSR) * IRQ_PRIO_W;

    assign prio_d[source] = (prio_write && csr_addr_i[2:0] == 3'(PRIO_CSR))
        ? csr_wdata_i[PRIO_LSB+:IRQ_PRIO_W] : prio_q[source];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= csr_addr_i[0] ? NUM_IRQ'({csr_wdata_i, enable_wide[CSR_W-1:0]})
                                : NUM_IRQ'({enable_wide[IRQ_MAX-1:CSR_W], csr_wdata_i});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= '0;
    end else if (trig_write) begin
      trig_q <= csr_addr_i[0] ? NUM_IRQ'({csr_wdata_i, trig_wide[CSR_W-1:0]})
                              : NUM_IRQ'({trig_wide[IRQ_MAX-1:CSR_W], csr_wdata_i});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (prio_write) begin
      prio_q <= prio_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q <= '0;
    end else if (thresh_write) begin
      thresh_q <= csr_wdata_i[IRQ_PRIO_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_base_q <= '0;
    end else if (vec_write) begin
      vec_base_q <= csr_wdata_i[VEC_BASE_LSB+:VEC_BASE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry, return and tail chaining
  // ---------------------------------------------------------------------------

  logic                  entry;
  logic                  level_en;
  logic [IRQ_PRIO_W-1:0] level_d;
  logic [IRQ_PRIO_W-1:0] saved_d;
  logic [   IRQ_MAX-1:0] entry_clear_wide;
  logic                  flush_c0;

  // A chain is an entry that keeps the saved level
  assign entry = take_i || chain_take_i;

  always_comb begin
    level_d = level_q;
    saved_d = saved_q;
    if (take_i) begin
      level_d = req_prio_o;
      saved_d = level_q;
    end else if (chain_take_i) begin
      level_d = req_prio_o;
    end else if (restore_i) begin
      level_d = restore_level_i;
      saved_d = restore_saved_i;
    end else if (mret_i) begin
      level_d = saved_q;
    end else if (exception_i) begin
      saved_d = level_q;
    end else if (level_write) begin
      level_d = csr_wdata_i[LEVEL_CURRENT_LSB+:IRQ_PRIO_W];
      saved_d = csr_wdata_i[LEVEL_SAVED_LSB+:IRQ_PRIO_W];
    end
  end

  assign level_en = entry || mret_i || restore_i || exception_i || level_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      saved_q <= '0;
    end else if (level_en) begin
      level_q <= level_d;
      saved_q <= saved_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_id_q <= '0;
    end else if (entry) begin
      last_id_q <= req_id_o;
    end
  end

  assign entry_clear_wide = entry ? (IRQ_MAX'(1) << req_id_o) : '0;
  assign edge_clear       = NUM_IRQ'(entry_clear_wide | csr_pend_clear_wide);

  // Everything that changes the level or the programming empties the tree
  assign flush_c0         = entry || mret_i || restore_i || exception_i || csr_write;

  // ---------------------------------------------------------------------------
  // Priority tree, cycle 0: group winners
  // ---------------------------------------------------------------------------

  logic      [NUM_IRQ-1:0] request_c0;
  irq_cand_t               cand_c0     [   NUM_IRQ];
  irq_cand_t               group_win_c0[NUM_GROUPS];
  irq_cand_t               group_win_q [NUM_GROUPS];
  logic                    tree_live_q;
  logic                    wake_c1_q;
  logic                    wake_q;

  for (genvar source = 0; source < NUM_IRQ; source++) begin : gen_request
    assign request_c0[source] = enable_q[source] && pend_c0[source] && (prio_q[source] > thresh_q);
    assign cand_c0[source].prio = request_c0[source] ? prio_q[source] : '0;
    assign cand_c0[source].id = IRQ_ID_W'(source);
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : gen_group
    irq_cand_t group_cand_c0[IRQ_GROUP_SIZE];

    for (genvar member = 0; member < IRQ_GROUP_SIZE; member++) begin : gen_member
      assign group_cand_c0[member] = cand_c0[group*IRQ_GROUP_SIZE+member];
    end

    ams_irq_tree #(
        .WIDTH(IRQ_GROUP_SIZE)
    ) u_group_tree (
        .cand_i(group_cand_c0),
        .win_o (group_win_c0[group])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_win_q[group] <= '0;
      end else begin
        group_win_q[group] <= group_win_c0[group];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_live_q <= 1'b0;
      wake_c1_q   <= 1'b0;
      wake_q      <= 1'b0;
    end else begin
      tree_live_q <= !flush_c0;
      // Two flops, so that wake_o has the latency of req_o
      wake_c1_q   <= |(enable_q & pend_c0);
      wake_q      <= wake_c1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Priority tree, cycle 1: winner, level compare and vector
  // ---------------------------------------------------------------------------

  irq_cand_t                  win_c1;
  logic      [VEC_BASE_W-1:0] vec_entry_c1;
  logic                       req_q;
  logic                       chain_q;
  irq_cand_t                  win_q;
  logic      [VEC_BASE_W-1:0] vec_entry_q;

  ams_irq_tree #(
      .WIDTH(NUM_GROUPS)
  ) u_final_tree (
      .cand_i(group_win_q),
      .win_o (win_c1)
  );

  assign vec_entry_c1 = vec_base_q + VEC_BASE_W'(win_c1.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= 1'b0;
      chain_q     <= 1'b0;
      win_q       <= '0;
      vec_entry_q <= '0;
    end else begin
      req_q       <= tree_live_q && !flush_c0 && (win_c1.prio > level_q);
      chain_q     <= tree_live_q && !flush_c0 && (win_c1.prio > saved_q);
      win_q       <= win_c1;
      vec_entry_q <= vec_entry_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign req_o          = req_q;
  assign req_id_o       = win_q.id;
  assign req_prio_o     = win_q.prio;
  assign chain_o        = chain_q;
  assign chain_id_o     = win_q.id;
  assign req_vector_o   = {vec_entry_q, 2'b00};
  assign chain_vector_o = {vec_entry_q, 2'b00};
  assign level_o        = level_q;
  assign saved_o        = saved_q;
  assign wake_o         = wake_q;

endmodule
