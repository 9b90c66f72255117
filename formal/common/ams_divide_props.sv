// Divider and pipeline invariants of the back end. A WB redirect never meets
// an iterating divider that it does not abort, which the interrupt entry
// proof and the equivalence proof of mutant M005 both rest on.
module ams_divide_props
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    stage_en_i,
    input logic                    wb_redirect_i,
    input logic                    div_abort_i,
    input logic        [1:0]       div_state_i,
    input logic        [3:0]       div_count_i,
    input logic                    div_entry_valid_i,
    input logic                    wfi_wait_i,
    input logic                    halted_i,
    input logic                    mem_div_i,
    input pipe_entry_t [1:0]       wb_entry_i,
    input pipe_entry_t [1:0]       mem_entry_i,
    input ex_entry_t   [1:0]       ex_entry_i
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

  logic mem_wfi;
  logic wb_wfi;

  assign mem_wfi = (mem_entry_i[0].valid && mem_entry_i[0].dec.cls == CLASS_SYSTEM
                    && mem_entry_i[0].dec.sys_op == SYS_WFI)
                || (mem_entry_i[1].valid && mem_entry_i[1].dec.cls == CLASS_SYSTEM
                    && mem_entry_i[1].dec.sys_op == SYS_WFI);
  assign wb_wfi = (wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_SYSTEM
                   && wb_entry_i[0].dec.sys_op == SYS_WFI)
               || (wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_SYSTEM
                   && wb_entry_i[1].dec.sys_op == SYS_WFI);

  logic wb_div;

  assign wb_div = (wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_DIV)
               || (wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_DIV);

  // The invariant and its helpers
  always_comb begin
    if (started && rst_ni) begin
      no_redirect_while_iterating :
      assert (!(stage_en_i && wb_redirect_i && div_state_i == 2'd1 && !div_abort_i));
      iterating_has_divide :
      assert (div_state_i == 2'd0 || mem_div_i || wb_div || div_entry_valid_i);
      waiting_divide_alone :
      assert (!div_entry_valid_i || !(ex_entry_i[0].valid || ex_entry_i[1].valid
              || mem_entry_i[0].valid || mem_entry_i[1].valid
              || wb_entry_i[0].valid || wb_entry_i[1].valid));
      nothing_behind_wfi_in_mem :
      assert (!mem_wfi || !(ex_entry_i[0].valid || ex_entry_i[1].valid));
      nothing_behind_wfi_in_wb :
      assert (!wb_wfi || !(ex_entry_i[0].valid || ex_entry_i[1].valid
              || mem_entry_i[0].valid || mem_entry_i[1].valid));
      waiting_wfi_in_wb : assert (!wfi_wait_i || wb_wfi);
      no_divide_behind_wfi : assert (!wfi_wait_i || !(wb_div || div_entry_valid_i));
      pipe_empty_while_halted :
      assert (!halted_i || !(ex_entry_i[0].valid || ex_entry_i[1].valid
              || mem_entry_i[0].valid || mem_entry_i[1].valid
              || wb_entry_i[0].valid || wb_entry_i[1].valid));
      no_divide_while_halted :
      assert (!halted_i || !(wb_div || mem_div_i || div_entry_valid_i || div_state_i != 2'd0));
      divide_in_mem_first_step : assert (!mem_div_i || div_count_i == 4'd0);
      divide_in_wb_second_step : assert (!wb_div || div_count_i == 4'd1);
      one_slot_b_in_ex :
      assert (!(ex_entry_i[0].valid && ex_entry_i[1].valid)
              || ex_entry_i[0].slot_b != ex_entry_i[1].slot_b);
      one_slot_b_in_mem :
      assert (!(mem_entry_i[0].valid && mem_entry_i[1].valid)
              || mem_entry_i[0].slot_b != mem_entry_i[1].slot_b);
      one_slot_b_in_wb :
      assert (!(wb_entry_i[0].valid && wb_entry_i[1].valid)
              || wb_entry_i[0].slot_b != wb_entry_i[1].slot_b);
      lone_class_in_pipe0_ex :
      assert (!(ex_entry_i[1].valid && issues_alone(ex_entry_i[1].dec.cls)));
      lone_class_in_pipe0_mem :
      assert (!(mem_entry_i[1].valid && issues_alone(mem_entry_i[1].dec.cls)));
      lone_class_in_pipe0_wb :
      assert (!(wb_entry_i[1].valid && issues_alone(wb_entry_i[1].dec.cls)));
      lone_classes_alone_in_ex :
      assert (!(ex_entry_i[0].valid && ex_entry_i[1].valid) || !(issues_alone(
          ex_entry_i[0].dec.cls
      ) || issues_alone(
          ex_entry_i[1].dec.cls
      )));
      lone_classes_alone_in_mem :
      assert (!(mem_entry_i[0].valid && mem_entry_i[1].valid) || !(issues_alone(
          mem_entry_i[0].dec.cls
      ) || issues_alone(
          mem_entry_i[1].dec.cls
      )));
      lone_classes_alone_in_wb :
      assert (!(wb_entry_i[0].valid && wb_entry_i[1].valid) || !(issues_alone(
          wb_entry_i[0].dec.cls
      ) || issues_alone(
          wb_entry_i[1].dec.cls
      )));
      one_divide_in_wb :
      assert (!(wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_DIV
                && wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_DIV));
      one_divide_in_mem :
      assert (!(mem_entry_i[0].valid && mem_entry_i[0].dec.cls == CLASS_DIV
                && mem_entry_i[1].valid && mem_entry_i[1].dec.cls == CLASS_DIV));
      divide_in_mem_or_wb_iterates : assert (!(mem_div_i || wb_div) || div_state_i == 2'd1);
      waiting_divide_busy : assert (!div_entry_valid_i || div_state_i != 2'd0);
      divide_in_mem_alone : assert (!mem_div_i || !(ex_entry_i[0].valid || ex_entry_i[1].valid));
      divide_in_wb_alone :
      assert (!wb_div || !(ex_entry_i[0].valid || ex_entry_i[1].valid
              || mem_entry_i[0].valid || mem_entry_i[1].valid));
    end
  end

  // Per pipe
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_pipe
    always_comb begin
      if (started && rst_ni) begin
        divide_never_traps_in_ex :
        assert (!(ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_DIV)
                || !ex_entry_i[pipe].exc.valid);
        divide_never_traps_in_mem :
        assert (!(mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_DIV)
                || !(mem_entry_i[pipe].exc.valid || mem_entry_i[pipe].periph));
        divide_never_traps_in_wb :
        assert (!(wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_DIV)
                || !(wb_entry_i[pipe].exc.valid || wb_entry_i[pipe].periph));
        divide_youngest_in_ex :
        assert (!(ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_DIV
                  && ex_entry_i[1-pipe].valid) || ex_entry_i[pipe].slot_b);
        divide_youngest_in_mem :
        assert (!(mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_DIV
                  && mem_entry_i[1-pipe].valid) || mem_entry_i[pipe].slot_b);
        divide_youngest_in_wb :
        assert (!(wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_DIV
                  && wb_entry_i[1-pipe].valid) || wb_entry_i[pipe].slot_b);
      end
    end
  end
endmodule
