// Lockstep proof properties bind
bind ams_lockstep ams_lockstep_props #(
    .SELF_TEST  (`LOCKSTEP_SELF_TEST),
    .WALK_RESULT(`LOCKSTEP_WALK_RESULT),
    .TEST_CYCLES(`LOCKSTEP_TEST_CYCLES)
) u_lockstep_props (.*);
