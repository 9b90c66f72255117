rtl/fpu/ams_fpu_pkg.sv
rtl/pkg/ams_pkg.sv
rtl/tcm/ams_secded_pkg.sv
rtl/tcm/ams_secded_enc.sv
rtl/tcm/ams_secded_syndrome.sv
rtl/tcm/ams_secded_correct.sv
rtl/tcm/ams_secded_dec.sv
rtl/slave/ams_axi_slave_pkg.sv
rtl/slave/ams_axi_slave_burst.sv
rtl/slave/ams_axi_slave_read.sv
rtl/slave/ams_axi_slave_write.sv
rtl/slave/ams_axi_slave.sv
