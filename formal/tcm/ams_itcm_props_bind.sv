// ITCM proof properties bind
bind ams_itcm ams_itcm_props u_itcm_props (.*);
