# SymbiYosys proof of the tFAW window of the command scheduler's rank timing (k-induction).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_cmd_faw elb_pkg.sv elb_cmd_rank_timing.sv fv_cmd_faw.sv
prep -top fv_cmd_faw
async2sync

[files]
../../../rtl/pkg/elb_pkg.sv
../../../rtl/pkg/elb_typedefs.svh
../../../rtl/cmd/elb_cmd_rank_timing.sv
fv_cmd_faw.sv
