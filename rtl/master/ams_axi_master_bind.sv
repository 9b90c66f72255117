// AXI4 master port checker bind
bind ams_axi_master ams_axi_master_checker u_axi_master_checker (.*);
