rtl/rhm/elb_rhm_bank.sv
rtl/rhm/elb_rhm.sv
