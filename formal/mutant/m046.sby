[tasks]
miter

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
! bash formal/common/slang_compat.sh
! bash formal/mutant/apply_row.sh M046 ams_stack_m046 formal/mutant/ams_stack_m046.sv
read_slang -f formal/mutant/m046.f --top ams_m046_miter
prep -top ams_m046_miter

[files]
rtl
formal
dv/mutants/mutants.tsv dv/mutants/mutants.tsv
