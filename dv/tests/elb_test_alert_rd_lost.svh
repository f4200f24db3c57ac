// elb_test_alert_rd_lost: reads lost, also while a CA parity alert sequence runs (safety monitor
// specification, "DFI handshake watchdogs": an RDDATA timeout declares the reads in flight lost
// and takes the uncorrectable path of "Replay sequence", step 7; "Fault reporting", CA_PAR_UE;
// init unit specification, "Second start"). CA parity on, DFI_TMO_RD 50; every port runs random
// reads and writes in one window (128 KB in vision_main, 16 KB in dashcam_lite), 30 % of the
// writes partial (read-modify-writes), with up to 31 reads and 25 writes outstanding per port
// (about 130 bursts accepted in vision_main). A one-granule probe read of port 0 outside the
// window starts each case. Case 1, reads lost under traffic: the PHY model returns no data for
// the probe's read and every read of the 1,000 core cycles after it. Case 2, reads lost in the
// replay: a CA parity error on the probe's read; once its ALERT_n pulse has ended, with
// REPLAY_STATUS.ACTIVE 1, the PHY model returns no data for the reads issued in the next 1,000
// core cycles, the replayed reads among them. Each case checks DFI_TIMEOUT on fault_ue within
// DFI_TMO_RD plus the reporting, WDOG_STATUS.RDDATA alone, CA_PAR_UE in FAULT_STATUS within the
// drain and the buffer's release after the timeout, each counted once, no CA_PAR_CE and no
// fault_ce, REPLAY_STATUS.STOPPED 1 and ACTIVE 0, requests queued at the stop. About 5,000 cycles
// after the loss software disables the ports and writes INIT_CTRL.START: training-done and
// STATUS.INIT_DONE within the recovery watchdog of recovery_start, the stop ended. Then every
// read burst outstanding at the stop is answered with all its beats, port reads of the replay
// buffer (the probe's among them) answer SLVERR, every write queued at the start issues after
// the init, and the pools drain within the bound of recovery_rmw (progress watchdog). The
// reference model checks every beat until the loss; the window's DRAM content is lost from then
// on (the stop and the start), so its reads are not checked until it is written again, after
// which random traffic over it passes the scoreboard. +DV_RDLOST_CASES=<mask> selects the cases.
class elb_test_alert_rd_lost extends elb_test_recovery_rmw;
  localparam longint unsigned WIN_MAX = 128 * 1024;  // traffic window of a case, at most
  localparam int unsigned TMO_RD = 50;  // DFI_TMO_RD (core cycles)
  localparam int unsigned DROP_CYCLES = 1000;  // reads issued in this window lose their data
  // Writes each master keeps outstanding at most (reads 1.25 times as many): more than the
  // controller accepts, which is about 130 bursts over the six ports of vision_main
  localparam int unsigned IN_FLIGHT_PORT = 25;

  function new(elb_tb_env e);
    super.new(e);
    name = "alert_rd_lost";
    feed_depth = 16;
  endfunction

  // Bursts outstanding over every port (address handshake done, response not complete).
  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) n += env.axi[p].rd_out + env.axi[p].wr_out;
    return n;
  endfunction

  // "Fault reporting", CA_PAR_UE after a lost read: once the DFI interface is idle after the
  // watchdog pulse (the drain of the reads and writes in flight, at most
  // ceil((AL + CL + PL) / ratio) + phy_rdlat + 6), plus the release of the buffer, one entry per
  // cycle (at most its depth). Cycles from the DFI_TIMEOUT status bit to the CA_PAR_UE one (both
  // two cycles after their source bits).
  function int unsigned ue_bound();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = env.cfg.tm;
    return cyc(t.al + t.cl + t.pl) + env.cfg.phy_rdlat + 6 + env.cfg.hw.replay_depth;
  endfunction

  // DFI_TIMEOUT of the RDDATA watchdog ("DFI handshake watchdogs"): its condition (read words
  // expected, no dfi_rddata_valid) holds from the first rddata_en of the first dropped burst, or
  // from the cycle after the last dfi_rddata_valid of older reads still returning, until the
  // watchdog fires; fault_ue (the first uncorrectable fault of the case) rises DFI_TMO_RD cycles
  // after the condition's start plus the reporting (at most FAULT_BOUND), and never sooner than
  // DFI_TMO_RD after the first dropped burst.
  task check_rd_timeout(string what, int unsigned n_drop, int unsigned n_ue, int unsigned cnt0);
    bit ok;
    bit [31:0] st;
    int unsigned cnt;
    longint unsigned t_drop, t_cond, r;
    t_drop = env.rd_drop_q[n_drop];
    wait_grow(env.fault_ue_rise_q, n_ue, TMO_RD + FAULT_BOUND + 64, ok);
    if (!ok) begin
      env.error($sformatf(
                "%s: fault_ue did not rise within %0d cycles of the first dropped read burst",
                what,
                TMO_RD + FAULT_BOUND + 64
                ));
    end else begin
      r = env.fault_ue_rise_q[n_ue];
      t_cond = t_drop;
      foreach (env.rdv_last_q[i]) begin
        if (env.rdv_last_q[i] >= t_cond && env.rdv_last_q[i] < r) t_cond = env.rdv_last_q[i] + 1;
      end
      check(r >= t_drop + TMO_RD && r <= t_cond + TMO_RD + FAULT_BOUND, $sformatf(
            "%s: fault_ue %0d cycles after the first dropped read burst, %s %0d to %0d",
            what,
            longint'(r) - longint'(t_drop),
            "DFI_TMO_RD and the reporting:",
            TMO_RD,
            t_cond - t_drop + TMO_RD + FAULT_BOUND
            ));
      note($sformatf(
           "%s: fault_ue %0d cycles after the first dropped read burst, %0d after %s (%s %0d)",
           what,
           r - t_drop,
           r - t_cond,
           "the last read data",
           "DFI_TMO_RD",
           TMO_RD
           ));
    end
    fault_status(st);
    check(st[elb_pkg::ELB_FLT_DFI_TIMEOUT], $sformatf(
          "%s: FAULT_STATUS %08h without DFI_TIMEOUT", what, st));
    rd_reg(REG_WDOG_STATUS, st);
    check(st[5:0] == 6'(1 << elb_pkg::ELB_WDOG_RDDATA), $sformatf(
          "%s: WDOG_STATUS %02h, expected RDDATA (bit %0d) only",
          what,
          st[5:0],
          elb_pkg::ELB_WDOG_RDDATA
          ));
    fault_count(elb_pkg::ELB_FLT_DFI_TIMEOUT, cnt);
    check(cnt == cnt0 + 1, $sformatf(
          "%s: FAULT_CNT[DFI_TIMEOUT] %0d -> %0d, one timeout expected", what, cnt0, cnt));
  endtask

  // The uncorrectable path of step 7 after the timeout: CA_PAR_UE in FAULT_STATUS within
  // ue_bound() of DFI_TIMEOUT (status bits seen by the testbench top), counted once;
  // REPLAY_STATUS.STOPPED 1 and ACTIVE 0. t_stop: the cycle of CA_PAR_UE (or of the give-up).
  task check_ue_path(string what, int unsigned n_dfi, int unsigned n_caue, int unsigned cnt0,
                     output longint unsigned t_stop);
    bit ok;
    bit [31:0] st;
    bit [31:0] rs;
    int unsigned cnt;
    longint unsigned t_dfi, t_ue;
    t_stop = env.vif.core_cycle;
    if (env.flt_set_q[elb_pkg::ELB_FLT_DFI_TIMEOUT].size() <= n_dfi) begin
      env.error($sformatf("%s: the DFI_TIMEOUT status bit was never seen set", what));
      return;
    end
    t_dfi = env.flt_set_q[elb_pkg::ELB_FLT_DFI_TIMEOUT][n_dfi];
    // Waits well beyond the bound, so that a late CA_PAR_UE is told from a missing one.
    wait_grow(env.flt_set_q[elb_pkg::ELB_FLT_CA_PAR_UE], n_caue, 4 * ue_bound() + 200, ok);
    rd_reg(REG_REPLAY_STATUS, rs);
    if (!ok) begin
      env.error($sformatf(
                "%s: no CA_PAR_UE within %0d cycles of DFI_TIMEOUT (bound %0d): %s %08h",
                what,
                env.vif.core_cycle - t_dfi,
                ue_bound(),
                "the lost reads left the alert sequence running, REPLAY_STATUS",
                rs
                ));
      t_stop = env.vif.core_cycle;
      return;
    end
    t_ue   = env.flt_set_q[elb_pkg::ELB_FLT_CA_PAR_UE][n_caue];
    t_stop = t_ue;
    check(t_ue >= t_dfi && t_ue - t_dfi <= ue_bound(), $sformatf(
          "%s: CA_PAR_UE %0d cycles after DFI_TIMEOUT, bound %0d",
          what,
          longint'(t_ue) - longint'(t_dfi),
          ue_bound()
          ));
    note($sformatf(
         "%s: CA_PAR_UE %0d cycles after DFI_TIMEOUT (bound %0d), REPLAY_STATUS %08h",
         what,
         t_ue - t_dfi,
         ue_bound(),
         rs
         ));
    check(
        rs[elb_reg_pkg::ELB_REG_REPLAY_STATUS_STOPPED_LSB] &&
              !rs[elb_reg_pkg::ELB_REG_REPLAY_STATUS_ACTIVE_LSB],
        $sformatf(
        "%s: REPLAY_STATUS %08h after CA_PAR_UE, expected STOPPED 1 and ACTIVE 0", what, rs));
    fault_count(elb_pkg::ELB_FLT_CA_PAR_UE, cnt);
    check(cnt == cnt0 + 1, $sformatf(
          "%s: FAULT_CNT[CA_PAR_UE] %0d -> %0d, one event expected", what, cnt0, cnt));
  endtask

  // Every read burst of the case not answered at the stop: answered now, with all its beats
  // (the scoreboard checks RLAST on the last). Counts those with an SLVERR beat.
  function void check_open_reads(string what, elb_axi_txn open[$]);
    int unsigned n_bad, n_err;
    n_bad = 0;
    n_err = 0;
    foreach (open[i]) begin
      bit slverr;
      slverr = 0;
      for (int unsigned n = 0; n < open[i].rbeats && n < open[i].rresp.size(); n++)
      if (open[i].rresp[n] == RESP_SLVERR) slverr = 1;
      if (slverr) n_err++;
      if (open[i].t_done != 0 && open[i].rbeats == open[i].beats()) continue;
      n_bad++;
      if (n_bad <= 8)
        env.error($sformatf(
                  "%s: %s outstanding at the stop: %0d of %0d beats answered",
                  what,
                  open[i].sprint(),
                  open[i].rbeats,
                  open[i].beats()
                  ));
    end
    check(
        n_bad == 0, $sformatf(
        "%s: %0d of %0d read bursts outstanding at the stop not answered", what, n_bad, open.size()
        ));
    note($sformatf(
         "%s: %0d read bursts outstanding at the stop, all answered; %0d with SLVERR beats",
         what,
         open.size(),
         n_err
         ));
  endfunction

  // Traffic window of a case: 128 KB, at most half of the granules with distinct rank, bank
  // group, bank and granule column (one row of every bank), so that a probe granule with none
  // of the window's can be found.
  function longint unsigned win_span();
    longint unsigned rowset;
    rowset = longint'(env.cfg.hw.num_ranks) * longint'(elb_pkg::num_banks(env.cfg.hw)) *
        (longint'(1) << env.cfg.gcol_w) * longint'(env.cfg.gran_bytes);
    return (rowset / 2 < WIN_MAX) ? rowset / 2 : WIN_MAX;
  endfunction

  // The probe granule of a case: the first granule above the window whose rank, bank group,
  // bank and granule column no granule of the window has (a CA parity injection on a read
  // matches those, any row); 0 when there is none within 1 MB.
  function bit [63:0] probe_addr(bit [63:0] win, longint unsigned span);
    bit used[longint];
    longint m;
    bit [63:0] gb;
    m  = ~(longint'(24'hFF_FFFF) << 8);  // the row field of a granule key cleared
    gb = 64'(env.cfg.gran_bytes);
    for (bit [63:0] a = win; a < win + span; a += gb) used[env.sys_gkey(a)&m] = 1;
    for (bit [63:0] a = win + span; a < win + span + 64'h10_0000; a += gb) begin
      if (!used.exists(env.sys_gkey(a) & m)) return a;
    end
    return 0;
  endfunction

  // Issue cycle of the probe's read column command (port 0, granule a); -1 when it did not issue.
  function longint probe_col(bit [63:0] a);
    foreach (env.col_cycle[i]) begin
      if (!env.col_write[i] && env.col_src[i] == int'(elb_pkg::ELB_SRC_PORT) &&
          env.col_port[i] == 0 && env.col_key[i] == env.sys_gkey(
              a
          ))
        return longint'(env.col_cycle[i]);
    end
    return -1;
  endfunction

  // One case: in_seq = 0 the reads lost under traffic (no sequence running), 1 the reads lost in
  // the replay of a CA parity alert sequence. ok = 0 when the case could not go on.
  task lost_case(string what, bit in_seq, bit [63:0] win, output bit ok);
    elb_traffic_mixw g[DV_MAX_PORTS];
    elb_axi_txn open_rd[$];
    elb_axi_txn probe;
    bit [31:0] st, sched, rmw;
    bit [63:0] pa;
    longint unsigned span;
    int unsigned np, gb, n_cand;
    int unsigned n_alert, n_rise, n_ue, n_ce, n_inj, n_drop, n_dfi, n_caue;
    int unsigned cnt_dfi0, cnt_ue0, n_q, n_part, n_rmw;
    longint unsigned t_fall, t_ws, t_stop, t_start, t_end;
    longint e, c_probe;
    np   = env.cfg.num_ports;
    gb   = env.cfg.gran_bytes;
    span = win_span();
    ok   = 0;
    pa   = probe_addr(win, span);
    if (pa == 0) begin
      env.error($sformatf("%s: no probe granule within 1 MB of the window", what));
      return;
    end
    // Written first: a read of a never-written granule would be an ECC error.
    env.fill(0, win, span);
    env.fill(0, pa, gb);
    clear_faults(32'hFFFF_FFFF);
    wr_reg(REG_WDOG_STATUS, 32'h3F);
    env.wait_core(8);
    check(!env.vif.fault_ue && !env.vif.fault_ce, $sformatf(
          "%s: fault outputs high before the case", what));
    wr_reg(REG_DFI_TMO_RD, TMO_RD);
    fault_count(elb_pkg::ELB_FLT_DFI_TIMEOUT, cnt_dfi0);
    fault_count(elb_pkg::ELB_FLT_CA_PAR_UE, cnt_ue0);
    env.rmw_log_reset();
    env.rmw_log_on = 1;
    stop_txns.delete();
    n_unknown_rd = 0;
    stop_feed = 0;
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "rd_lost", win, span);
      g[p].rd_pct = 50;
      g[p].partial_pct = 30;
      g[p].narrow_pct = 0;
      g[p].max_beats = 8;
      env.axi[p].max_rd_out = IN_FLIGHT_PORT + IN_FLIGHT_PORT / 4;
      env.axi[p].max_wr_out = IN_FLIGHT_PORT;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_mix(pp, g[pp]);
      join_none
    end
    env.wait_core(1500 + $urandom_range(1000));
    n_alert = env.alert_fall_q.size();
    n_rise = env.alert_rise_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    n_inj = env.par_inj_q.size();
    n_drop = env.rd_drop_q.size();
    n_dfi = env.flt_set_q[elb_pkg::ELB_FLT_DFI_TIMEOUT].size();
    n_caue = env.flt_set_q[elb_pkg::ELB_FLT_CA_PAR_UE].size();
    note($sformatf(
         "%s: %0d bursts outstanding, window %0d KB at %0h, probe granule %0h",
         what,
         outstanding(),
         span / 1024,
         win,
         pa
         ));
    // The case needs the controller loaded: more bursts accepted than its pools hold entries.
    check(outstanding() >= env.cfg.hw.rd_pool + env.cfg.hw.wr_pool, $sformatf(
          "%s: %0d bursts outstanding, fewer than the %0d pool entries",
          what,
          outstanding(),
          env.cfg.hw.rd_pool + env.cfg.hw.wr_pool
          ));
    // The probe: a one-granule read of port 0 that no other access touches. in_seq: its RD is
    // the errant command (no read of the window shares its rank, bank and granule column).
    // Otherwise the PHY model loses its data and that of every read of the DROP_CYCLES cycles
    // after it; the window's DRAM content is lost from here (the stop and the recovery start).
    probe = burst(0, 0, pa, gb, 8'h0);
    if (in_seq) begin
      env.inject_parity_rd(env.sys_gkey(pa));
    end else begin
      env.model.lose_window(win, pa + 64'(gb) - win);
      env.drop_rd_gran(pa, DROP_CYCLES);
    end
    stop_txns.push_back(probe);
    env.axi[0].push(probe);
    if (in_seq) begin
      wait_grow(env.alert_fall_q, n_alert, 20000, ok);
      if (!ok) begin
        env.error($sformatf("%s: no ALERT_n after the parity error on the probe's read", what));
        stop_feed = 1;
        return;
      end
      // From the alert on the window's DRAM content is lost (the stop and the recovery start).
      env.model.lose_window(win, pa + 64'(gb) - win);
      t_fall = env.alert_fall_q[n_alert];
      wait_grow(env.alert_rise_q, n_rise, 20000, ok);
      if (!ok) begin
        env.error($sformatf("%s: ALERT_n did not rise again", what));
        stop_feed = 1;
        return;
      end
      // The pulse has ended and the sequence still runs (its replay follows the pulse): no
      // data for the reads of the next DROP_CYCLES cycles, the replayed reads among them.
      t_ws = env.vif.core_cycle;
      env.drop_rd_window(DROP_CYCLES);
      rd_reg(REG_REPLAY_STATUS, st);
      check(st[elb_reg_pkg::ELB_REG_REPLAY_STATUS_ACTIVE_LSB], $sformatf(
            "%s: REPLAY_STATUS %08h after ALERT_n rose: no sequence running", what, st));
      note($sformatf(
           "%s: ALERT_n from %0d to %0d, REPLAY_STATUS %08h; %s %0d",
           what,
           t_fall,
           env.alert_rise_q[n_rise],
           st,
           "no data for the reads issued up to cycle",
           t_ws + DROP_CYCLES
           ));
    end
    // in_seq: only the sequence issues from the alert to its end, so a burst dropped is a
    // replayed read.
    wait_grow(env.rd_drop_q, n_drop, in_seq ? DROP_CYCLES : 20000, ok);
    if (!ok) begin
      env.error($sformatf(
                "%s: no read burst dropped%s",
                what,
                str_if(
                    in_seq, " in the window after ALERT_n rose (no replayed read)", ""
                )
                ));
      stop_feed = 1;
      return;
    end
    if (!in_seq) begin
      t_ws = env.rd_drop_q[n_drop];
      note($sformatf(
           "%s: the probe's read burst lost at %0d, and every read of the %0d cycles %s",
           what,
           t_ws,
           DROP_CYCLES,
           "after it"
           ));
    end
    check_rd_timeout(what, n_drop, n_ue, cnt_dfi0);
    check_ue_path(what, n_dfi, n_caue, cnt_ue0, t_stop);
    // The stop as step 7 gives it: the ALERT_n pulses of the case, no fault_ce, CA_PAR_UE
    // without CA_PAR_CE, issue stopped.
    check_ue_stop(what, n_alert, in_seq ? 1 : 0, n_ue, n_ce);
    foreach (stop_txns[i]) begin
      if (!stop_txns[i].write && stop_txns[i].t_done == 0) open_rd.push_back(stop_txns[i]);
    end
    n_rmw = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_write[i] || env.col_src[i] != int'(elb_pkg::ELB_SRC_RMW)) continue;
      if (env.col_cycle[i] + longint'(alert_window) > (in_seq ? t_fall : t_ws)) n_rmw++;
    end
    // Port reads in the replay buffer at the stop are released with err: SLVERR. Every read
    // issued from the probe's on is in it: in_seq, the errant command and all after it (its
    // ALERT_n comes within ALERT_WINDOW); otherwise the probe never had its fill, so neither it
    // nor any later entry left the buffer. in_seq also every read issued less than ALERT_WINDOW
    // cycles before the alert reached the unit (its input register, one cycle after the pins;
    // one cycle of margin): still in the buffer when its releases stopped.
    c_probe = probe_col(pa);
    check(c_probe >= 0, $sformatf("%s: the probe's read issued no column command", what));
    e = c_probe - 1;
    if (in_seq && longint'(t_fall) + 3 - longint'(alert_window) < e)
      e = longint'(t_fall) + 3 - longint'(alert_window);
    n_cand = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_write[i] || env.col_src[i] != int'(elb_pkg::ELB_SRC_PORT)) continue;
      if (longint'(env.col_cycle[i]) > e && env.col_cycle[i] < t_stop) n_cand++;
    end
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    rd_reg(elb_reg_pkg::ELB_REG_RMW_STATUS_OFFSET, rmw);
    note($sformatf(
         "%s: %0d port reads issued from cycle %0d (the probe's at %0d) to the stop at %0d",
         what,
         n_cand,
         e + 1,
         c_probe,
         t_stop
         ));
    note($sformatf(
         "%s: %0d read bursts unanswered at the stop, %0d %s; SCHED_STATUS %08h, %s %08h",
         what,
         open_rd.size(),
         n_rmw,
         "read-modify-write reads issued from the alert window on",
         sched,
         "RMW_STATUS",
         rmw
         ));
    check(
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] != 0 ||
              sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7] != 0,
        $sformatf("%s: SCHED_STATUS %08h: no request queued at the stop", what, sched));
    // About 5,000 cycles after the reads were lost, traffic still offered: the recovery start.
    t_end = t_ws + 4500 + $urandom_range(1000);
    while (env.vif.core_cycle < t_end) env.wait_core(1);
    stop_feed = 1;
    env.allow_unknown_beats += n_unknown_rd;
    recovery_init(what, 0, t_start, ok);
    if (!ok) return;
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    drain_after_start(what, drain_bound(open_granules(sched)), ok);
    check_queued_writes(what, t_start, -1, n_q, n_part);
    if (!ok) return;
    check_open_reads(what, open_rd);
    check_released_reads(what, (e < 0) ? 0 : longint'(e), t_stop);
    // The probe's beat is among them (one burst and one column command of its granule).
    check(n_rel_chk > 0, $sformatf(
          "%s: no read beat of the replay buffer could be checked for SLVERR", what));
    if (in_seq)
      check(env.par_inj_q.size() > n_inj, $sformatf(
            "%s: the memory model reports no injected parity error", what));
    // The window is written again and random traffic over a part of it is checked.
    env.rmw_log_on = 0;
    env.model.lose_end();
    env.model.clear();
    clear_faults(32'hFFFF_FFFF);
    for (int unsigned p = 0; p < np; p++) begin
      env.axi[p].max_rd_out = 8;
      env.axi[p].max_wr_out = 8;
    end
    checked_traffic(win, 16 * 1024, 40, {what, ": after the recovery"});
    fault_status(st);
    check(st[15:0] == 16'h0, $sformatf("%s: FAULT_STATUS %08h after the checked traffic", what, st
          ));
    wr_reg(REG_DFI_TMO_RD, 0);
    ok = 1;
  endtask

  virtual task run();
    bit ok;
    bit [1:0] cases;
    longint unsigned t0;
    parity_on();
    t0 = env.vif.core_cycle;
    bring_up();
    init_cycles = env.vif.core_cycle - t0;
    wdog = 32'(2 * init_cycles + 4000);
    note($sformatf(
         "bring-up in %0d core cycles; recovery watchdog %0d; stall limit %0d",
         init_cycles,
         wdog,
         stall_limit()
         ));
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    // +DV_RDLOST_CASES=<mask>: bit 0 the reads lost with no sequence running, bit 1 the reads
    // lost in the replay (default both).
    if (!$value$plusargs("DV_RDLOST_CASES=%d", cases)) cases = 3;
    checked_traffic(64'h0040_0000, 16 * 1024, 20, "before the cases");
    if (cases[0]) begin
      lost_case("reads lost under traffic", 0, 64'h0080_0000, ok);
      if (!ok) return;
    end
    if (cases[1]) lost_case("reads lost in the replay", 1, 64'h00A0_0000, ok);
  endtask
endclass
