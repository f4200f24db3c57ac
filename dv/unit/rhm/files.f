+incdir+rtl/pkg
+incdir+dv/unit/rhm
rtl/pkg/elb_pkg.sv
-f rtl/common/common.f
-f rtl/rhm/rhm.f
dv/tb/elb_tb_timing_pkg.sv
dv/unit/rhm/tb_rhm_pkg.sv
dv/unit/rhm/tb_rhm_env.sv
dv/unit/rhm/tb_rhm.sv
