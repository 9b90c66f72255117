// BTIC line checker bind
bind ams_btic ams_btic_line_checker #(.ENTRIES(ENTRIES)) u_btic_line_checker (.*);
