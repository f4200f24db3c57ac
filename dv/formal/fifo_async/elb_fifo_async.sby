# SymbiYosys proof of the asynchronous FIFO's assertions (k-induction, two free clocks).
[options]
mode prove
depth 20
multiclock on

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_fifo_async elb_sync_bit.sv elb_rst_sync.sv elb_fifo_async.sv fv_fifo_async.sv
prep -top fv_fifo_async

[files]
../../../rtl/common/elb_sync_bit.sv
../../../rtl/common/elb_rst_sync.sv
../../../rtl/common/elb_fifo_async.sv
fv_fifo_async.sv
