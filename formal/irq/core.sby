[tasks]
entry_prove
entry_cover

[options]
entry_prove: mode prove
entry_prove: depth 9
# The cover starts every flop that has no reset at zero, one of the states
# power-up can leave, and checks its points from cycle 36 on only, because
# the fixed program cannot reach an entry before cycle 40
entry_cover: mode cover
entry_cover: depth 48
entry_cover: skip 36

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
entry_prove: read_slang -f formal/irq/core.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
entry_cover: read_slang -f formal/irq/core_cover.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core
entry_cover: memory_map
entry_cover: setundef -zero -init

[files]
rtl
formal
