// BTIC proof properties bind
bind ams_btic ams_btic_props #(.ENTRIES(ENTRIES)) u_btic_props (.*);
