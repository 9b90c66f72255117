// Divider and pipeline invariants of the back end, the simulator form of
// ams_divide_props
module ams_divide_checker
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              stage_en_i,
    input logic              wb_redirect_i,
    input logic              div_abort_i,
    input logic        [1:0] div_state_i,
    input logic        [3:0] div_count_i,
    input logic              div_entry_valid_i,
    input logic              wfi_wait_i,
    input logic              halted_i,
    input logic              mem_div_i,
    input pipe_entry_t [1:0] wb_entry_i,
    input pipe_entry_t [1:0] mem_entry_i,
    input ex_entry_t   [1:0] ex_entry_i
);

  logic mem_wfi;
  logic wb_wfi;
  logic wb_div;
  logic ex_any;
  logic mem_any;
  logic wb_any;

  assign mem_wfi = (mem_entry_i[0].valid && mem_entry_i[0].dec.cls == CLASS_SYSTEM
                    && mem_entry_i[0].dec.sys_op == SYS_WFI)
                || (mem_entry_i[1].valid && mem_entry_i[1].dec.cls == CLASS_SYSTEM
                    && mem_entry_i[1].dec.sys_op == SYS_WFI);
  assign wb_wfi = (wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_SYSTEM
                   && wb_entry_i[0].dec.sys_op == SYS_WFI)
               || (wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_SYSTEM
                   && wb_entry_i[1].dec.sys_op == SYS_WFI);
  assign wb_div = (wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_DIV)
               || (wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_DIV);
  assign ex_any = ex_entry_i[0].valid || ex_entry_i[1].valid;
  assign mem_any = mem_entry_i[0].valid || mem_entry_i[1].valid;
  assign wb_any = wb_entry_i[0].valid || wb_entry_i[1].valid;

  // Valid entries of the classes that issue alone
  logic [1:0] ex_lone;
  logic [1:0] mem_lone;
  logic [1:0] wb_lone;

  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_lone
    assign ex_lone[pipe]  = ex_entry_i[pipe].valid && issues_alone(ex_entry_i[pipe].dec.cls);
    assign mem_lone[pipe] = mem_entry_i[pipe].valid && issues_alone(mem_entry_i[pipe].dec.cls);
    assign wb_lone[pipe]  = wb_entry_i[pipe].valid && issues_alone(wb_entry_i[pipe].dec.cls);
  end

  // Divider against WB redirects
  no_redirect_while_iterating :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stage_en_i && wb_redirect_i && div_state_i == 2'd1 && !div_abort_i))
  else $error("WB redirect left an iterating divide running");

  iterating_has_divide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_state_i == 2'd0 || mem_div_i || wb_div || div_entry_valid_i)
  else $error("divider busy with no divide in MEM, WB or waiting");

  divide_in_mem_first_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_div_i |-> div_count_i == 4'd0)
  else $error("divide in MEM past the first step");

  divide_in_wb_second_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_div |-> div_count_i == 4'd1)
  else $error("divide in WB not in the second step");

  divide_in_mem_or_wb_iterates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_div_i || wb_div |-> div_state_i == 2'd1)
  else $error("divide in MEM or WB with the divider not iterating");

  waiting_divide_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_entry_valid_i |-> div_state_i != 2'd0)
  else $error("divide waits after WB with the divider idle");

  // Nothing behind a divide
  waiting_divide_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_entry_valid_i |-> !(ex_any || mem_any || wb_any))
  else $error("instruction in the pipeline behind a waiting divide");

  divide_in_mem_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_div_i |-> !ex_any)
  else $error("instruction in EX behind a divide in MEM");

  divide_in_wb_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_div |-> !(ex_any || mem_any))
  else $error("instruction in EX or MEM behind a divide in WB");

  one_divide_in_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mem_entry_i[0].valid && mem_entry_i[0].dec.cls == CLASS_DIV
      && mem_entry_i[1].valid && mem_entry_i[1].dec.cls == CLASS_DIV))
  else $error("two divides in MEM");

  one_divide_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_DIV
      && wb_entry_i[1].valid && wb_entry_i[1].dec.cls == CLASS_DIV))
  else $error("two divides in WB");

  // wfi and halt
  nothing_behind_wfi_in_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_wfi |-> !ex_any)
  else $error("instruction in EX behind a wfi in MEM");

  nothing_behind_wfi_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_wfi |-> !(ex_any || mem_any))
  else $error("instruction in EX or MEM behind a wfi in WB");

  waiting_wfi_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfi_wait_i |-> wb_wfi)
  else $error("wfi wait with no wfi in WB");

  no_divide_behind_wfi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wfi_wait_i |-> !(wb_div || div_entry_valid_i))
  else $error("divide beside a waiting wfi");

  pipe_empty_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    halted_i |-> !(ex_any || mem_any || wb_any))
  else $error("instruction in the pipeline while halted");

  no_divide_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    halted_i |-> !(wb_div || mem_div_i || div_entry_valid_i || div_state_i != 2'd0))
  else $error("divide in flight while halted");

  // Pairs
  one_slot_b_in_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_entry_i[0].valid && ex_entry_i[1].valid |-> ex_entry_i[0].slot_b != ex_entry_i[1].slot_b)
  else $error("pair in EX without exactly one younger instruction");

  one_slot_b_in_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_entry_i[0].valid && mem_entry_i[1].valid
    |-> mem_entry_i[0].slot_b != mem_entry_i[1].slot_b)
  else $error("pair in MEM without exactly one younger instruction");

  one_slot_b_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_entry_i[0].valid && wb_entry_i[1].valid |-> wb_entry_i[0].slot_b != wb_entry_i[1].slot_b)
  else $error("pair in WB without exactly one younger instruction");

  lone_class_in_pipe0_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ex_lone[1])
  else $error("class that issues alone in pipe 1 of EX");

  lone_class_in_pipe0_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mem_lone[1])
  else $error("class that issues alone in pipe 1 of MEM");

  lone_class_in_pipe0_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_lone[1])
  else $error("class that issues alone in pipe 1 of WB");

  lone_classes_alone_in_ex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_entry_i[0].valid && ex_entry_i[1].valid |-> ex_lone == 2'b00)
  else $error("class that issues alone paired in EX");

  lone_classes_alone_in_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_entry_i[0].valid && mem_entry_i[1].valid |-> mem_lone == 2'b00)
  else $error("class that issues alone paired in MEM");

  lone_classes_alone_in_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_entry_i[0].valid && wb_entry_i[1].valid |-> wb_lone == 2'b00)
  else $error("class that issues alone paired in WB");

  // Per pipe
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_pipe
    divide_never_traps_in_ex :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_DIV
      |-> !ex_entry_i[pipe].exc.valid)
    else $error("divide with an exception in EX pipe %0d", pipe);

    divide_never_traps_in_mem :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_DIV
      |-> !(mem_entry_i[pipe].exc.valid || mem_entry_i[pipe].periph))
    else $error("divide with an exception or peripheral flag in MEM pipe %0d", pipe);

    divide_never_traps_in_wb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_DIV
      |-> !(wb_entry_i[pipe].exc.valid || wb_entry_i[pipe].periph))
    else $error("divide with an exception or peripheral flag in WB pipe %0d", pipe);

    divide_youngest_in_ex :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_DIV && ex_entry_i[1-pipe].valid
      |-> ex_entry_i[pipe].slot_b)
    else $error("divide older than its pair in EX pipe %0d", pipe);

    divide_youngest_in_mem :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_DIV
      && mem_entry_i[1-pipe].valid |-> mem_entry_i[pipe].slot_b)
    else $error("divide older than its pair in MEM pipe %0d", pipe);

    divide_youngest_in_wb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_DIV && wb_entry_i[1-pipe].valid
      |-> wb_entry_i[pipe].slot_b)
    else $error("divide older than its pair in WB pipe %0d", pipe);
  end

endmodule
