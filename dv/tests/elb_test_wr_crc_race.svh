// elb_test_wr_crc_race: write-CRC alerts that meet other events (architecture, "Write CRC with
// retry": a CRC pulse and a parity pulse can overlap and the retry covers both; safety monitor
// specification, "Contracts with other units", "Refresh window"). Write CRC and CA parity on.
// (1) CA parity: a write with data bit errors, then a write (or read) with a parity error 1 to 3
//     commands later, so that the CRC pulse falls inside or right after the parity pulse;
// (2) refresh, ZQ calibration and DFI updates: random traffic of every port, bit errors in 3 % of
//     the write bursts, ZQCS and controller-update windows every few hundred cycles, PHY update
//     requests; the CRC pulses raced by a REF, a ZQCS, a controller-update request or a
//     PHY-update acknowledge (from RACE_BEFORE cycles before the pulse's fall to RACE_AFTER after
//     it) are counted per kind, each kind but REF needs one (CRC_CTRL.RETRY_MAX 15); a kind the
//     random traffic left without a race is then aimed at with the controller idle: a corrupted
//     write whose pulse falls shortly before the next ZQCS or controller-update request is owed
//     (predicted from the two before), a PHY update requested as a pulse falls;
// (2b) refresh (REF_CTRL postponement 1, no pull-in, for the whole test): a corrupted single
//     write, its retry, 20 to 60 idle cycles, the next, for 2.5 tREFI and on until a REF has come
//     near a CRC pulse (at most 4 tREFI); a CRC pulse raced by a REF, as in (2);
// (3) power-down entry: a corrupted write, then idle with a power-down idle time of a few cycles,
//     so that CKE falls around the CRC pulse (counted as in (2));
// (4) quiesce: a corrupted write, then qreq_n low 0 to 24 cycles after its B: accepted or denied
//     within a bound, and released.
// Every case ends with correct data (every written granule read back against the model), no open
// failed burst in the device model's retry tracker, issue running, no hang, no device-model
// violation (none of ctrlupd_idle, phyupd_idle: no command during a DFI update).
class elb_test_wr_crc_race extends elb_test_wr_crc_base;
  typedef longint unsigned longint_q_t[$];
  // An event races a CRC pulse when it comes from RACE_BEFORE cycles before the pulse's fall (a
  // command granted or issued as the alert arrives) to RACE_AFTER cycles after it (inside the
  // retry sequence, whose duration is about that).
  localparam int unsigned RACE_BEFORE = 32;
  localparam int unsigned RACE_AFTER = 160;
  int unsigned n_written;  // granules written at base + k * gran, read back at the end
  bit [63:0] base;

  function new(elb_tb_env e);
    super.new(e, "wr_crc_race");
    // The retry limit at its largest: at 3 % of the bursts a re-sent write fails again now and
    // then, and the test is about the races, not about the limit (wr_crc_persist).
    crc_retry_max = 15;
  endfunction

  // Next granule address of the single-write phases.
  function bit [63:0] next_gran();
    bit [63:0] a;
    a = base + 64'(n_written) * 64'(env.cfg.gran_bytes);
    n_written++;
    return a;
  endfunction

  task write_wait(int unsigned p, bit [63:0] a, int unsigned bytes);
    elb_axi_txn t;
    t = burst(p, 1, a, bytes, 8'h1);
    env.axi[p].push(t);
    while (t.t_done == 0 && !t.dropped) env.wait_core(1);
  endtask

  // Alert falls from index n0 on that an event of ev races.
  function int unsigned near(int unsigned n0, longint unsigned ev[$]);
    int unsigned n;
    n = 0;
    for (int unsigned i = n0; i < env.alert_fall_q.size(); i++) begin
      foreach (ev[j]) begin
        if (ev[j] + RACE_BEFORE >= env.alert_fall_q[i] && ev[j] <= env.alert_fall_q[i] + RACE_AFTER)
        begin
          n++;
          break;
        end
      end
    end
    return n;
  endfunction

  task need(string what, int unsigned n);
    if (n == 0) env.error($sformatf("%s: no CRC pulse raced by the event: no race happened", what));
    else begin
      env.sb.n_pass++;
      note($sformatf(
           "%s: %0d CRC pulses raced (the event %0d cycles before to %0d after the fall)",
           what,
           n,
           RACE_BEFORE,
           RACE_AFTER
           ));
    end
  endtask

  // (1) CRC pulse with a parity pulse.
  task phase_parity();
    int unsigned c0, p0, c1, p1, runs0, n_crc, n_par, n_gl, n_all;
    alert_counts(c0, p0);
    dfi_runs(0, n_crc, n_par, n_gl, runs0);
    for (int unsigned k = 0; k < 6; k++) begin
      bit [63:0] a;
      a = next_gran();
      void'(next_gran());
      void'(next_gran());
      env.wr_err(0, 1, 3, 1);
      if (k < 4) env.inject_parity_cmd("WR", 2 + k % 2);
      else env.inject_parity_cmd("RD", 1);
      if (k < 4) write_wait(0, a, 3 * env.cfg.gran_bytes);
      else begin
        elb_axi_txn r;
        write_wait(0, a, 3 * env.cfg.gran_bytes);
        r = burst(1 % env.cfg.num_ports, 0, base, env.cfg.gran_bytes, 8'h2);
        env.axi[1%env.cfg.num_ports].push(r);
        while (r.t_done == 0) env.wait_core(1);
      end
      env.wait_core(2000);
    end
    finish();
    alert_counts(c1, p1);
    dfi_runs(runs0, n_crc, n_par, n_gl, n_all);
    note($sformatf(
         "(1) parity: DFI runs %0d (%0d CRC alone, %0d with parity); ALERT_CNT CRC + %0d, %s",
         n_all,
         n_crc,
         n_par,
         c1 - c0,
         $sformatf(
             "PARITY + %0d", p1 - p0
         )
         ));
    if (p1 - p0 != 6) env.error($sformatf("(1) ALERT_CNT.PARITY + %0d, expected 6", p1 - p0));
    else env.sb.n_pass++;
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
  endtask

  // (2) Refresh, ZQCS, controller and PHY updates under random traffic with bit errors.
  task phase_maint();
    elb_traffic_random g[DV_MAX_PORTS];
    bit [63:0] rbase;
    longint unsigned span;
    longint unsigned t[$];
    longint unsigned ev[$];
    int unsigned n0, np;
    np = env.cfg.num_ports;
    rbase = 64'h0040_0000;
    span = 16 * 1024;
    env.fill(0, rbase, span);
    n0 = env.alert_fall_q.size();
    env.mlog.ev.delete();
    env.mlog.on = 1;
    env.ctrlupd_rise_q.delete();
    env.phyupd_ack_q.delete();
    env.wr_err(0, 0, 3, 1, 300);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", rbase, span);
      g[p].rd_pct = 40;
      g[p].limit = 0;
      g[p].max_beats = 16;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    for (int unsigned i = 0; i < 24; i++) begin
      int unsigned k;
      env.wait_core(300 + $urandom_range(600));
      env.mlog.phy_req_q.push_back(((i % 4) << 16) | (8 + $urandom_range(24)));
      k = 0;
      while (env.mlog.n_phy_ack <= i && k < 4000) begin
        env.wait_core(1);
        k++;
      end
    end
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(200000);
    env.wr_err(0, 0, 3, 1, 0);
    ev.delete();
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      env.mlog.times(r, elb_dfi_ev::EV_REF, 0, 64'hFFFF_FFFF_FFFF, t);
      foreach (t[i]) ev.push_back(t[i]);
    end
    note($sformatf("(2) %0d REFs raced (not required: phase (2b))", near(n0, ev)));
    note($sformatf(
         "(2) under the random traffic: %0d CRC pulses; raced by a ZQCS %0d, %s",
         env.alert_fall_q.size() - n0,
         near(
             n0, zq_times()
         ),
         $sformatf(
             "by a controller update %0d, by a PHY-update acknowledge %0d",
             near(
                 n0, env.ctrlupd_rise_q
             ),
             near(
                 n0, env.phyupd_ack_q
             )
         )
         ));
    aim_periodic(n0, 0);
    aim_periodic(n0, 1);
    aim_phyupd(n0);
    env.mlog.on = 0;
    need("(2) ZQ calibration", near(n0, zq_times()));
    need("(2) controller update", near(n0, env.ctrlupd_rise_q));
    need("(2) PHY update", near(n0, env.phyupd_ack_q));
    // The region read back once more, after every retry.
    begin
      elb_traffic_raster rg;
      rg = new(env.cfg, 0, "read_back", 0, rbase, span, 1, span);
      rg.burst_bytes = 256;
      rg.limit = int'(span / 256);
      env.feed(0, rg, 4);
      finish();
    end
  endtask

  // ZQCS commands to every rank logged since the log was cleared.
  function longint_q_t zq_times();
    longint unsigned t[$];
    longint_q_t ev;
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      env.mlog.times(r, elb_dfi_ev::EV_ZQCS, 0, 64'hFFFF_FFFF_FFFF, t);
      foreach (t[i]) ev.push_back(t[i]);
    end
    return ev;
  endfunction

  // One corrupted single write with nothing else queued: the core cycle of its push and of the
  // fall of its CRC pulse, once its retry is over (ok = 0: no pulse within 400 cycles of its B).
  task crc_write(string what, output longint unsigned t_push, output longint unsigned t_fall,
                 output bit ok);
    int unsigned na;
    bit [31:0] st;
    bit done;
    na = env.alert_fall_q.size();
    env.wr_err(0, 1, 3, 1);
    t_push = env.vif.core_cycle;
    write_wait(n_written % env.cfg.num_ports, next_gran(), env.cfg.gran_bytes);
    for (int unsigned k = 0; k < 400 && env.alert_fall_q.size() == na; k++) env.wait_core(1);
    ok = env.alert_fall_q.size() != na;
    t_fall = ok ? env.alert_fall_q[na] : 0;
    if (!ok) env.error($sformatf("%s: no CRC pulse within 400 cycles of a B", what));
    wait_replay_done(200, done, st);
    if (!done) env.error($sformatf("%s: REPLAY_STATUS %08h: retry still active", what, st));
  endtask

  // The periodic events of (2) that random traffic may leave without a race (src 0: ZQCS, owed
  // every ZQCS interval; 1: controller-update request, owed one interval after the end of the
  // window before, refresh unit specification, "ZQ short calibration", "DFI controller-update
  // windows"), aimed with the controller idle: two events of rank 0 in a row give the period, a
  // corrupted write right after the second gives the latency from the write's push to its CRC
  // pulse, and the next corrupted write is pushed so that its pulse falls AIM cycles before the
  // next event would come, AIM 24 to 96 in turn; the event then is owed during the retry
  // sequence, which holds it off to the resume (safety monitor specification, "DFI updates"), or
  // comes right after it. Up to 8 tries while no pulse of the phase is raced by the kind.
  task aim_periodic(int unsigned n0, int unsigned src);
    string what;
    what = (src == 0) ? "(2) aimed ZQCS" : "(2) aimed controller update";
    for (int unsigned k = 0; k < 8; k++) begin
      longint unsigned ev[$];
      longint unsigned e1, per, lat, tp, tf, tgt;
      longint unsigned t_lim;
      int unsigned ne;
      bit ok;
      if (src == 0) ev = zq_times();
      else ev = env.ctrlupd_rise_q;
      if (near(n0, ev) != 0) return;
      // Two events in a row, the second after this try began.
      ne = n_events(src);
      t_lim = env.vif.core_cycle + 8 * 2000;
      while (n_events(src) < ne + 2 && env.vif.core_cycle < t_lim) env.wait_core(1);
      if (n_events(src) < ne + 2) begin
        env.error($sformatf("%s: no two events within %0d cycles", what, 8 * 2000));
        return;
      end
      begin
        longint unsigned e0;
        if (src == 0) begin
          e0 = rank0_zq_at(ne);
          e1 = rank0_zq_at(ne + 1);
        end else begin
          e0 = env.ctrlupd_rise_q[ne];
          e1 = env.ctrlupd_rise_q[ne+1];
        end
        per = e1 - e0;
      end
      // The latency probe, a third of the period after the event.
      env.wait_core(int'(per / 3));
      crc_write(what, tp, tf, ok);
      if (!ok) return;
      lat = tf - tp;
      tgt = e1 + per - longint'(24 + 24 * (k % 4)) - lat;
      note($sformatf(
           "%s, try %0d: period %0d, push-to-pulse latency %0d, pulse aimed %0d cycles before %s",
           what,
           k,
           per,
           lat,
           24 + 24 * (k % 4),
           $sformatf(
               "the next event (cycle %0d)", e1 + per
           )
           ));
      if (env.vif.core_cycle >= tgt) continue;
      env.wait_core(int'(tgt - env.vif.core_cycle));
      crc_write(what, tp, tf, ok);
      if (!ok) return;
      env.wait_core(int'(per / 2));
    end
  endtask

  // Events of src logged: ZQCS commands of rank 0 (0) or controller-update requests (1).
  function int unsigned n_events(int unsigned src);
    if (src == 0) return rank0_zq_count();
    return env.ctrlupd_rise_q.size();
  endfunction

  // ZQCS commands of rank 0 logged, and the i-th of them.
  function int unsigned rank0_zq_count();
    longint unsigned t[$];
    env.mlog.times(0, elb_dfi_ev::EV_ZQCS, 0, 64'hFFFF_FFFF_FFFF, t);
    return t.size();
  endfunction
  function longint unsigned rank0_zq_at(int unsigned i);
    longint unsigned t[$];
    env.mlog.times(0, elb_dfi_ev::EV_ZQCS, 0, 64'hFFFF_FFFF_FFFF, t);
    return t[i];
  endfunction

  // The PHY-update acknowledge of (2) aimed at a CRC pulse: a corrupted write with the
  // controller idle, and a PHY update request when its pulse falls; the request is acknowledged
  // in the retry sequence's next refresh window (safety monitor specification, "Refresh window",
  // "DFI updates"). Up to 4 tries while no pulse of the phase is raced by an acknowledge.
  task aim_phyupd(int unsigned n0);
    for (int unsigned k = 0; k < 4 && near(n0, env.phyupd_ack_q) == 0; k++) begin
      int unsigned na, nk, w;
      bit [31:0] st;
      bit done;
      na = env.alert_fall_q.size();
      nk = env.mlog.n_phy_ack;
      env.wr_err(0, 1, 3, 1);
      fork
        write_wait(n_written % env.cfg.num_ports, next_gran(), env.cfg.gran_bytes);
      join_none
      for (w = 0; w < 2000 && env.alert_fall_q.size() == na; w++) env.wait_core(1);
      if (env.alert_fall_q.size() == na) env.error("(2) aimed PHY update: no CRC pulse");
      else env.mlog.phy_req_q.push_back(((k % 4) << 16) | (8 + 8 * k));
      for (w = 0; w < 4000 && env.mlog.n_phy_ack == nk; w++) env.wait_core(1);
      wait fork;
      wait_replay_done(200, done, st);
      if (!done) env.error($sformatf("(2) aimed PHY update: REPLAY_STATUS %08h", st));
      note($sformatf("(2) aimed PHY update, try %0d: %0d acknowledged", k, env.mlog.n_phy_ack - nk
           ));
      env.wait_core(200);
    end
  endtask

  // REFs to every rank logged since the log was cleared.
  function void ref_times(ref longint unsigned ev[$]);
    longint unsigned t[$];
    ev.delete();
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      env.mlog.times(r, elb_dfi_ev::EV_REF, 0, 64'hFFFF_FFFF_FFFF, t);
      foreach (t[i]) ev.push_back(t[i]);
    end
  endfunction

  // (2b) Refresh: corrupted single writes, each a few tens of cycles after the retry of the one
  // before, for 2.5 tREFI, so that every REF of the span comes within a retry sequence or right
  // before one; the writes go on until a REF has come near a CRC pulse, 4 intervals at most.
  // With REF_CTRL's reset limits (8 postponed, 8 pulled in) the refresh unit would pull REFs in
  // during the idle drains before and postpone them under the writes, so none would issue in the
  // span: the test runs with postponement 1 and no pull-in.
  task phase_refresh();
    longint unsigned ev[$];
    longint unsigned refi_cyc;
    longint unsigned t_end;
    longint unsigned t_max;
    int unsigned n0;
    n0 = env.alert_fall_q.size();
    env.mlog.ev.delete();
    env.mlog.on = 1;
    refi_cyc = longint'(env.cfg.tm.refi / int'(ratio));
    t_end = env.vif.core_cycle + refi_cyc * 5 / 2;
    t_max = env.vif.core_cycle + refi_cyc * 4;
    forever begin
      int unsigned na;
      bit ok;
      bit [31:0] st;
      if (env.vif.core_cycle >= t_max) break;
      if (env.vif.core_cycle >= t_end) begin
        ref_times(ev);
        if (near(n0, ev) != 0) break;
      end
      na = env.alert_fall_q.size();
      env.wr_err(0, 1, 3, 1);
      write_wait(n_written % env.cfg.num_ports, next_gran(), env.cfg.gran_bytes);
      // The next error is armed only after this write's CRC pulse and its retry: an error armed
      // while a retry runs falls on the re-sent write, and a retry that keeps failing passes
      // CRC_CTRL.RETRY_MAX, where issue stops (the limit is wr_crc_persist's subject).
      for (int unsigned k = 0; k < 400 && env.alert_fall_q.size() == na; k++) env.wait_core(1);
      if (env.alert_fall_q.size() == na) env.error("(2b) no CRC pulse within 400 cycles of a B");
      wait_replay_done(200, ok, st);
      if (!ok) env.error($sformatf("(2b) REPLAY_STATUS %08h: retry still active", st));
      env.wait_core(20 + $urandom_range(40));
    end
    finish();
    env.mlog.on = 0;
    ref_times(ev);
    note($sformatf("(2b) %0d REFs, %0d CRC pulses", ev.size(), env.alert_fall_q.size() - n0));
    need("(2b) refresh", near(n0, ev));
  endtask

  // (3) Power-down entry around the CRC pulse.
  task phase_power_down();
    longint unsigned ev[$];
    int unsigned n0;
    n0 = env.alert_fall_q.size();
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    for (int unsigned k = 0; k < 8; k++) begin
      env.fw.wr(elb_reg_pkg::ELB_REG_PD_IDLE_OFFSET, 2 + 3 * k);
      env.wr_err(0, 1, 3, 1);
      write_wait(0, next_gran(), env.cfg.gran_bytes);
      env.wait_core(1500);
    end
    env.dfi_log_on = 0;
    env.fw.wr(elb_reg_pkg::ELB_REG_PD_IDLE_OFFSET, 0);
    foreach (env.dfi_ev[i])
      if (env.dfi_ev[i].kind == elb_dfi_ev::EV_CKE && !env.dfi_ev[i].level)
        ev.push_back(env.dfi_ev[i].cycle);
    need("(3) power-down entry", near(n0, ev));
  endtask

  // (4) Quiesce request right after a corrupted write.
  task phase_quiesce();
    for (int unsigned k = 0; k < 6; k++) begin
      int unsigned n;
      env.wr_err(0, 1, 3, 1);
      write_wait(k % env.cfg.num_ports, next_gran(), env.cfg.gran_bytes);
      env.wait_core(4 * k);
      env.q_req_n = 0;
      n = 0;
      while (env.q_accept_n && !env.q_deny && n < 20000) begin
        env.wait_core(1);
        n++;
      end
      if (env.q_accept_n && !env.q_deny)
        env.error($sformatf("(4.%0d) quiesce neither accepted nor denied in 20000 cycles", k));
      else begin
        env.sb.n_pass++;
        note($sformatf(
             "(4.%0d) quiesce %s after %0d cycles", k, env.q_deny ? "denied" : "accepted", n));
      end
      env.q_req_n = 1;
      env.wait_core(200);
    end
  endtask

  virtual task run();
    int unsigned n_ue0;
    elb_traffic_raster rg;
    crc_on();
    parity_on();
    env.cfg.zqcs_interval = 500;
    env.cfg.ctrlupd_interval = 700;
    env.cfg.ref_postpone = 1;
    env.cfg.ref_pullin = 0;
    bring_up();
    crc_setup();
    base = 64'h0050_0000;
    n_written = 0;
    n_ue0 = env.fault_ue_rise_q.size();
    phase_parity();
    phase_maint();
    phase_refresh();
    phase_power_down();
    phase_quiesce();
    finish();
    rg = new(
        env.cfg,
        0,
        "read_back",
        0,
        base,
        n_written * env.cfg.gran_bytes,
        1,
        n_written * env.cfg.gran_bytes
    );
    rg.burst_bytes = env.cfg.gran_bytes;
    rg.limit = int'(n_written);
    env.feed(0, rg, 4);
    finish();
    if (env.fault_ue_rise_q.size() != n_ue0)
      env.error($sformatf("fault_ue rose %0d times", env.fault_ue_rise_q.size() - n_ue0));
    else env.sb.n_pass++;
    check_running("race");
    check_tracker("race");
    check_ecc("race");
  endtask
endclass
