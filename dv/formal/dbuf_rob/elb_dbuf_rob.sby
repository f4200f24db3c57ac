# SymbiYosys proof of the read return buffer's reservation credit properties (k-induction).
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_dbuf_rob elb_pkg.sv elb_arb_rr.sv elb_fifo_sync.sv elb_parity.sv elb_ram_1r1w.sv elb_dbuf_rob.sv fv_dbuf_rob.sv
prep -top fv_dbuf_rob
async2sync

[files]
../../../rtl/pkg/elb_pkg.sv
../../../rtl/common/elb_arb_rr.sv
../../../rtl/common/elb_fifo_sync.sv
../../../rtl/common/elb_parity.sv
../../../rtl/common/elb_ram_1r1w.sv
../../../rtl/dbuf/elb_dbuf_rob.sv
fv_dbuf_rob.sv
