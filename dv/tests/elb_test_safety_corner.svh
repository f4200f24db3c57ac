// elb_test_safety_corner: the alert sequence's two direct paths to the uncorrectable handling,
// from the safety monitor specification ("Replay sequence", step 7 and REPLAY_CTRL.EN; "Contracts
// with other units") and the power-state manager's ("Q-channel quiesce": deny while stopped).
// CA parity on. Case 1, REPLAY_CTRL.EN = 0: one parity error on a lone read gives exactly one
// ALERT_n, CA_PAR_UE on fault_ue and no CA_PAR_CE, REPLAY_STATUS shows issue stopped and no
// replay started (ATTEMPTS 0); a quiesce request while stopped is denied (qdeny, qaccept_n
// high) and qdeny falls after qreq_n rises. Case 2, ALERT_TIMEOUT 8 cycles, below the device's
// ALERT_n pulse: one parity error gives CA_PAR_UE by the ALERT_n time-out, issue stopped. The
// read is the only request, so nothing is left queued at the stop; after each case an init
// start in the order of the init specification's "Second start" brings the controller back and
// data written afterwards reads back (scoreboard). The read of the stopped window is not checked
// against the model (its data is lost with the stop).
class elb_test_safety_corner extends elb_test_safety_base;
  function new(elb_tb_env e);
    super.new(e, "safety_corner");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // One parity error on a lone read; expects CA_PAR_UE and one ALERT_n, then re-initializes.
  task ue_case(string what, bit deny_check, bit [63:0] base);
    bit ok;
    bit [31:0] st;
    int unsigned n_alert, n_ue, n_ce, gb;
    gb = env.cfg.gran_bytes;
    env.model.clear();
    env.allow_unknown_beats += gb / env.cfg.bus_bytes;
    n_alert = env.alert_fall_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    env.inject_parity_cmd("RD", 1);
    env.axi[0].push(burst(0, 0, base, gb, 8'h0));
    wait_grow(env.fault_ue_rise_q, n_ue, 20000, ok);
    check(ok, $sformatf("%s: fault_ue did not rise", what));
    if (!ok) return;
    env.wait_core(500);
    check(env.alert_fall_q.size() == n_alert + 1, $sformatf(
          "%s: %0d ALERT_n pulses, one expected", what, env.alert_fall_q.size() - n_alert));
    check(env.fault_ce_rise_q.size() == n_ce, $sformatf("%s: fault_ce rose", what));
    fault_status(st);
    check(st[elb_pkg::ELB_FLT_CA_PAR_UE] && !st[elb_pkg::ELB_FLT_CA_PAR_CE], $sformatf(
          "%s: FAULT_STATUS %08h, CA_PAR_UE without CA_PAR_CE expected", what, st));
    rd_reg(REG_REPLAY_STATUS, st);
    check(st[1], $sformatf("%s: REPLAY_STATUS %08h, issue not stopped", what, st));
    if (deny_check) begin
      check(st[7:4] == 0, $sformatf(
            "%s: REPLAY_STATUS %08h, ATTEMPTS %0d with the replay off", what, st, st[7:4]));
      env.q_req_n = 0;
      ok = 0;
      for (int unsigned k = 0; k < 200 && !ok; k++) begin
        env.wait_core(1);
        ok = env.q_deny;
      end
      check(ok && env.q_accept_n, $sformatf("%s: quiesce while stopped not denied", what));
      env.q_req_n = 1;
      ok = 0;
      for (int unsigned k = 0; k < 200 && !ok; k++) begin
        env.wait_core(1);
        ok = !env.q_deny;
      end
      check(ok, $sformatf("%s: qdeny did not fall after qreq_n rose", what));
    end
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_UE);
    finish();
    quiesce_for_init();
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    env.fw.wait_train_done(ok);
    check(ok, $sformatf("%s: init after CA_PAR_UE did not finish", what));
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    for (int unsigned i = 0; i < 8; i++)
      env.axi[0].push(burst(0, 1, base + 64'h8000 + 64'(i) * 64'(gb), gb, 8'h1));
    finish();
    for (int unsigned i = 0; i < 8; i++)
      env.axi[0].push(burst(0, 0, base + 64'h8000 + 64'(i) * 64'(gb), gb, 8'h2));
    finish();
  endtask

  virtual task run();
    parity_on();
    bring_up();
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    wr_reg(REG_REPLAY_CTRL, 32'h0 | (32'(3) << 4));
    ue_case("replay off", 1, 64'h0010_0000);
    wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
    wr_reg(REG_ALERT_TIMEOUT, 8);
    ue_case("ALERT_n time-out", 0, 64'h0020_0000);
    wr_reg(REG_ALERT_TIMEOUT, 1024);
  endtask
endclass
