[tasks]
invariant
shadow

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
shadow: ! bash formal/mutant/check_row.sh M005 formal/mutant/ams_m005_shadow_bind.sv
invariant: read_slang -f formal/mutant/backend_props.f --top ams_backend -G BTIC_ENTRIES=4
shadow: read_slang -f formal/mutant/shadow.f --top ams_backend -G BTIC_ENTRIES=4
prep -top ams_backend

[files]
rtl
formal
dv/mutants/mutants.tsv dv/mutants/mutants.tsv
