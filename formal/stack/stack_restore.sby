[tasks]
prove
prove_pmp_off
return_issue_pmp_off

[options]
# The whole hart with the stacking enable held clear and FRAME free, so that
# every mret that finds FRAME set reads a frame the program stored. The
# pmp_off task also holds every PMP entry off.
prove: mode prove
prove: depth 5
prove_pmp_off: mode prove
prove_pmp_off: depth 5
return_issue_pmp_off: mode prove
return_issue_pmp_off: depth 12

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
prove: read_slang -D STACK_RESTORE_NO_RETURN_ISSUE -f formal/stack/stack_restore.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prove_pmp_off: read_slang -D STACK_RESTORE_NO_RETURN_ISSUE -f formal/stack/stack_restore_pmp_off.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
return_issue_pmp_off: read_slang -f formal/stack/stack_restore_pmp_off.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core

[files]
rtl
formal
