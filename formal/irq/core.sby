[tasks]
entry_bmc
entry_cover

[options]
entry_bmc: mode bmc
entry_bmc: depth 40
entry_cover: mode cover
entry_cover: depth 40

[engines]
entry_bmc: abc bmc3
entry_cover: smtbmc yices

[script]
! bash formal/common/slang_compat.sh
read_slang -f formal/irq/core.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core

[files]
rtl
formal
