[tasks]
cover
prove hart
save hart

[options]
# The whole hart with stacking free: the interrupt entry of 10 cycles and the
# frame's contents by induction. Neither this task nor the next one closes
# yet (see the formal page).
prove: mode prove
prove: depth 9
# The same with no stacked mret in the program, so no frame is read
save: mode prove
save: depth 9
# As in the interrupt entry cover, flops without a reset start at zero and the
# points are checked only from the cycle the fixed program can first reach
cover: mode cover
cover: depth 60
cover: skip 40

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
prove: read_slang -f formal/stack/stack_prove.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
save: read_slang -f formal/stack/stack_save.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
cover: read_slang -f formal/stack/stack_cover.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core
# The entry proof's handler_issues_in_seventh_cycle has no wait for a first
# load or store after a stacked take, so these tasks drop it and prove the
# form in ams_stack_props that has the wait
hart: select -assert-count 1 ams_core/u_irq_entry_props.handler_issues_in_seventh_cycle
hart: delete ams_core/u_irq_entry_props.handler_issues_in_seventh_cycle
# The program has no multiply, divide or float op, so their results are cut
# free, which spares the solver their datapaths
cover: cutpoint w:u_fpu.result_wb_o w:u_fpu.flags_wb_o w:u_fpu.iter_result_o w:u_fpu.iter_flags_o
cover: cutpoint w:u_backend.u_ex_stage.u_mul.result_wb_o w:u_backend.u_ex_stage.u_div.result_o
cover: opt_clean
cover: memory_map
cover: setundef -zero -init

[files]
rtl
formal
