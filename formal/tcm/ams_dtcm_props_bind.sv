// DTCM proof properties bind
bind ams_dtcm ams_dtcm_props u_dtcm_props (.*);
