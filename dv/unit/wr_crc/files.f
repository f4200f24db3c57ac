+incdir+rtl/pkg
+incdir+dv/models
rtl/pkg/elb_pkg.sv
-f rtl/common/common.f
-f rtl/dfi/dfi.f
dv/unit/wr_crc/tb_wr_crc_run.sv
dv/unit/wr_crc/tb_wr_crc.sv
