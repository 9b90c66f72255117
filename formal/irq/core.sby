[tasks]
entry_prove

[options]
mode prove
depth 9

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
read_slang -f formal/irq/core.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core

[files]
rtl
formal
