+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
rtl/port/elb_port_fw.sv
dv/unit/port_fw/tb_port_fw_env.sv
dv/unit/port_fw/tb_port_fw.sv
