// elb_test_ref_deadline_alerts: refresh under frequent CA parity alerts (DDR4 standard: at most
// 8 REF commands postponed; refresh unit specification, "Refresh per rank"; safety monitor
// specification, REF_DEADLINE and "Replay sequence"). CA parity on, open page policy, tREFI an
// eighth of the speed bin's (legal: refresh more often than required), ZQCS_INTERVAL 900 cycles,
// REF_CTRL at its reset values (postpone 8, pull-in 8), random traffic of every port on both
// ranks. A device parity error on one command, the kind rotating over ACT, PRE, PREA, REF, ZQCS,
// RD and WR, comes 150 to 400 cycles after ALERT_n last rose; errors can fall on replayed
// commands and restart the sequence, at most two restarts per sequence (REPLAY_CTRL.RETRY_MAX at
// its reset value 3, so none is uncorrectable). The device model's refresh rules (at most 8 REFs
// postponed, the controller's periodic schedule) must never flag, REF_DEADLINE must never be
// reported and no uncorrectable fault may occur; every beat is checked against the reference
// model. Setup, loop and end checks: elb_test_ref_alert_base.
class elb_test_ref_deadline_alerts extends elb_test_ref_alert_base;
  function new(elb_tb_env e);
    super.new(e, "ref_deadline_alerts");
    n_inject = 48;
    max_seq_alerts = 3;
  endfunction

  virtual task run();
    setup_alerts();
    start_random_traffic();
    run_errors();
    stop_traffic();
    end_checks();
  endtask
endclass
