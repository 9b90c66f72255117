// Interrupt entry in the hart, in the form the prover reads: the vector read
// ends three cycles after the take or chain, and the handler issues exactly
// seven cycles after it with the slots held off and no frozen cycle between
module ams_irq_entry_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       freeze_i,
    input logic       take_i,
    input logic       chain_take_i,
    input logic       slot_hold_i,
    input logic       vector_done_i,
    input logic [1:0] issue_cnt_i,
    // Induction helpers
    input logic       redirect_vector_i,
    input logic       redirect_valid_i,
    input logic       if1_vector_i,
    input logic       if2_vector_i,
    input logic       if3_vector_i
);

  localparam int unsigned ENTRY_CYCLES = 7;
  localparam int unsigned VECTOR_CYCLES = 3;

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

  // Entries of the last seven cycles, bit k set k cycles after the entry
  logic                  entry;
  logic [ENTRY_CYCLES:1] entry_age_q;

  assign entry = take_i || chain_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_age_q <= '0;
    end else begin
      entry_age_q <= {entry_age_q[ENTRY_CYCLES-1:1], entry};
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      entry_not_frozen : assert (!entry || (!freeze_i && slot_hold_i));
      vector_read_in_third_cycle : assert (vector_done_i == entry_age_q[VECTOR_CYCLES]);
      handler_issues_in_seventh_cycle :
      assert (!entry_age_q[ENTRY_CYCLES] || (slot_hold_i && !freeze_i && issue_cnt_i != 2'd0));
    end
  end

  // Vector read through fetch
  always_comb begin
    if (started && rst_ni) begin
      vector_redirect_after_entry : assert (redirect_vector_i == entry_age_q[1]);
      vector_redirect_valid : assert (!redirect_vector_i || redirect_valid_i);
      vector_read_granted : assert (!if1_vector_i);
      vector_in_if2 : assert (if2_vector_i == entry_age_q[2]);
      vector_in_if3 : assert (if3_vector_i == entry_age_q[3]);
    end
  end

  // No issue and no frozen cycle inside the entry
  for (genvar k = 1; k < ENTRY_CYCLES; k++) begin : gen_entry_cycle
    always_comb begin
      if (started && rst_ni && entry_age_q[k]) begin
        nothing_issues_during_entry : assert (slot_hold_i && !freeze_i && issue_cnt_i == 2'd0);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      cover_handler_issue : cover (entry_age_q[ENTRY_CYCLES] && issue_cnt_i != 2'd0);
    end
  end

endmodule
