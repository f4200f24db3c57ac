+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
rtl/safety/elb_safety_refback.sv
dv/unit/safety_refback/tb_safety_refback.sv
