[tasks]
equal

[options]
# The frame tracker's PMP store check equals a pair of the hart's PMP units,
# on the tracker alone, for the stacking tasks that take the check from the
# sequencer's pair
equal: mode prove
equal: depth 2

[engines]
smtbmc bitwuzla

[script]
! bash formal/common/slang_compat.sh
read_slang -f formal/stack/stack_frame_pmp_equal.f --top ams_stack_frame_track
prep -top ams_stack_frame_track

[files]
rtl
formal
