// PMP checker bind
bind ams_pmp ams_pmp_checker #(
    .ENTRIES(ENTRIES)
) u_pmp_checker (
    .cfg_i        (cfg_i),
    .addr_i       (addr_i),
    .priv_i       (priv_i),
    .check_addr_i (check_addr_i),
    .check_size_i (check_size_i),
    .check_exec_i (check_exec_i),
    .check_read_i (check_read_i),
    .check_write_i(check_write_i),
    .allow_o      (allow_o)
);
