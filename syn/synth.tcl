# Synthesis script of the flow (SYNTH_SCRIPT in syn/config.mk): the OpenROAD flow's own synthesis
# script, with its logic mapping (the abc command) run on several modules at once by
# syn/abc_parallel.tcl, in ELB_ABC_JOBS Yosys processes (syn/run_flow.sh sets it from NUM_CORES;
# 1 or unset: the flow's abc as it is). The mapping of each module is the flow's, with its
# arguments: only the processes differ. This procedure stands in for Yosys's abc command, which
# the flow's script calls by name: Yosys does not import a command over a Tcl command of the same
# name, so the flow's "abc" calls land here.
source $::env(ELB_SYN_DIR)/abc_parallel.tcl

proc abc {args} {
  set jobs 1
  if {[info exists ::env(ELB_ABC_JOBS)] && $::env(ELB_ABC_JOBS) ne ""} {
    set jobs $::env(ELB_ABC_JOBS)
  }
  # Only the flow's mapping of the whole design is split; any other abc call runs as it is.
  if {$jobs <= 1 || "-dff" in $args || "-script" ni $args} {
    return [yosys abc {*}$args]
  }
  elb_abc_parallel $jobs $::env(OBJECTS_DIR)/abc $::env(LOG_DIR)/1_2_yosys_abc {*}$args
}

source $::env(SCRIPTS_DIR)/synth.tcl
