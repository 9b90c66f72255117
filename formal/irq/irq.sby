[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
! bash formal/common/slang_compat.sh
read_slang -f formal/irq/irq.f --top ams_irq -G NUM_IRQ=8
prep -top ams_irq

[files]
rtl
formal
