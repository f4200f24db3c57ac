// elb_test_recovery_start: recovery from an uncorrectable CA parity stop with requests queued
// (safety monitor specification, "Replay sequence", step 7 and REPLAY_CTRL.EN; init unit
// specification, "Second start"). CA parity on; every port runs random reads in one window and
// random whole-granule writes in another, so that the stop finds banks open and requests queued.
// Case 1, REPLAY_CTRL.EN = 0: one parity error gives CA_PAR_UE on fault_ue without CA_PAR_CE and
// REPLAY_STATUS.STOPPED with requests still queued (SCHED_STATUS). Software then disables the
// ports and writes INIT_CTRL.START: the init must complete (training-done interrupt, STATUS)
// within a watchdog far below the init time-out, the stop must end, and every request queued at
// the stop must complete once the ports are enabled again. Case 2 takes the ALERT_n time-out
// path (ALERT_TIMEOUT 8 cycles) and also selects the closed page policy before the start. The
// DRAM contents are lost at the start, so the reference model forgets them: reads of the stopped
// window are not checked (their beats are counted as unknown) and the write window is never read
// in it. After each recovery, new writes are read back and checked, and random traffic passes
// the scoreboard.
class elb_test_recovery_start extends elb_test_safety_base;
  longint unsigned init_cycles;  // core cycles of the first bring-up (programming included)
  int unsigned wdog;  // watchdog of a recovery start (core cycles)
  int unsigned n_unknown_rd;  // read beats of the stopped windows (not checkable)
  bit stop_feed;

  function new(elb_tb_env e);
    super.new(e, "recovery_start");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Port p: reads from gr and writes from gw, 55 % reads, at most 4 bursts queued, until
  // stop_feed; counts the read beats it queues.
  task feed_split(int unsigned p, elb_traffic_random gr, elb_traffic_random gw);
    elb_axi_txn t;
    while (!stop_feed) begin
      while (env.axi[p].pending() < 4 && !stop_feed) begin
        if ($urandom_range(99) < 55) t = gr.next();
        else t = gw.next();
        if (!t.write) n_unknown_rd += t.beats();
        env.axi[p].push(t);
      end
      env.wait_core(1);
    end
  endtask

  // Random checked traffic over [base, base + span), filled first, then every granule of the
  // first 4 KB written and read back.
  task checked_traffic(bit [63:0] base, longint unsigned span, int unsigned bursts, string what);
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    int unsigned n0;
    int unsigned gb;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    n0 = env.sb.n_bytes_checked;
    env.fill(0, base, span);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", base, span);
      g[p].rd_pct = 55;
      g[p].limit = bursts;
      g[p].max_beats = 32;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    wait fork;
    finish();
    for (int unsigned i = 0; i < 4096 / gb; i++) begin
      int unsigned p;
      p = i % np;
      env.axi[p].push(burst(p, 1, base + 64'(i) * 64'(gb), gb, 8'(i % 4)));
    end
    finish();
    for (int unsigned i = 0; i < 4096 / gb; i++) begin
      int unsigned p;
      p = (i + 1) % np;
      env.axi[p].push(burst(p, 0, base + 64'(i) * 64'(gb), gb, 8'(i % 4)));
    end
    finish();
    check(env.sb.n_bytes_checked > n0, $sformatf("%s: no data byte checked", what));
    note($sformatf("%s: %0d data bytes checked", what, env.sb.n_bytes_checked - n0));
  endtask

  // Waits for the uncorrectable stop after an injected fault: CA_PAR_UE once the DFI interface
  // is idle (FAULT_STATUS polled every 50 cycles, at most 20,000 cycles); ok = 0 on a time-out.
  task wait_ue_stop(string what, int unsigned n_alert, output bit ok);
    bit [31:0] st;
    bit [31:0] rs;
    ok = 0;
    for (int unsigned k = 0; k < 400 && !ok; k++) begin
      env.wait_core(50);
      fault_status(st);
      ok = st[elb_pkg::ELB_FLT_CA_PAR_UE];
    end
    if (ok) return;
    rd_reg(REG_REPLAY_STATUS, rs);
    env.error($sformatf(
              "%s: no CA_PAR_UE within 20000 cycles of the error: %s %08h, %s %08h, %s %0d",
              what,
              "FAULT_STATUS",
              st,
              "REPLAY_STATUS",
              rs,
              "ALERT_n pulses",
              env.alert_fall_q.size() - n_alert
              ));
  endtask

  // The uncorrectable stop as "Replay sequence", step 7, gives it: fault_ue high with CA_PAR_UE,
  // n_alert_exp ALERT_n pulses since n_alert (one for a parity error, none for a lost read),
  // no fault_ce since n_ce, CA_PAR_CE clear and REPLAY_STATUS.STOPPED set (200 cycles after
  // CA_PAR_UE was seen).
  task check_ue_stop(string what, int unsigned n_alert, int unsigned n_alert_exp, int unsigned n_ue,
                     int unsigned n_ce);
    bit [31:0] st;
    fault_status(st);
    check(env.vif.fault_ue, $sformatf(
          "%s: CA_PAR_UE set (FAULT_STATUS %08h), fault_ue low", what, st));
    note($sformatf(
         "%s: FAULT_STATUS %08h, %0d fault_ue rises since the error",
         what,
         st,
         env.fault_ue_rise_q.size() - n_ue
         ));
    env.wait_core(200);
    check(
        env.alert_fall_q.size() == n_alert + n_alert_exp, $sformatf(
        "%s: %0d ALERT_n pulses, %0d expected", what, env.alert_fall_q.size() - n_alert, n_alert_exp
        ));
    check(env.fault_ce_rise_q.size() == n_ce, $sformatf("%s: fault_ce rose", what));
    fault_status(st);
    check(st[elb_pkg::ELB_FLT_CA_PAR_UE] && !st[elb_pkg::ELB_FLT_CA_PAR_CE], $sformatf(
          "%s: FAULT_STATUS %08h, CA_PAR_UE without CA_PAR_CE expected", what, st));
    rd_reg(REG_REPLAY_STATUS, st);
    check(st[elb_reg_pkg::ELB_REG_REPLAY_STATUS_STOPPED_LSB], $sformatf(
          "%s: REPLAY_STATUS %08h, issue not stopped", what, st));
  endtask

  // Hooks of recovery_init for derived tests: after_start runs right after the INIT_CTRL.START
  // write (the init runs), before_port_enable after the training-done interrupt, before the
  // scheduler settings and the ports' enable.
  virtual task after_start(string what);
  endtask

  virtual task before_port_enable(string what);
  endtask

  // The recovery start after an uncorrectable stop (init unit specification, "Second start"):
  // faults cleared so that the interrupt is the training-done one, ports off (and the closed
  // page policy when closed_page), INIT_CTRL.START, the training-done interrupt within the
  // watchdog wdog, the stop ended (REPLAY_STATUS), then the firmware's scheduler settings and
  // every port enabled again. t_start: the core cycle of the start; ok = 0 when the init did
  // not complete.
  task recovery_init(string what, bit closed_page, output longint unsigned t_start, output bit ok);
    bit [31:0] st;
    bit [31:0] sched;
    clear_faults(32'hFFFF_FFFF);
    env.fw.enable_ports(8'h0);
    if (closed_page)
      env.fw.wr(elb_reg_pkg::ELB_REG_SCHED_CTRL_OFFSET,
                (32'(1) << elb_reg_pkg::ELB_REG_SCHED_CTRL_PAGE_POLICY_LSB) |
                (32'(1) << elb_reg_pkg::ELB_REG_SCHED_CTRL_FWD_EN_LSB));
    env.fw.init_timeout = wdog;
    t_start = env.vif.core_cycle;
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    after_start(what);
    env.fw.wait_train_done(ok);
    if (!ok) begin
      rd_reg(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
      rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
      env.error($sformatf(
                "%s: init start with requests queued did not complete within %0d %s %08h, %s %08h",
                what,
                wdog,
                "core cycles (watchdog, far below INIT_TIMEOUT): STATUS",
                st,
                "SCHED_STATUS",
                sched
                ));
      return;
    end
    note($sformatf(
         "%s: recovery init done after %0d core cycles", what, env.vif.core_cycle - t_start));
    rd_reg(REG_REPLAY_STATUS, st);
    check(
        !st[elb_reg_pkg::ELB_REG_REPLAY_STATUS_STOPPED_LSB] &&
              !st[elb_reg_pkg::ELB_REG_REPLAY_STATUS_ACTIVE_LSB],
        $sformatf("%s: REPLAY_STATUS %08h after the init: the stop did not end", what, st));
    before_port_enable(what);
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
  endtask

  // One uncorrectable stop under traffic and the recovery start; ok = 0 when the recovery did
  // not complete (the rest of the test is then skipped).
  task stop_case(string what, bit timeout_path, bit closed_page, bit [63:0] rd_base,
                 bit [63:0] wr_base, bit [63:0] chk_base, output bit ok);
    elb_traffic_random gr[DV_MAX_PORTS];
    elb_traffic_random gw[DV_MAX_PORTS];
    bit [31:0] st;
    bit [31:0] sched;
    int unsigned np;
    int unsigned n_alert;
    int unsigned n_ue;
    int unsigned n_ce;
    int unsigned queued;
    longint unsigned t_start;
    string after;
    np = env.cfg.num_ports;
    ok = 0;
    // The read window is written first: a read of a never-written granule would be an ECC error.
    env.fill(0, rd_base, 64 * 1024);
    clear_faults(32'hFFFF_FFFF);
    env.wait_core(8);
    check(!env.vif.fault_ue && !env.vif.fault_ce, $sformatf(
          "%s: fault outputs high before the case", what));
    if (timeout_path) begin
      wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
      wr_reg(REG_ALERT_TIMEOUT, 8);
    end else begin
      wr_reg(REG_REPLAY_CTRL, 32'h0 | (32'(3) << 4));
    end
    // From here the DRAM contents are lost with the stop: nothing of this window is checked.
    env.model.clear();
    n_unknown_rd = 0;
    stop_feed = 0;
    for (int unsigned p = 0; p < np; p++) begin
      gr[p] = new(env.cfg, p, "stop_rd", rd_base, 64 * 1024);
      gr[p].rd_pct = 100;
      gr[p].max_beats = 32;
      gw[p] = new(env.cfg, p, "stop_wr", wr_base, 64 * 1024);
      gw[p].rd_pct = 0;
      gw[p].max_beats = 32;
      env.axi[p].max_wr_out = 2 + $urandom_range(6);
      env.axi[p].max_rd_out = 2 + $urandom_range(14);
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_split(pp, gr[pp], gw[pp]);
      join_none
    end
    env.wait_core(300 + $urandom_range(600));
    n_alert = env.alert_fall_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    env.inject_parity_cmd("any", 1 + $urandom_range(24));
    wait_ue_stop(what, n_alert, ok);
    stop_feed = 1;
    if (!ok) return;
    check_ue_stop(what, n_alert, 1, n_ue, n_ce);
    // The case needs requests queued at the stop (in the pools or behind the ports).
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    queued = 0;
    for (int unsigned p = 0; p < np; p++) if (!env.axi[p].idle()) queued++;
    check(
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] != 0 ||
              sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7] != 0,
        $sformatf("%s: SCHED_STATUS %08h: no request queued at the stop", what, sched));
    note($sformatf(
         "%s: stopped with SCHED_STATUS %08h, %0d ports with requests outstanding",
         what,
         sched,
         queued
         ));
    recovery_init(what, closed_page, t_start, ok);
    if (!ok) return;
    // Every request queued at the stop completes (their data is unknown: DRAM lost).
    finish(40000);
    ok = env.idle();
    check(ok, $sformatf("%s: requests queued at the stop did not complete", what));
    env.allow_unknown_beats += n_unknown_rd;
    if (!ok) return;
    // The DRAM holds nothing the model knows: the writes queued at the stop issued after the
    // init, which the model does not track. New data from here on is checked.
    env.model.clear();
    clear_faults(32'hFFFF_FFFF);
    after = {what, ": after the recovery"};
    checked_traffic(chk_base, 16 * 1024, 40, after);
    fault_status(st);
    check(
        st[elb_pkg::ELB_FLT_CA_PAR_UE] == 0 && st[elb_pkg::ELB_FLT_CA_PAR_CE] == 0 &&
              st[elb_pkg::ELB_FLT_ECC_UE] == 0,
        $sformatf("%s: FAULT_STATUS %08h after the checked traffic", what, st));
    if (timeout_path) wr_reg(REG_ALERT_TIMEOUT, 1024);
    wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
    ok = 1;
  endtask

  virtual task run();
    bit ok;
    longint unsigned t0;
    parity_on();
    t0 = env.vif.core_cycle;
    bring_up();
    init_cycles = env.vif.core_cycle - t0;
    // The init of a recovery start takes about as long as the bring-up; the watchdog is far
    // below the INIT_TIMEOUT of 2^22 cycles so that a hang fails quickly.
    wdog = 32'(2 * init_cycles + 4000);
    note($sformatf("bring-up in %0d core cycles; recovery watchdog %0d", init_cycles, wdog));
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    checked_traffic(64'h0040_0000, 16 * 1024, 30, "before the stop");
    stop_case("replay off", 0, 0, 64'h0010_0000, 64'h0020_0000, 64'h0030_0000, ok);
    if (!ok) return;
    stop_case("ALERT_n time-out", 1, 1, 64'h0050_0000, 64'h0060_0000, 64'h0070_0000, ok);
  endtask
endclass
