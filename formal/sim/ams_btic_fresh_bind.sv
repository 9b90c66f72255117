// BTIC freshness checker bind
bind ams_btic ams_btic_fresh_checker #(.ENTRIES(ENTRIES)) u_btic_fresh_checker (.*);
