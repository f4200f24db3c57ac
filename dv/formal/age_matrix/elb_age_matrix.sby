# SymbiYosys proof of the age matrix's assertions (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_age_matrix elb_age_matrix.sv fv_age_matrix.sv
prep -top fv_age_matrix
async2sync

[files]
../../../rtl/common/elb_age_matrix.sv
fv_age_matrix.sv
