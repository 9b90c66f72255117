# Each task plants one fault in the proof's copy of the unit and must end in
# FAIL, with a trace that breaks one of the lockstep properties
[tasks]
late detect
pairing detect
unmasked detect
clear_wins detect
inputs_early detect
reset_early detect
block_late detect
test_pass selftest

[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
! bash formal/common/slang_compat.sh
late: ! bash formal/lockstep/plant_fault.sh late
pairing: ! bash formal/lockstep/plant_fault.sh pairing
unmasked: ! bash formal/lockstep/plant_fault.sh unmasked
clear_wins: ! bash formal/lockstep/plant_fault.sh clear_wins
inputs_early: ! bash formal/lockstep/plant_fault.sh inputs_early
reset_early: ! bash formal/lockstep/plant_fault.sh reset_early
block_late: ! bash formal/lockstep/plant_fault.sh block_late
test_pass: ! bash formal/lockstep/plant_fault.sh test_pass
detect: read_slang -f formal/lockstep/lockstep_fault.f -DLOCKSTEP_SELF_TEST=0 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep
detect: prep -top ams_lockstep
selftest: read_slang -f formal/lockstep/lockstep_fault.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep_narrow -G FREE=0
selftest: prep -top ams_lockstep_narrow
selftest: opt -full

[files]
rtl
formal
