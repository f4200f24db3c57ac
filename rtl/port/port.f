rtl/port/elb_port_beat_step.sv
rtl/port/elb_port_w_pack.sv
rtl/port/elb_port_r_unpack.sv
rtl/port/elb_port_cdc.sv
rtl/port/elb_port_split.sv
rtl/port/elb_port_wdata.sv
rtl/port/elb_port_rd_issue.sv
rtl/port/elb_port_wr_issue.sv
rtl/port/elb_port_rresp.sv
rtl/port/elb_port_excl.sv
rtl/port/elb_port_fw.sv
rtl/port/elb_port_fw_log.sv
rtl/port/elb_port.sv
