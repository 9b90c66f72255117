# Each task plants one fault in the proof's copy of the RTL and must end in
# FAIL, with a trace that breaks one of the latency properties
[tasks]
late_valid
flushed_flags

[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
late_valid: ! bash formal/fpu/plant_fault.sh late_valid
flushed_flags: ! bash formal/fpu/plant_fault.sh flushed_flags
read_slang -f formal/fpu/fpu_latency.f --top ams_core -G NUM_IRQ=8 -G BTIC_ENTRIES=4 -G FETCH_QUEUE_DEPTH=2
prep -top ams_core
cutpoint w:u_fpu.result_wb_o w:u_fpu.flags_wb_o w:u_fpu.iter_result_o w:u_fpu.iter_flags_o
opt_clean

[files]
rtl
formal
