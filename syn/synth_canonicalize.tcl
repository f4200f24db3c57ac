# Hook of the OpenROAD flow's canonicalize step (SYNTH_CANONICALIZE_TCL): marks every wire as no
# FSM state register, so Yosys keeps the state encodings of the RTL. Its FSM extraction walks the
# control inputs of each state register exhaustively; a state register whose next state depends
# on per-bank vectors (32 banks in vision_main) keeps it busy for hours.
setattr -set fsm_encoding {"none"} w:*

# Every unit of syn/pnr_units.txt keeps its own module through the flow's hierarchical synthesis
# (which flattens modules below a size), so that syn/pnr_unit.sh can cut it from the netlist;
# slang names an elaborated module <module>$<instance path>.
foreach unit {elb_port elb_port_arb elb_intf_mon elb_txn_sched elb_bank_ctrl elb_cmd_sched
  elb_dfi_if elb_dbuf elb_ecc elb_ecc_scrub elb_ecc_log elb_refresh elb_power elb_init elb_safety
  elb_regs elb_rhm} {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
