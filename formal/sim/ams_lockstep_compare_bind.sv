// Lockstep compare checker bind
bind ams_lockstep ams_lockstep_compare_checker u_lockstep_compare_checker (.*);
