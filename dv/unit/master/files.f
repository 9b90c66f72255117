rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/master/ams_master_pkg.sv
rtl/master/ams_axi_master.sv
rtl/master/ams_axi_master_checker.sv
rtl/master/ams_axi_master_bind.sv
dv/unit/master/tb_axi_master.sv
dv/cov/ams_master_cover.sv
