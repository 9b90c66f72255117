// AXI4 slave port checker binds
bind ams_axi_slave ams_axi_slave_checker #(.ID_W(ID_W)) u_axi_slave_checker (.*);
bind ams_axi_slave_write ams_axi_slave_write_checker u_axi_slave_write_checker (.*);
bind ams_axi_slave_read ams_axi_slave_read_checker u_axi_slave_read_checker (.*);
