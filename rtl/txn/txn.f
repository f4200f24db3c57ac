rtl/txn/elb_txn_age_mon.sv
rtl/txn/elb_txn_pool.sv
rtl/txn/elb_txn_bank_state.sv
rtl/txn/elb_txn_order.sv
rtl/txn/elb_txn_pick_entry.sv
rtl/txn/elb_txn_pick_bank.sv
rtl/txn/elb_txn_bank_pick.sv
rtl/txn/elb_txn_top_guard.sv
rtl/txn/elb_txn_drain.sv
rtl/txn/elb_txn_cand_take.sv
rtl/txn/elb_txn_hit_cnt.sv
rtl/txn/elb_txn_cand_bank.sv
rtl/txn/elb_txn_cand.sv
rtl/txn/elb_txn_fwd.sv
rtl/txn/elb_txn_select.sv
rtl/txn/elb_txn_pool_rd.sv
rtl/txn/elb_txn_status.sv
rtl/txn/elb_txn_entries.sv
rtl/txn/elb_txn_rmw.sv
rtl/txn/elb_txn_sched.sv
