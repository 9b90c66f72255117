// Scrubber checker bind
bind ams_tcm_scrub ams_tcm_scrub_checker #(.WORD_AW(WORD_AW)) u_scrub_checker (.*);
