-f rtl/slave/slave.f
-f rtl/slave/slave_checkers.f
dv/unit/slave/tb_axi_slave_pkg.sv
dv/unit/slave/tb_axi_slave.sv
dv/cov/ams_slave_cover.sv
