rtl/txn/elb_txn_age_mon.sv
rtl/txn/elb_txn_pool.sv
rtl/txn/elb_txn_bank_state.sv
rtl/txn/elb_txn_order.sv
rtl/txn/elb_txn_bank_pick.sv
rtl/txn/elb_txn_drain.sv
rtl/txn/elb_txn_cand.sv
rtl/txn/elb_txn_fwd.sv
rtl/txn/elb_txn_rmw.sv
rtl/txn/elb_txn_sched.sv
