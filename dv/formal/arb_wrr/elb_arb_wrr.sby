# SymbiYosys proof of the weighted round-robin arbiter's assertions (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_arb_wrr elb_arb_wrr.sv fv_arb_wrr.sv
prep -top fv_arb_wrr
async2sync

[files]
../../../rtl/common/elb_arb_wrr.sv
fv_arb_wrr.sv
