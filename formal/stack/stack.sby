[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
# As in the interrupt entry cover, flops without a reset start at zero and the
# points are checked only from the cycle the fixed program can first reach
cover: mode cover
cover: depth 60
cover: skip 40

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
prove: read_slang -f formal/stack/stack.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
cover: read_slang -f formal/stack/stack_cover.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core
cover: memory_map
cover: setundef -zero -init

[files]
rtl
formal
