// elb_mut_pkg: run-time select of the planted faults of dv/mutants/mutants.txt. Compiled only
// into the copies that dv/mutants/run_mutants.py builds, where each fault sits behind
// (sel == its row number); the copy's testbench top sets sel from the plusarg +ELB_MUT=<n>
// at time 0 (0: no fault).
package elb_mut_pkg;
  int unsigned sel = 0;
endpackage : elb_mut_pkg
