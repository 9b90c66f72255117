-f rtl/pmp/pmp_sim.f
dv/unit/pmp/tb_pmp_pkg.sv
dv/unit/pmp/tb_pmp.sv
dv/unit/pmp/tb_pmp_small.sv
dv/cov/ams_pmp_cover.sv
