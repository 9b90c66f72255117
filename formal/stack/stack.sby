[tasks]
cover
prove hart
save hart
save_cut_bitwuzla hart cut save_cut bitwuzla
save_cut_bitwuzla_d6 hart cut save_cut bitwuzla
prove_cut_bitwuzla hart cut prove_cut bitwuzla
save_cut_boolector hart cut save_cut boolector
save_pmp_shared hart cut bitwuzla pmp_shared

[options]
# The whole hart with stacking free: the interrupt entry of 10 cycles and the
# frame's contents by induction. Neither this task nor the next one closes
# yet (see the formal page).
prove: mode prove
prove: depth 9
# The same with no stacked mret in the program, so no frame is read
save: mode prove
save: depth 9
# Both again with the multiply, divide and float results cut free, which only
# widens what the hart can do, so a pass here holds for the hart itself
save_cut: mode prove
prove_cut: mode prove
save_cut_bitwuzla: depth 9
save_cut_bitwuzla_d6: depth 6
prove_cut_bitwuzla: depth 9
save_cut_boolector: depth 9
# The save task again with the frame tracker's PMP check also taken from the
# sequencer's units, which the equal task of stack_frame_pmp.sby must justify
pmp_shared: mode prove
pmp_shared: depth 9
# As in the interrupt entry cover, flops without a reset start at zero and the
# points are checked only from the cycle the fixed program can first reach
cover: mode cover
cover: depth 60
cover: skip 40

[engines]
~cut: smtbmc yices
bitwuzla: smtbmc bitwuzla
boolector: smtbmc boolector

[script]
! bash formal/common/slang_compat.sh
prove: read_slang -f formal/stack/stack_prove.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
save: read_slang -f formal/stack/stack_save.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
save_cut: read_slang -f formal/stack/stack_save.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prove_cut: read_slang -f formal/stack/stack_prove.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
save_pmp_shared: read_slang -f formal/stack/stack_save_pmp_shared.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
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
cut: cutpoint w:u_fpu.result_wb_o w:u_fpu.flags_wb_o w:u_fpu.iter_result_o w:u_fpu.iter_flags_o
cut: cutpoint w:u_backend.u_ex_stage.u_mul.result_wb_o w:u_backend.u_ex_stage.u_div.result_o
pmp_shared: cutpoint w:u_stack_props.u_track.write_allowed
cut: opt_clean
cover: opt_clean
cover: memory_map
cover: setundef -zero -init

[files]
rtl
formal
