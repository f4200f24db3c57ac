+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
rtl/safety/elb_safety_replay.sv
dv/unit/safety_alert/tb_safety_alert.sv
