+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
rtl/init/elb_init_tmo.sv
rtl/init/elb_init_train_lane.sv
rtl/init/elb_init_train_taps.sv
rtl/init/elb_init_train.sv
rtl/init/elb_init.sv
dv/unit/init_train/tb_init_train_phy.sv
dv/unit/init_train/tb_init_train_env.sv
dv/unit/init_train/tb_init_train.sv
