// elb_test_init_grant_timeout: the init sequencer's grant timeout (init unit specification,
// "Errors and timeouts": a maintenance command not granted within INIT_TIMEOUT raises INIT and
// ends the sequence in its error state, the command dropped), the one remaining detector of class
// INIT outside training. The case init_timeout_case of fault_detect at a re-initialization:
// INIT_TIMEOUT 2, below the command scheduler's MRS spacing, written once dfi_init_complete has
// come; INIT on fault_ue within INIT_TIMEOUT + 2 + 3 cycles of the previous grant, FAULT_STATUS
// and FAULT_CNT; the next start with the reset INIT_TIMEOUT brings the controller up, and data
// written afterwards reads back.
class elb_test_init_grant_timeout extends elb_test_fault_detect;
  function new(elb_tb_env e);
    super.new(e);
    name = "init_grant_timeout";
  endfunction

  virtual task run();
    base = 64'h0040_0000;
    bring_up();
    enable_fault_irq(16'hFFFF & ~16'(1 << elb_pkg::ELB_FLT_DECERR));
    init_timeout_case();
    final_traffic();
  endtask
endclass
