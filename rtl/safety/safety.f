rtl/safety/elb_safety_flt.sv
rtl/safety/elb_safety_rbuf.sv
rtl/safety/elb_safety_replay.sv
rtl/safety/elb_safety_wret.sv
rtl/safety/elb_safety_wdog.sv
rtl/safety/elb_safety_alert.sv
rtl/safety/elb_safety_refback.sv
rtl/safety/elb_safety.sv
