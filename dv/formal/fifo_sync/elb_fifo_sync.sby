# SymbiYosys proof of the synchronous FIFO's assertions (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_fifo_sync elb_fifo_sync.sv fv_fifo_sync.sv
prep -top fv_fifo_sync
async2sync

[files]
../../../rtl/common/elb_fifo_sync.sv
fv_fifo_sync.sv
