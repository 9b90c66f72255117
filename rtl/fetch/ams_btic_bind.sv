// BTIC checker bind
bind ams_btic ams_btic_checker #(.ENTRIES(ENTRIES)) u_btic_checker (.*);
