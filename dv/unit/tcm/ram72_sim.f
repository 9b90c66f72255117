+define+SYNTHESIS
rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_ram72.sv
dv/unit/tcm/fakeram7_2048x39_model.sv
dv/unit/tcm/tb_ram72.sv
