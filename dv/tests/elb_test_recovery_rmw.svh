// elb_test_recovery_rmw: recovery start from an uncorrectable stop with read-modify-writes in
// flight (safety monitor specification, "Replay sequence", step 7, and "DFI handshake
// watchdogs", RDDATA; init unit specification, "Second start"; transaction scheduler
// specification, "Read-modify-write"). CA parity on, adaptive page policy; every port runs
// random reads and writes in one 16 KB window (10 % of the writes partial, so read-modify-writes
// with port reads of their granules waiting behind them; up to 16 reads and 10 writes
// outstanding per port). Case 1, REPLAY_CTRL.EN = 0: a parity error on the read-modify-write
// read of a partial write seen inserted, so that the replay buffer holds it at the stop. Case 2:
// the PHY model loses the read of a partial write of a granule no other access touches (and
// every read of the 1,000 cycles after it), and the DFI read watchdog (DFI_TMO_RD) declares the
// reads in flight lost. Each case checks the stop as step 7 gives it
// (CA_PAR_UE, fault_ue, no CA_PAR_CE, REPLAY_STATUS.STOPPED, one ALERT_n pulse in case 1 and
// none in case 2), lets 3,000 to 4,500 cycles pass, then software disables the ports, writes
// INIT_CTRL.START, waits for the training-done interrupt and enables the ports again. Then:
// every write queued at the stop issues a column command after the start; the pools drain
// (SCHED_STATUS RD_USED = WR_USED = 0, RMW_STATUS.WAIT = 0) within a bound of one row cycle and
// one read-modify-write per queued granule; every accepted burst is answered, and a port read
// whose column command issued after the errant command (the lost read in case 2) answers
// SLVERR; a watchdog fails the case when no column command, R beat or B comes for the longest
// maintenance pause. The window's DRAM content is lost at the start, so the reference model
// does not check it until it is written again; then random traffic over it passes the scoreboard.
class elb_test_recovery_rmw extends elb_test_recovery_start;
  localparam int unsigned SPAN = 16 * 1024;  // traffic window of a case (bytes)
  elb_axi_txn stop_txns[$];  // every burst of the current case's traffic
  int unsigned n_rel_chk;  // read beats the last check_released_reads checked
  int unsigned feed_depth = 4;  // bursts feed_mix keeps queued per port

  function new(elb_tb_env e);
    super.new(e);
    name = "recovery_rmw";
  endfunction

  // Port p: random reads and writes from g, at most feed_depth bursts queued, until stop_feed;
  // counts the read beats it queues.
  task feed_mix(int unsigned p, elb_traffic_mixw g);
    elb_axi_txn t;
    while (!stop_feed) begin
      while (env.axi[p].pending() < feed_depth && !stop_feed) begin
        t = g.next();
        if (!t.write) n_unknown_rd += t.beats();
        stop_txns.push_back(t);
        env.axi[p].push(t);
      end
      env.wait_core(1);
    end
  endtask

  // Longest pause of the column commands that the refresh and ZQ units can cause while
  // requests wait (core cycles): twice, on every rank, a PREA, a REF and a ZQCS back to back,
  // and 1,024 cycles of margin. A channel without a column command, R beat or B for longer
  // with work left has stopped.
  function int unsigned stall_limit();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = env.cfg.tm;
    return 2 * env.cfg.hw.num_ranks * (cyc(t.rp) + cyc(t.rfc) + cyc(t.zqcs)) + 1024;
  endfunction

  // Drain bound after the ports are enabled again, for n queued granule requests: per request
  // one row cycle (tRC: the requests of one bank served one row at a time) and one
  // read-modify-write (about 28 core cycles from the write's insertion to its merged write's
  // grant, transaction scheduler specification, "Read-modify-write"; 32 taken), stretched by
  // the refresh of every rank (tRFC per rank every tREFI), plus the stall limit.
  function longint unsigned drain_bound(int unsigned n);
    elb_tb_timing_pkg::elb_tb_timing_t t;
    longint unsigned b;
    int unsigned refi;
    t = env.cfg.tm;
    refi = cyc(t.refi);
    b = longint'(n) * longint'(cyc(t.rc) + 32);
    b += (b / longint'(refi) + 1) * longint'(env.cfg.hw.num_ranks * cyc(t.rfc));
    return b + longint'(stall_limit());
  endfunction

  // Granule requests still to serve when the ports are enabled again: the pool entries and
  // every granule of each burst of the case without its response yet.
  function int unsigned open_granules(bit [31:0] sched);
    int unsigned n;
    n = sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] +
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7];
    foreach (stop_txns[i]) begin
      if (stop_txns[i].t_done == 0 && !stop_txns[i].dropped)
        n += (stop_txns[i].beats() * stop_txns[i].bytes_per_beat()) / env.cfg.gran_bytes + 1;
    end
    return n;
  endfunction

  function bit pool_busy(bit [31:0] sched, bit [31:0] rmw);
    return sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] != 0 ||
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7] != 0 ||
        rmw[elb_reg_pkg::ELB_REG_RMW_STATUS_WAIT_LSB+:7] != 0;
  endfunction

  function string ports_str();
    string s;
    s = "";
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
    s = {
      s,
      $sformatf(
          " p%0d:%0dR/%0dW/%0dq", p, env.axi[p].rd_out, env.axi[p].wr_out, env.axi[p].pending()
      )
    };
    return s;
  endfunction

  // From the ports' enable after the start: waits until every burst is answered and the pools
  // and the read-modify-write state are empty (SCHED_STATUS, RMW_STATUS polled every 32
  // cycles). Fails when nothing progresses (column command, R beat or B) for stall_limit()
  // cycles with work left (the channel has stopped), or when the drain takes longer than bound.
  task drain_after_start(string what, longint unsigned bound, output bit ok);
    longint unsigned t_en, t_prog, ncol, nr, nb;
    bit [31:0] sched, rmw;
    ok = 0;
    t_en = env.vif.core_cycle;
    t_prog = t_en;
    ncol = env.n_col_issue;
    nr = env.sb.n_rbeats;
    nb = env.sb.n_b;
    forever begin
      env.wait_core(32);
      rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
      rd_reg(elb_reg_pkg::ELB_REG_RMW_STATUS_OFFSET, rmw);
      if (env.n_col_issue != ncol || env.sb.n_rbeats != nr || env.sb.n_b != nb) begin
        t_prog = env.vif.core_cycle;
        ncol = env.n_col_issue;
        nr = env.sb.n_rbeats;
        nb = env.sb.n_b;
      end
      if (env.idle() && !pool_busy(sched, rmw)) begin
        ok = 1;
        note($sformatf(
             "%s: every burst answered and the pools empty %0d cycles after the ports' enable %s",
             what,
             env.vif.core_cycle - t_en,
             $sformatf(
                 "(bound %0d)", bound
             )
             ));
        env.sb.n_pass++;
        return;
      end
      if (env.vif.core_cycle - t_prog >= longint'(stall_limit())) begin
        env.error($sformatf(
                  {
                    "%s: channel stopped after the recovery start: %s %0d cycles (%s %0d, %s), ",
                    "%s %08h, %s %08h,%s"
                  },
                  what,
                  "no column command, R beat or B for",
                  env.vif.core_cycle - t_prog,
                  "limit",
                  stall_limit(),
                  $sformatf(
                      "%0d cycles after the ports' enable", env.vif.core_cycle - t_en
                  ),
                  "SCHED_STATUS",
                  sched,
                  "RMW_STATUS",
                  rmw,
                  ports_str()
                  ));
        return;
      end
      if (env.vif.core_cycle - t_en > bound) begin
        env.error($sformatf(
                  {
                    "%s: not drained %0d cycles after the ports' enable (bound %0d): ",
                    "%s %08h, %s %08h,%s"
                  },
                  what,
                  env.vif.core_cycle - t_en,
                  bound,
                  "SCHED_STATUS",
                  sched,
                  "RMW_STATUS",
                  rmw,
                  ports_str()
                  ));
        return;
      end
    end
  endtask

  // Every write in the pool at the start (insertions up to t_start minus port write column
  // commands up to t_start, per granule) issues a write column command after t_start. n_q:
  // such writes, n_part: of them partial. must_key >= 0: that granule must be among them.
  task check_queued_writes(string what, longint unsigned t_start, longint must_key,
                           output int unsigned n_q, output int unsigned n_part);
    int ins[longint];
    int part[longint];
    int wr_pre[longint];
    int wr_post[longint];
    int unsigned n_bad;
    n_q = 0;
    n_part = 0;
    n_bad = 0;
    foreach (env.wins_cycle[i]) begin
      if (env.wins_cycle[i] > t_start) continue;
      ins[env.wins_key[i]] = ins.exists(env.wins_key[i]) ? ins[env.wins_key[i]] + 1 : 1;
      if (!env.wins_full[i])
        part[env.wins_key[i]] = part.exists(env.wins_key[i]) ? part[env.wins_key[i]] + 1 : 1;
    end
    foreach (env.col_cycle[i]) begin
      longint k;
      if (!env.col_write[i] || env.col_src[i] != int'(elb_pkg::ELB_SRC_PORT)) continue;
      k = env.col_key[i];
      if (env.col_cycle[i] <= t_start) wr_pre[k] = wr_pre.exists(k) ? wr_pre[k] + 1 : 1;
      else wr_post[k] = wr_post.exists(k) ? wr_post[k] + 1 : 1;
    end
    foreach (ins[k]) begin
      int q, a;
      q = ins[k] - (wr_pre.exists(k) ? wr_pre[k] : 0);
      if (q <= 0) continue;
      n_q += q;
      if (part.exists(k)) n_part++;
      a = wr_post.exists(k) ? wr_post[k] : 0;
      if (a < q) begin
        n_bad++;
        if (n_bad <= 8)
          env.error($sformatf(
                    "%s: %0d write(s) of granule %0h (%s) queued at the start, %0d %s",
                    what,
                    q,
                    k,
                    str_if(
                        part.exists(k), "read-modify-write among them", "full"
                    ),
                    a,
                    "write column command(s) after the new init"
                    ));
      end else env.sb.n_pass++;
    end
    if (n_bad > 8)
      env.error($sformatf("%s: %0d granules with queued writes not issued", what, n_bad));
    if (must_key >= 0) begin
      int q;
      q = (ins.exists(must_key) ? ins[must_key] : 0) -
          (wr_pre.exists(must_key) ? wr_pre[must_key] : 0);
      check(q > 0, $sformatf(
            "%s: the write of the lost read's granule %0h not queued at the start (%0d %s %0d)",
            what,
            must_key,
            ins.exists(
                must_key
            ) ? ins[must_key] : 0,
            "inserted, write column commands before the start:",
            wr_pre.exists(
                must_key
            ) ? wr_pre[must_key] : 0
            ));
    end
    note($sformatf(
         "%s: %0d writes queued at the start (%0d granules with a read-modify-write), %0d %s",
         what,
         n_q,
         n_part,
         n_bad,
         "granules not served after the init"
         ));
  endtask

  // A port read whose column command issued after cycle e (the errant command, or the lost
  // read) and before the stop is in the replay buffer at the stop and is released with err:
  // its granule answers SLVERR. Checked where the granule's read is unambiguous: one burst of
  // the case on that port covers it and one port read column command of the case names it.
  task check_released_reads(string what, longint unsigned e, longint unsigned t_stop);
    int n_txn[longint];
    int n_col[longint];
    int n_in [longint];
    int unsigned n_chk, n_bad;
    n_chk = 0;
    n_bad = 0;
    foreach (env.col_cycle[i]) begin
      longint k;
      if (env.col_write[i] || env.col_src[i] != int'(elb_pkg::ELB_SRC_PORT)) continue;
      k = (longint'(env.col_port[i]) << 56) | env.col_key[i];
      n_col[k] = n_col.exists(k) ? n_col[k] + 1 : 1;
      if (env.col_cycle[i] > e && env.col_cycle[i] < t_stop)
        n_in[k] = n_in.exists(k) ? n_in[k] + 1 : 1;
    end
    foreach (stop_txns[i]) begin
      bit seen[longint];
      if (stop_txns[i].write) continue;
      for (int unsigned n = 0; n < stop_txns[i].beats(); n++) begin
        longint k;
        k = (longint'(stop_txns[i].port) << 56) |
            env.sys_gkey(env.model.gran_of(elb_axi_burst::beat_addr(stop_txns[i], n)));
        if (seen.exists(k)) continue;
        seen[k]  = 1;
        n_txn[k] = n_txn.exists(k) ? n_txn[k] + 1 : 1;
      end
    end
    foreach (stop_txns[i]) begin
      if (stop_txns[i].write) continue;
      for (int unsigned n = 0; n < stop_txns[i].beats(); n++) begin
        longint k;
        k = (longint'(stop_txns[i].port) << 56) |
            env.sys_gkey(env.model.gran_of(elb_axi_burst::beat_addr(stop_txns[i], n)));
        if (!n_in.exists(k) || n_txn[k] != 1 || n_col[k] != 1) continue;
        n_chk++;
        if (n >= stop_txns[i].rresp.size() || stop_txns[i].rresp[n] != RESP_SLVERR) begin
          n_bad++;
          if (n_bad <= 8)
            env.error($sformatf(
                      "%s: %s beat %0d: %s, expected SLVERR (read released at the stop)",
                      what,
                      stop_txns[i].sprint(),
                      n,
                      (n < stop_txns[i].rresp.size()) ? $sformatf(
                          "RRESP %0d", stop_txns[i].rresp[n]
                      ) : "no response"
                      ));
        end else env.sb.n_pass++;
      end
    end
    n_rel_chk = n_chk;
    note($sformatf(
         "%s: %0d read beats released at the stop checked for SLVERR, %0d wrong", what, n_chk, n_bad
         ));
  endtask

  // One case: lost_read = 0 the parity error (REPLAY_CTRL.EN = 0), 1 the lost read of a
  // partial write of granule win + SPAN. ok = 0 when the case could not go on.
  task rmw_stop_case(string what, bit lost_read, bit [63:0] win, output bit ok);
    elb_traffic_mixw g[DV_MAX_PORTS];
    bit [31:0] st, sched, rmw;
    int unsigned np, gb;
    int unsigned n_alert, n_ue, n_ce, n_inj, n_drop, n_col0;
    int unsigned n_q, n_part, n_rmw_buf;
    longint unsigned e, t_stop, t_start, t0;
    longint lost_key;
    bit [63:0] d;
    bit seen;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    d = win + 64'(SPAN);
    lost_key = lost_read ? env.sys_gkey(d) : -1;
    ok = 0;
    // The window is written first (a read of a never-written granule would be an ECC error),
    // then declared lost to the reference model: the stop and the start lose its content.
    env.fill(0, win, SPAN);
    env.model.lose_window(win, SPAN + 4096);
    clear_faults(32'hFFFF_FFFF);
    env.wait_core(8);
    check(!env.vif.fault_ue && !env.vif.fault_ce, $sformatf(
          "%s: fault outputs high before the case", what));
    if (lost_read) wr_reg(REG_DFI_TMO_RD, 16);
    else wr_reg(REG_REPLAY_CTRL, 32'h0 | (32'(3) << 4));
    env.rmw_log_reset();
    env.rmw_log_on = 1;
    stop_txns.delete();
    n_unknown_rd = 0;
    stop_feed = 0;
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "rmw_stop", win, SPAN);
      g[p].rd_pct = 50;
      g[p].partial_pct = 10;
      g[p].narrow_pct = 0;
      g[p].max_beats = 16;
      env.axi[p].max_rd_out = 16;
      env.axi[p].max_wr_out = 10;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_mix(pp, g[pp]);
      join_none
    end
    env.wait_core(1500 + $urandom_range(1000));
    n_alert = env.alert_fall_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    n_inj = env.par_inj_q.size();
    n_drop = env.rd_drop_q.size();
    seen = 0;
    if (!lost_read) begin
      // The parity error goes on the next read of the granule of a partial write seen inserted
      // into the write pool: its read-modify-write read (a port read of the granule inserted
      // after the write waits for it), which is then in the replay buffer at the stop.
      n_col0 = env.wins_cycle.size();
      for (int unsigned k = 0; k < 20000 && !seen; k++) begin
        env.wait_core(1);
        while (n_col0 < env.wins_cycle.size() && !seen) begin
          if (!env.wins_full[n_col0]) begin
            seen = 1;
            env.inject_parity_rd(env.wins_key[n_col0]);
          end
          n_col0++;
        end
      end
      if (seen) wait_grow(env.par_inj_q, n_inj, 20000, seen);
      if (!seen) begin
        env.error($sformatf("%s: no parity error injected on a read-modify-write read", what));
        stop_feed = 1;
        return;
      end
    end else begin
      // A partial write of a granule no other access touches: its only DRAM read is its
      // read-modify-write read, which the PHY model loses, with every read of the 1,000 cycles
      // after it (the PHY returns no read data: the watchdog's reads in flight are lost).
      elb_axi_txn w;
      env.drop_rd_gran(d, 1000);
      w = burst(0, 1, d, gb, 8'h5);
      w.strb[0][0] = 1'b0;
      stop_txns.push_back(w);
      env.axi[0].push(w);
      wait_grow(env.rd_drop_q, n_drop, 20000, seen);
      if (!seen) begin
        env.error($sformatf("%s: the PHY model dropped no read of granule %0h", what, d));
        stop_feed = 1;
        return;
      end
    end
    wait_ue_stop(what, n_alert, ok);
    if (!ok) begin
      stop_feed = 1;
      return;
    end
    check_ue_stop(what, n_alert, lost_read ? 0 : 1, n_ue, n_ce);
    if (lost_read) begin
      fault_status(st);
      check(st[elb_pkg::ELB_FLT_DFI_TIMEOUT], $sformatf(
            "%s: FAULT_STATUS %08h without DFI_TIMEOUT", what, st));
      rd_reg(REG_WDOG_STATUS, st);
      check(st[elb_pkg::ELB_WDOG_RDDATA], $sformatf("%s: WDOG_STATUS %08h without RDDATA", what, st
            ));
    end
    t_stop = (env.fault_ue_rise_q.size() > n_ue) ? env.fault_ue_rise_q[n_ue] : env.vif.core_cycle;
    // The errant command: the injected parity error, or the lost read's column command.
    e = 0;
    if (!lost_read) begin
      check(env.par_inj_q.size() > n_inj, $sformatf(
            "%s: the memory model reports no injected parity error", what));
      if (env.par_inj_q.size() > n_inj) e = env.par_inj_q[n_inj];
    end else begin
      bit found;
      found = 0;
      foreach (env.col_cycle[i]) begin
        if (!found && !env.col_write[i] && env.col_key[i] == lost_key) begin
          e = env.col_cycle[i];
          found = 1;
        end
      end
      check(found, $sformatf("%s: no read of granule %0h issued", what, d));
    end
    // The subject of the case: read-modify-write reads in the replay buffer at the stop (issued
    // from ALERT_WINDOW cycles before the errant command on), their writes not yet issued.
    n_rmw_buf = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_write[i] || env.col_src[i] != int'(elb_pkg::ELB_SRC_RMW)) continue;
      if (env.col_cycle[i] + longint'(alert_window) < e || env.col_cycle[i] > t_stop) continue;
      n_rmw_buf++;
    end
    check(n_rmw_buf > 0, $sformatf(
          "%s: no read-modify-write read issued from %0d cycles before the errant command %s",
          what,
          alert_window,
          "to the stop (the case does not reach its subject)"
          ));
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    rd_reg(elb_reg_pkg::ELB_REG_RMW_STATUS_OFFSET, rmw);
    note($sformatf(
         {
           "%s: errant command at cycle %0d, stop (fault_ue) at %0d; %0d %s; ",
           "SCHED_STATUS %08h, %s %08h"
         },
         what,
         e,
         t_stop,
         n_rmw_buf,
         "read-modify-write reads issued around the error",
         sched,
         "RMW_STATUS",
         rmw
         ));
    check(
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] != 0 ||
              sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7] != 0,
        $sformatf("%s: SCHED_STATUS %08h: no request queued at the stop", what, sched));
    // Some thousands of cycles stopped, traffic still offered, then the recovery start.
    env.wait_core(3000 + $urandom_range(1500));
    stop_feed = 1;
    recovery_init(what, 0, t_start, ok);
    if (!ok) return;
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    t0 = drain_bound(open_granules(sched));
    drain_after_start(what, t0, ok);
    env.allow_unknown_beats += n_unknown_rd;
    check_queued_writes(what, t_start, lost_key, n_q, n_part);
    check(n_part > 0 || lost_read, $sformatf(
          "%s: no read-modify-write queued at the start (the case does not reach its subject)", what
          ));
    if (!ok) return;
    check_released_reads(what, e, t_stop);
    // The window is written again and random traffic over it is checked.
    env.rmw_log_on = 0;
    env.model.lose_end();
    env.model.clear();
    clear_faults(32'hFFFF_FFFF);
    for (int unsigned p = 0; p < np; p++) begin
      env.axi[p].max_rd_out = 8;
      env.axi[p].max_wr_out = 8;
    end
    checked_traffic(win, SPAN, 40, {what, ": after the recovery"});
    fault_status(st);
    check(
        st[elb_pkg::ELB_FLT_CA_PAR_UE] == 0 && st[elb_pkg::ELB_FLT_CA_PAR_CE] == 0 &&
              st[elb_pkg::ELB_FLT_ECC_UE] == 0,
        $sformatf("%s: FAULT_STATUS %08h after the checked traffic", what, st));
    if (lost_read) wr_reg(REG_DFI_TMO_RD, 0);
    else wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
    ok = 1;
  endtask

  virtual task run();
    bit ok;
    bit [1:0] cases;
    longint unsigned t0;
    parity_on();
    env.cfg.page_policy = 2;  // adaptive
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
    // +DV_RMW_CASES=<mask>: bit 0 the parity stop, bit 1 the lost read (default both).
    if (!$value$plusargs("DV_RMW_CASES=%d", cases)) cases = 3;
    checked_traffic(64'h0040_0000, 16 * 1024, 20, "before the stop");
    if (cases[0]) begin
      rmw_stop_case("parity stop", 0, 64'h0080_0000, ok);
      if (!ok) return;
    end
    if (cases[1]) rmw_stop_case("lost read", 1, 64'h00A0_0000, ok);
  endtask
endclass
