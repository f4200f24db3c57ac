rtl/init/elb_init_tmo.sv
rtl/init/elb_init_train_lane.sv
rtl/init/elb_init_train_taps.sv
rtl/init/elb_init_train.sv
rtl/init/elb_init.sv
