# SymbiYosys proof of the round-robin arbiter's assertions (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_arb_rr elb_arb_rr.sv fv_arb_rr.sv
prep -top fv_arb_rr
async2sync

[files]
../../../rtl/common/elb_arb_rr.sv
fv_arb_rr.sv
