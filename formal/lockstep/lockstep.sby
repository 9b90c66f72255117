[tasks]
detect
selftest
walk_bmc
walk_347
walk_348
narrow_bmc

[options]
detect: mode prove
detect: depth 6
selftest: mode prove
walk_bmc: mode bmc
walk_bmc: depth 24
walk_347: mode bmc
walk_347: depth 352
walk_348: mode bmc
walk_348: depth 353
narrow_bmc: mode bmc
narrow_bmc: depth 12

[engines]
detect: smtbmc yices
selftest: abc pdr
walk_bmc: abc bmc3
walk_347: abc bmc3
walk_348: abc bmc3
narrow_bmc: abc bmc3

[script]
! bash formal/common/slang_compat.sh
detect: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=0 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep
detect: prep -top ams_lockstep
selftest: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=0 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep_narrow -G FREE=0
walk_bmc: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep_narrow -G FREE=0
walk_347: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=347 --top ams_lockstep_narrow -G FREE=0
walk_348: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=348 --top ams_lockstep_narrow -G FREE=0
narrow_bmc: read_slang -f formal/lockstep/lockstep.f -DLOCKSTEP_SELF_TEST=1 -DLOCKSTEP_WALK_RESULT=1 -DLOCKSTEP_TEST_CYCLES=0 --top ams_lockstep_narrow -G FREE=1
selftest: prep -top ams_lockstep_narrow
walk_bmc: prep -top ams_lockstep_narrow
walk_347: prep -top ams_lockstep_narrow
walk_348: prep -top ams_lockstep_narrow
narrow_bmc: prep -top ams_lockstep_narrow
selftest: opt -full
walk_bmc: opt -full
walk_347: opt -full
walk_348: opt -full
narrow_bmc: opt -full

[files]
rtl
formal
