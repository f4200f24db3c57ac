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
// model.
class elb_test_ref_deadline_alerts extends elb_test_safety_base;
  int unsigned n_inject = 48;

  function new(elb_tb_env e);
    super.new(e, "ref_deadline_alerts");
  endfunction

  // Command kind k of the rotation ACT, PRE, PREA, REF, ZQCS, RD, WR (as the device model
  // names them).
  static function string kind_name(int unsigned k);
    case (k % 7)
      0: return "ACT";
      1: return "PRE";
      2: return "PREA";
      3: return "REF";
      4: return "ZQCS";
      5: return "RD";
      default: return "WR";
    endcase
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Region of port p: p MB (other rows), odd ports on rank 1.
  function bit [63:0] region(int unsigned p);
    bit [63:0] a;
    a = 64'(p) << 20;
    if (env.cfg.map_rank < 63 && p[0]) a[env.cfg.map_rank] = 1'b1;
    return a;
  endfunction

  // Alerts of the sequence now running: ALERT_n falls after the last rise of fault_ce.
  function int unsigned seq_alerts();
    longint unsigned t;
    int unsigned n;
    t = (env.fault_ce_rise_q.size() != 0) ? env.fault_ce_rise_q[$] : 0;
    n = 0;
    foreach (env.alert_fall_q[i]) if (env.alert_fall_q[i] > t) n++;
    return n;
  endfunction

  // Waits until ALERT_n is high (its last fall has a rise after it).
  task wait_alert_high();
    int unsigned k;
    k = 0;
    while (env.alert_fall_q.size() > env.alert_rise_q.size() && k < 20000) begin
      env.wait_core(1);
      k++;
    end
  endtask

  virtual task run();
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    int unsigned n_alert0;
    int unsigned n_lost;
    int unsigned n_restart_seq;
    int unsigned n;
    bit [31:0] st;
    bit ok;
    longint unsigned span;
    np = env.cfg.num_ports;
    env.cfg.tm.refi = env.cfg.tm.refi / 8;
    env.cfg.zqcs_interval = 900;
    env.cfg.page_policy = 0;
    parity_on();
    note($sformatf(
         "tREFI %0d nCK, ZQCS_INTERVAL %0d, REF_CTRL postpone %0d pull-in %0d",
         env.cfg.tm.refi,
         env.cfg.zqcs_interval,
         env.cfg.ref_postpone,
         env.cfg.ref_pullin
         ));
    bring_up();
    enable_fault_irq(
        16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE) |
                         (1 << elb_pkg::ELB_FLT_REF_DEADLINE)));
    span = 16 * 1024;
    for (int unsigned p = 0; p < np; p++) env.fill(p, region(p), span);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", region(p), span);
      g[p].rd_pct = 55;
      g[p].max_beats = 16;
      env.axi[p].max_wr_out = 1 + $urandom_range(5);
      env.axi[p].max_rd_out = 1 + $urandom_range(9);
      env.axi[p].set_backpressure(60 + $urandom_range(40), 60 + $urandom_range(40),
                                  70 + $urandom_range(30));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    n_alert0 = env.alert_fall_q.size();
    n_lost = 0;
    n_restart_seq = 0;
    for (int unsigned k = 0; k < n_inject; k++) begin
      int unsigned na;
      string kind;
      wait_alert_high();
      // A sequence that ended reported CA_PAR_CE: cleared, so that the next end is seen.
      if (env.vif.fault_ce) begin
        clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
        env.wait_core(8);
      end
      // At most two restarts per sequence: with three alerts in it, its end comes first.
      if (seq_alerts() >= 3) begin
        n_restart_seq++;
        wait_grow(env.fault_ce_rise_q, env.fault_ce_rise_q.size(), 20000, ok);
        check(ok, $sformatf("error %0d: the sequence did not end (no CA_PAR_CE)", k));
        if (!ok) break;
        clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
        env.wait_core(8);
      end
      env.wait_core(150 + $urandom_range(250));
      na   = env.alert_fall_q.size();
      kind = kind_name(k);
      env.inject_parity_cmd(kind, 1);
      // An error on a command the devices ignore (ALERT_n still low from another error, or
      // before the sequence's MR5 write) gives no alert; the next injection goes on.
      wait_grow(env.alert_fall_q, na, 4000, ok);
      if (!ok) n_lost++;
      if (env.vif.fault_ue) begin
        fault_status(st);
        env.error($sformatf("error %0d (%s): fault_ue high, FAULT_STATUS %08h", k, kind, st));
        break;
      end
    end
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
    env.wait_core(2000);
    note($sformatf(
         "%0d errors injected: %0d alerts, %0d errors gave none, %0d sequences with 3 alerts",
         n_inject,
         env.alert_fall_q.size() - n_alert0,
         n_lost,
         n_restart_seq
         ));
    check(env.alert_fall_q.size() - n_alert0 >= n_inject / 2, $sformatf(
          "only %0d alerts for %0d injected errors", env.alert_fall_q.size() - n_alert0, n_inject));
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE], $sformatf(
          "FAULT_STATUS %08h: REF_DEADLINE reported under CA parity alerts", st));
    check(!st[elb_pkg::ELB_FLT_CA_PAR_UE], $sformatf(
          "FAULT_STATUS %08h: CA_PAR_UE within the retry limit", st));
    fault_count(elb_pkg::ELB_FLT_REF_DEADLINE, n);
    check(n == 0, $sformatf("FAULT_CNT[REF_DEADLINE] = %0d", n));
    check(env.fault_ue_rise_q.size() == 0, $sformatf(
          "fault_ue rose %0d times", env.fault_ue_rise_q.size()));
    fault_count(elb_pkg::ELB_FLT_CA_PAR_CE, n);
    check(n != 0, "FAULT_CNT[CA_PAR_CE] = 0: no sequence completed");
    note($sformatf("FAULT_CNT[CA_PAR_CE] = %0d", n));
  endtask
endclass
