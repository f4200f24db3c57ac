// elb_test_ref_alert_base: the common part of the tests of refresh under frequent CA parity
// alerts (DDR4 standard: at most 8 REF commands postponed; refresh unit specification, "Refresh
// per rank"; safety monitor specification, REF_DEADLINE, "Replay sequence" and "Refresh
// hand-back"). Setup: CA parity on, open page, tREFI an eighth of the speed bin's (legal:
// refresh more often than required), ZQCS_INTERVAL 900 cycles, REF_CTRL at its reset values,
// random reads and writes of every port on both ranks. The error loop puts a device parity error
// on one command, 150 to 400 cycles after ALERT_n last rose, at most max_seq_alerts alerts per
// sequence (the restarts within REPLAY_CTRL.RETRY_MAX); a test chooses each error's command
// (inject_error; by default the next command of the rotating kind) and what it does while it
// waits (gap_wait). The end checks: at least half of the errors gave an alert, no REF_DEADLINE
// (FAULT_STATUS, FAULT_CNT), no CA_PAR_UE, no rise of fault_ue, CA_PAR_CE counted.
class elb_test_ref_alert_base extends elb_test_safety_base;
  int unsigned n_inject;
  int unsigned max_seq_alerts;  // alerts of one sequence: a new error waits for its end
  bit clear_lost;  // an armed error that gave no alert is dropped (none lands later)
  int unsigned n_done;  // errors armed (fewer than n_inject after a rise of fault_ue)
  int unsigned n_alert_start;  // ALERT_n falls before the first error
  int unsigned n_lost;  // errors that gave no alert
  int unsigned n_full_seq;  // sequences that reached max_seq_alerts
  longint unsigned ue_from;  // fault_ue rises from this core cycle on count (setup_alerts)

  function new(elb_tb_env e, string n);
    super.new(e, n);
    n_inject = 48;
    max_seq_alerts = 3;
    clear_lost = 0;
    n_done = 0;
    n_alert_start = 0;
    n_lost = 0;
    n_full_seq = 0;
    ue_from = 0;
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

  // REF_STATUS.OWED<r>: five-bit two's complement.
  static function int owed_of(bit [31:0] rs, int unsigned r);
    int v;
    v = int'((rs >> (8 * r)) & 32'h1F);
    if (v >= 16) v -= 32;
    return v;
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

  // Waits until ALERT_n is high: its last fall has a rise after it (the rise queue can hold one
  // entry more than the fall queue, recorded from the random value of the first cycle).
  function bit alert_low();
    if (env.alert_fall_q.size() == 0) return 0;
    return env.alert_rise_q.size() == 0 || env.alert_rise_q[$] < env.alert_fall_q[$];
  endfunction

  task wait_alert_high();
    int unsigned k;
    k = 0;
    while (alert_low() && k < 20000) begin
      env.wait_core(1);
      k++;
    end
  endtask

  // Configuration and bring-up of the refresh-under-alerts tests. fault_ue rises count from
  // here, after the reset's release: from a random initial state the testbench top can record
  // a rise in the first cycle (a flop whose reset is derived from other flops is reset only at
  // its first clock edge), which is no fault.
  task setup_alerts();
    ue_from = env.vif.core_cycle;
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
  endtask

  // Random reads and writes of every port in its region (filled first), on both ranks.
  task start_random_traffic();
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    longint unsigned span;
    np   = env.cfg.num_ports;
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
  endtask

  // Stops the traffic and drains it (every beat against the reference model).
  task stop_traffic();
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
    env.wait_core(2000);
  endtask

  // What the loop does between ALERT_n's rise and the next error (n core cycles).
  virtual task gap_wait(int unsigned n);
    env.wait_core(n);
  endtask

  // Arms error k; kind names its target. Default: the next command of the rotating kind.
  virtual task inject_error(int unsigned k, output string kind);
    kind = kind_name(k);
    env.inject_parity_cmd(kind, 1);
  endtask

  // Called after each error's wait for its alert (alerted = 0: none within 4000 cycles).
  virtual function void error_result(bit alerted);
  endfunction

  // The error loop: n_inject errors, each 150 to 400 cycles after ALERT_n rose, a new error only
  // once a sequence with max_seq_alerts alerts has ended. An error on a command the devices
  // ignore (ALERT_n still low from another error, or before the sequence's MR5 write) gives no
  // alert; the next one goes on. Stops at the first rise of fault_ue.
  task run_errors();
    bit ok;
    bit [31:0] st;
    n_alert_start = env.alert_fall_q.size();
    n_lost = 0;
    n_full_seq = 0;
    n_done = 0;
    for (int unsigned k = 0; k < n_inject; k++) begin
      int unsigned na;
      string kind;
      wait_alert_high();
      // A sequence that ended reported CA_PAR_CE: cleared, so that the next end is seen.
      if (env.vif.fault_ce) begin
        clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
        env.wait_core(8);
      end
      // At most max_seq_alerts alerts per sequence: with that many in it, its end comes first.
      if (seq_alerts() >= max_seq_alerts) begin
        n_full_seq++;
        wait_grow(env.fault_ce_rise_q, env.fault_ce_rise_q.size(), 20000, ok);
        check(ok, $sformatf("error %0d: the sequence did not end (no CA_PAR_CE)", k));
        if (!ok) break;
        clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
        env.wait_core(8);
      end
      gap_wait(150 + $urandom_range(250));
      na = env.alert_fall_q.size();
      inject_error(k, kind);
      n_done++;
      wait_grow(env.alert_fall_q, na, 4000, ok);
      error_result(ok);
      if (!ok) begin
        n_lost++;
        // Dropped, and its alert waited for should it have fallen on a command meanwhile.
        if (clear_lost) begin
          env.inject_parity_clear();
          env.wait_core(alert_window + 4);
        end
      end
      if (env.vif.fault_ue) begin
        fault_status(st);
        env.error($sformatf(
                  "error %0d (%s): fault_ue high at core cycle %0d, FAULT_STATUS %08h",
                  k,
                  kind,
                  env.vif.core_cycle,
                  st
                  ));
        break;
      end
    end
  endtask

  // fault_ue rises counted from ue_from on, with the cycle of the first.
  function int unsigned ue_rises(output longint unsigned first);
    int unsigned n;
    n = 0;
    first = 0;
    foreach (env.fault_ue_rise_q[i]) begin
      if (env.fault_ue_rise_q[i] >= ue_from) begin
        if (n == 0) first = env.fault_ue_rise_q[i];
        n++;
      end
    end
    return n;
  endfunction

  // The end checks of the error loop.
  task end_checks();
    bit [31:0] st;
    int unsigned n;
    int unsigned n_ue;
    longint unsigned t_ue;
    note($sformatf(
         "%0d errors injected: %0d alerts, %0d errors gave none, %0d sequences with %0d alerts",
         n_done,
         env.alert_fall_q.size() - n_alert_start,
         n_lost,
         n_full_seq,
         max_seq_alerts
         ));
    check(env.alert_fall_q.size() - n_alert_start >= n_done / 2, $sformatf(
          "only %0d alerts for %0d injected errors", env.alert_fall_q.size() - n_alert_start, n_done
          ));
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE], $sformatf(
          "FAULT_STATUS %08h: REF_DEADLINE reported under CA parity alerts", st));
    check(!st[elb_pkg::ELB_FLT_CA_PAR_UE], $sformatf(
          "FAULT_STATUS %08h: CA_PAR_UE within the retry limit", st));
    fault_count(elb_pkg::ELB_FLT_REF_DEADLINE, n);
    check(n == 0, $sformatf("FAULT_CNT[REF_DEADLINE] = %0d", n));
    n_ue = ue_rises(t_ue);
    check(n_ue == 0, $sformatf("fault_ue rose %0d times, first at core cycle %0d", n_ue, t_ue));
    fault_count(elb_pkg::ELB_FLT_CA_PAR_CE, n);
    check(n != 0, "FAULT_CNT[CA_PAR_CE] = 0: no sequence completed");
    note($sformatf("FAULT_CNT[CA_PAR_CE] = %0d", n));
  endtask
endclass
