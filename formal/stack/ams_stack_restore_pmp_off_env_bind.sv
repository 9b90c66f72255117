// Every PMP entry off, bind for the whole hart
bind ams_core ams_stack_restore_pmp_off_env u_stack_restore_pmp_off_env (
    .pmp_cfg_i(backend_pmp_cfg)
);
