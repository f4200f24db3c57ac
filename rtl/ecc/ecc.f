rtl/ecc/elb_ecc_pkg.sv
rtl/ecc/elb_ecc_enc.sv
rtl/ecc/elb_ecc_cor.sv
rtl/ecc/elb_ecc_dec.sv
rtl/ecc/elb_ecc_dpipe.sv
rtl/ecc/elb_ecc_bist.sv
rtl/ecc/elb_ecc_rmw.sv
rtl/ecc/elb_ecc_wb.sv
rtl/ecc/elb_ecc_rel.sv
rtl/ecc/elb_ecc.sv
rtl/ecc/elb_ecc_scrub.sv
rtl/ecc/elb_ecc_log.sv
