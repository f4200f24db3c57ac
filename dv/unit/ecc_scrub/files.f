+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
rtl/common/elb_fifo_sync.sv
rtl/ecc/elb_ecc_pkg.sv
rtl/ecc/elb_ecc_scrub.sv
dv/unit/ecc_scrub/tb_ecc_scrub_env.sv
dv/unit/ecc_scrub/tb_ecc_scrub.sv
