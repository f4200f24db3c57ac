# SymbiYosys proof of the asynchronous FIFO's assertions with a synchronous write stop
# (WR_STOP_ASYNC = 0; k-induction, two free clocks).
[options]
mode prove
depth 20
multiclock on

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_fifo_async -G LAG=0 elb_sync_bit.sv elb_rst_sync.sv elb_fifo_async.sv fv_fifo_async.sv
prep -top fv_fifo_async

[files]
../../../rtl/common/elb_sync_bit.sv
../../../rtl/common/elb_rst_sync.sv
../../../rtl/common/elb_fifo_async.sv
../fifo_async/fv_fifo_async.sv
