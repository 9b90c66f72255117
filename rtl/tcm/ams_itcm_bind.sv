// ITCM checker bind
bind ams_itcm ams_itcm_checker u_itcm_checker (.*);
