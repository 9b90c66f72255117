// DTCM checker bind
bind ams_dtcm ams_dtcm_checker u_dtcm_checker (.*);
