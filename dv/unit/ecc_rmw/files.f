+incdir+rtl/pkg
+incdir+dv/ref
rtl/pkg/elb_pkg.sv
-f rtl/common/common.f
-f rtl/ecc/ecc.f
dv/unit/ecc_rmw/tb_ecc_rmw_pkg.sv
dv/unit/ecc_rmw/tb_ecc_rmw_env.sv
dv/unit/ecc_rmw/tb_ecc_rmw.sv
