rtl/slave/ams_axi_slave_checker.sv
rtl/slave/ams_axi_slave_write_checker.sv
rtl/slave/ams_axi_slave_read_checker.sv
rtl/slave/ams_axi_slave_bind.sv
