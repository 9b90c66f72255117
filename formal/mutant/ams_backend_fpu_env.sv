// The FPU's iterative unit at the back end's top, as ams_fpu_divsqrt behaves
module ams_backend_fpu_env
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              start_i,
    input logic              abort_i,
    input logic              busy_i,
    input logic              done_i,
    input logic        [1:0] div_state_i,
    input pipe_entry_t       div_entry_i,
    input logic              halted_i,
    input pipe_entry_t [1:0] wb_entry_i,
    input pipe_entry_t [1:0] mem_entry_i,
    input ex_entry_t   [1:0] ex_entry_i
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned COUNT_W = 4;
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_ITERATE = 2'd1;
  localparam logic [1:0] STATE_DONE = 2'd2;

  // Unit state, encoded as in ams_fpu_divsqrt
  logic [        1:0] state_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      count_q <= '0;
    end else if (en_i) begin
      if (abort_i) begin
        state_q <= STATE_IDLE;
      end else if (start_i) begin
        state_q <= STATE_ITERATE;
        count_q <= '0;
      end else if (state_q == STATE_ITERATE) begin
        count_q <= count_q + COUNT_W'(1);
        if (count_q == COUNT_W'(ITERATIONS - 1)) state_q <= STATE_DONE;
      end else if (state_q == STATE_DONE) begin
        state_q <= STATE_IDLE;
      end
    end
  end

  // Handshake of the unit
  always_comb begin
    if (rst_ni) begin
      iter_busy : assume (busy_i == (state_q != STATE_IDLE));
      iter_done : assume (done_i == (state_q == STATE_DONE));
    end
  end

  // The hart's invariants of fdiv.s and fsqrt.s, on this state
  ams_fpu_iter_props u_fpu_iter_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .iter_state_i(state_q),
      .iter_count_i(count_q),
      .div_state_i (div_state_i),
      .div_entry_i (div_entry_i),
      .halted_i    (halted_i),
      .wb_entry_i  (wb_entry_i),
      .mem_entry_i (mem_entry_i),
      .ex_entry_i  (ex_entry_i)
  );

endmodule
