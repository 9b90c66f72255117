// Invariants of fdiv.s and fsqrt.s in the hart, beside those of the divider
module ams_fpu_iter_props
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic        [1:0]       iter_state_i,
    input logic        [3:0]       iter_count_i,
    input logic        [1:0]       div_state_i,
    input pipe_entry_t             div_entry_i,
    input logic                    halted_i,
    input pipe_entry_t [1:0]       wb_entry_i,
    input pipe_entry_t [1:0]       mem_entry_i,
    input ex_entry_t   [1:0]       ex_entry_i
);

  localparam logic [1:0] ITER_IDLE = 2'd0;
  localparam logic [1:0] ITER_STEP = 2'd1;

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  always_comb begin
    if (started) assume (rst_ni);
  end

  // Iterative ops by stage
  logic [1:0] ex_iter;
  logic [1:0] mem_iter;
  logic [1:0] wb_iter;
  logic [1:0] mem_divide;
  logic [1:0] wb_divide;
  logic [1:0] ex_float;
  logic [1:0] mem_float;
  logic [1:0] wb_float;
  logic       waiting_iter;
  logic       waiting_divide;
  logic       ex_busy;
  logic       mem_busy;
  logic       wb_busy;

  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_stage
    assign ex_iter[pipe] = ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_FPU_ITER;
    assign mem_iter[pipe] = mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_FPU_ITER;
    assign wb_iter[pipe] = wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_FPU_ITER;
    assign mem_divide[pipe] = mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_DIV;
    assign wb_divide[pipe] = wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_DIV;
    assign ex_float[pipe] = ex_entry_i[pipe].valid && is_float(ex_entry_i[pipe].dec.cls);
    assign mem_float[pipe] = mem_entry_i[pipe].valid && is_float(mem_entry_i[pipe].dec.cls);
    assign wb_float[pipe] = wb_entry_i[pipe].valid && is_float(wb_entry_i[pipe].dec.cls);
  end

  assign waiting_iter = div_entry_i.valid && div_entry_i.dec.cls == CLASS_FPU_ITER;
  assign waiting_divide = div_entry_i.valid && div_entry_i.dec.cls == CLASS_DIV;
  assign ex_busy = ex_entry_i[0].valid || ex_entry_i[1].valid;
  assign mem_busy = mem_entry_i[0].valid || mem_entry_i[1].valid;
  assign wb_busy = wb_entry_i[0].valid || wb_entry_i[1].valid;

  // Unit state against the pipeline
  always_comb begin
    if (started && rst_ni) begin
      iter_busy_has_op : assert (iter_state_i == ITER_IDLE || mem_iter != '0 || wb_iter != '0
                                 || waiting_iter);
      iter_in_mem_first_step : assert (mem_iter == '0 || (iter_state_i == ITER_STEP
                                       && iter_count_i == 4'd0));
      iter_in_wb_second_step : assert (wb_iter == '0 || (iter_state_i == ITER_STEP
                                       && iter_count_i == 4'd1));
      waiting_iter_busy : assert (!waiting_iter || iter_state_i != ITER_IDLE);
      waiting_iter_alone : assert (!waiting_iter || !(ex_busy || mem_busy || wb_busy));
      one_unit_busy : assert (iter_state_i == ITER_IDLE || div_state_i == 2'd0);
      iter_not_beside_divide : assert (!(waiting_iter || mem_iter != '0 || wb_iter != '0)
                                       || !(waiting_divide || mem_divide != '0 || wb_divide != '0));
      iter_in_mem_alone : assert (mem_iter == '0 || !ex_busy);
      iter_in_wb_alone : assert (wb_iter == '0 || !(ex_busy || mem_busy));
      one_float_in_ex : assert (ex_float != 2'b11);
      one_float_in_mem : assert (mem_float != 2'b11);
      one_float_in_wb : assert (wb_float != 2'b11);
      no_iter_while_halted : assert (!halted_i || iter_state_i == ITER_IDLE);
      waiting_entry_iterative : assert (!div_entry_i.valid || waiting_iter || waiting_divide);
      nothing_waits_while_halted : assert (!halted_i || !div_entry_i.valid);
    end
  end

  // An fdiv.s or fsqrt.s never traps past ID and is the younger of its pair
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_pipe
    always_comb begin
      if (started && rst_ni) begin
        iter_never_traps_in_ex : assert (!ex_iter[pipe] || !ex_entry_i[pipe].exc.valid);
        iter_never_traps_in_mem :
        assert (!mem_iter[pipe] || !(mem_entry_i[pipe].exc.valid || mem_entry_i[pipe].periph));
        iter_never_traps_in_wb :
        assert (!wb_iter[pipe] || !(wb_entry_i[pipe].exc.valid || wb_entry_i[pipe].periph));
        iter_youngest_in_ex :
        assert (!(ex_iter[pipe] && ex_entry_i[1-pipe].valid) || ex_entry_i[pipe].slot_b);
        iter_youngest_in_mem :
        assert (!(mem_iter[pipe] && mem_entry_i[1-pipe].valid) || mem_entry_i[pipe].slot_b);
        iter_youngest_in_wb :
        assert (!(wb_iter[pipe] && wb_entry_i[1-pipe].valid) || wb_entry_i[pipe].slot_b);
      end
    end
  end

endmodule
