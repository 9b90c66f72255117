[tasks]
prove
prove_pmp_off
return_issue_pmp_off bitwuzla
pmp_equal bitwuzla
prove_pmp_shared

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
# The tracker's PMP read check equals a pair of the hart's PMP units, on the
# tracker alone, and prove_pmp_shared is prove with the tracker's check taken
# from the sequencer's pair under that equality
pmp_equal: mode prove
pmp_equal: depth 2
prove_pmp_shared: mode prove
prove_pmp_shared: depth 5

[engines]
~bitwuzla: smtbmc yices
bitwuzla: smtbmc bitwuzla

[script]
! bash formal/common/slang_compat.sh
prove: read_slang -D STACK_RESTORE_NO_RETURN_ISSUE -f formal/stack/stack_restore.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prove_pmp_off: read_slang -D STACK_RESTORE_NO_RETURN_ISSUE -f formal/stack/stack_restore_pmp_off.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
return_issue_pmp_off: read_slang -f formal/stack/stack_restore_pmp_off.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prove_pmp_shared: read_slang -D STACK_RESTORE_NO_RETURN_ISSUE -f formal/stack/stack_restore_pmp_shared.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
pmp_equal: read_slang -f formal/stack/stack_pmp_equal.f --top ams_stack_restore_track
~pmp_equal: prep -top ams_core
pmp_equal: prep -top ams_stack_restore_track
# The tracker's result is cut free here, and the shared env ties it to the
# sequencer's PMP units
prove_pmp_shared: cutpoint w:u_stack_restore_props.u_track.allowed
prove_pmp_shared: opt_clean

[files]
rtl
formal
