[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
read_slang -f formal/fpu/fpu_latency.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core
# Results and flags of the FPU are free in every cycle, which removes the
# datapath behind them. The valid flops and the divide unit's state, count,
# abort and done stay.
cutpoint w:u_fpu.result_wb_o w:u_fpu.flags_wb_o w:u_fpu.iter_result_o w:u_fpu.iter_flags_o
opt_clean

[files]
rtl
formal
