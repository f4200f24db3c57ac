# SymbiYosys proof of the write-data slot allocator's credit properties (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_dbuf_wslot elb_pkg.sv elb_arb_rr.sv elb_dbuf_wslot.sv fv_dbuf_wslot.sv
prep -top fv_dbuf_wslot
async2sync

[files]
../../../rtl/pkg/elb_pkg.sv
../../../rtl/common/elb_arb_rr.sv
../../../rtl/dbuf/elb_dbuf_wslot.sv
fv_dbuf_wslot.sv
