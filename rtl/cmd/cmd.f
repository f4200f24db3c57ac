rtl/cmd/elb_cmd_rank_timing.sv
rtl/cmd/elb_cmd_maint_timing.sv
rtl/cmd/elb_cmd_maint_arb.sv
rtl/cmd/elb_cmd_order.sv
rtl/cmd/elb_cmd_pick.sv
rtl/cmd/elb_cmd_gnt.sv
rtl/cmd/elb_cmd_issue_chk.sv
rtl/cmd/elb_cmd_sched.sv
