// elb_test_wr_crc_rate: write column rate with DDR4 write CRC on (DFI interface specification,
// "Write CRC and the 10-UI burst"; command scheduler specification, "Write bursts with CRC").
// Firmware turns write CRC on (DFI_CTRL.WR_CRC_EN, MR2 A12, DM off). Rank 0, one row per bank,
// written once, then several ports write 256-byte bursts over every bank group, so that under
// the open page policy every write is a row hit to alternating bank groups: a 10-UI burst takes 5
// nCK on DQ, so writes must follow each other every 5 nCK on any DFI phase: 4 of 5 core cycles in
// vision_main, 2 of 5 in dashcam_lite. From the DFI event log, in DRAM clocks (core cycle * R +
// phase), over a window of at least min_wr writes: every write-to-write distance of rank 0 is at
// least 5 nCK; a distance above 5 nCK is a lost slot when, 5 nCK after the previous write, a
// write was queued (inserted into the write pool at least ins_lag core cycles before) to a bank
// group whose last write was at least tCCD_L + 1 core cycle back (the specification's same-group
// distance with CRC), else port-limited; distances that hold or follow within tRCD a row or
// maintenance command of the rank (refresh closing and reopening) are excluded. The rate over the
// distances left is printed against one per 5 nCK with its make target; a lost slot fails. The
// device model checks every write's CRC (no mismatch allowed) and the timing of every burst; the
// scoreboard checks the region read back at the end.
class elb_test_wr_crc_rate extends elb_test_base;
  int unsigned min_wr = 2000;  // writes the window must hold
  int unsigned warm = 600;  // core cycles of traffic before the window opens
  int unsigned ins_lag = 10;  // insertion to queued for a slot (as col_rate)
  int unsigned row_sel = 5;  // the row of every bank of the run
  int unsigned max_show = 8;  // lost slots printed

  function new(elb_tb_env e);
    super.new(e, "wr_crc_rate");
  endfunction

  function int unsigned nbank_rank();
    return env.cfg.hw.num_bg * env.cfg.hw.banks_per_bg;
  endfunction

  static function bit is_wr(int unsigned k);
    return k == elb_dfi_ev::EV_WR || k == elb_dfi_ev::EV_WRA;
  endfunction

  static function bit is_col(int unsigned k);
    return is_wr(k) || k == elb_dfi_ev::EV_RD || k == elb_dfi_ev::EV_RDA;
  endfunction

  // Slot analysis of the window [w0, w1) over the DFI and write-insertion logs (header).
  function void analyse(longint unsigned w0, longint unsigned w1);
    int unsigned ratio, nbg;
    longint wp[$];  // write positions (nCK) of rank 0, in order
    int unsigned wbg[$];
    longint wcyc[$];
    longint rowp[$];  // positions of row and maintenance commands of rank 0
    longint ins_c[$];
    int unsigned ins_g[$];
    int pend[];
    longint last_bg[];
    int unsigned ii, ri;
    int unsigned n_win, n_incl, n_lost, n_port, n_excl, n_min_err;
    int unsigned h5, h6, h8;
    longint sum_incl;
    longint rcd_nck, same_bg_nck;
    ratio = env.cfg.hw.dfi_ratio;
    nbg = env.cfg.hw.num_bg;
    rcd_nck = longint'(env.cfg.tm.rcd + env.cfg.tm.al);
    // Same-bank-group write distance with CRC: tCCD_L + 1 core cycle (command scheduler
    // specification, "Timing model").
    same_bg_nck = longint'(((env.cfg.tm.ccd_l + ratio - 1) / ratio + 1) * ratio);
    if (env.dfi_ev_lost != 0)
      env.error($sformatf("%0d DFI events lost from the log", env.dfi_ev_lost));
    foreach (env.dfi_ev[i]) begin
      elb_dfi_ev e = env.dfi_ev[i];
      longint p;
      if (e.rank != 0 || e.kind >= elb_dfi_ev::EV_RESET_N) continue;
      p = longint'(e.cycle) * longint'(ratio) + longint'(e.phase);
      if (is_wr(e.kind)) begin
        wp.push_back(p);
        wbg.push_back(e.bg);
        wcyc.push_back(longint'(e.cycle));
      end else if (is_col(e.kind)) begin
        env.error($sformatf("a read in the write run: %s", e.sprint()));
      end else begin
        rowp.push_back(p);
      end
    end
    foreach (env.wins_cycle[i]) begin
      ins_c.push_back(longint'(env.wins_cycle[i]));
      ins_g.push_back(int'((env.wins_key[i] >> 36) & 3));
    end
    pend = new[nbg];
    last_bg = new[nbg];
    foreach (pend[g]) begin
      pend[g] = 0;
      last_bg[g] = -1000;
    end
    ii = 0;
    ri = 0;
    n_win = 0;
    n_incl = 0;
    n_lost = 0;
    n_port = 0;
    n_excl = 0;
    n_min_err = 0;
    h5 = 0;
    h6 = 0;
    h8 = 0;
    sum_incl = 0;
    foreach (wp[i]) begin
      longint slot;
      longint slot_cyc;
      longint d;
      bit excl;
      // The write i issues: its bank group's queue shrinks, its time is recorded.
      while (ii < ins_c.size() && ins_c[ii] + longint'(ins_lag) <= wcyc[i]) begin
        pend[ins_g[ii]]++;
        ii++;
      end
      pend[wbg[i]]--;
      last_bg[wbg[i]] = wp[i];
      if (wcyc[i] < longint'(w0) || wcyc[i] >= longint'(w1)) continue;
      n_win++;
      if (i + 1 >= wp.size()) break;
      d = wp[i+1] - wp[i];
      if (d < 5) begin
        n_min_err++;
        if (n_min_err <= 4)
          env.error(
              $sformatf(
              "writes %0d nCK apart at nCK %0d and %0d: a 10-UI burst needs 5", d, wp[i], wp[i+1]));
      end
      // Excluded: a row or maintenance command from tRCD before this write to the next write.
      while (ri < rowp.size() && rowp[ri] < wp[i] - rcd_nck) ri++;
      excl = (ri < rowp.size() && rowp[ri] <= wp[i+1]);
      if (excl) begin
        n_excl++;
        continue;
      end
      n_incl++;
      sum_incl += d;
      if (d == 5) h5++;
      else if (d < 8) h6++;
      else h8++;
      if (d <= 5) continue;
      // The slot 5 nCK after this write: was a write queued to a bank group allowed there?
      slot = wp[i] + 5;
      slot_cyc = slot / longint'(ratio);
      begin
        int unsigned k;
        bit q_ok;
        int cand;
        int unsigned pend_at[];
        pend_at = new[nbg];
        foreach (pend_at[g]) pend_at[g] = (pend[g] > 0) ? pend[g] : 0;
        k = ii;
        while (k < ins_c.size() && ins_c[k] + longint'(ins_lag) <= slot_cyc) begin
          pend_at[ins_g[k]]++;
          k++;
        end
        q_ok = 0;
        cand = -1;
        for (int unsigned g = 0; g < nbg; g++) begin
          if (pend_at[g] > 0 && slot - last_bg[g] >= same_bg_nck) begin
            q_ok = 1;
            cand = int'(g);
          end
        end
        if (q_ok) begin
          n_lost++;
          if (n_lost <= max_show)
            env.error($sformatf(
                      "lost write slot at nCK %0d (core cycle %0d): %0d writes queued to bank %s %0d",
                      slot,
                      slot_cyc,
                      pend_at[cand],
                      "group",
                      cand
                      ));
        end else begin
          n_port++;
        end
      end
    end
    if (n_win < min_wr)
      env.error($sformatf("the window holds %0d writes of rank 0, fewer than %0d", n_win, min_wr));
    else env.sb.n_pass++;
    if (n_incl == 0) begin
      env.error("no write-to-write distance outside the refresh spans");
      return;
    end
    if (n_min_err == 0 && n_lost == 0) env.sb.n_pass++;
    note($sformatf(
         "%0d writes in the window; %0d distances counted: %0d at 5 nCK, %0d at 6 or 7, %0d at %s",
         n_win,
         n_incl,
         h5,
         h6,
         h8,
         "8 or more"
         ));
    note($sformatf(
         "%0d distances excluded (refresh spans); %0d lost slots, %0d port-limited",
         n_excl,
         n_lost,
         n_port
         ));
    env.perf.target("write column rate with CRC, alternate bank groups",
                    real'(n_incl) * real'(ratio) / real'(sum_incl), real'(ratio) / 5.0, 1,
                    "cmd/cycle", $sformatf(
                    "one per 5 nCK (%0d of 5 core cycles); mean distance %0.3f nCK over %0d %s",
                    ratio,
                    real'(sum_incl) / real'(n_incl),
                    n_incl,
                    "distances outside the refresh spans"
                    ));
    if (n_port != 0)
      note($sformatf(
           "%0d slots without a queued write to an allowed bank group (port-limited)", n_port));
  endfunction

  virtual task run();
    bit [63:0] base;
    longint unsigned bytes;
    longint unsigned w0, w1;
    int unsigned np, n;
    int st[7];
    int unsigned run_w[$];
    int unsigned run_why[$];
    int unsigned n_wr_log;
    bit ok;
    elb_traffic g[DV_MAX_PORTS];
    elb_traffic_raster rg;
    env.cfg.set_wr_crc(1);
    np = (env.cfg.num_ports >= 4) ? 4 : env.cfg.num_ports;
    for (int unsigned p = 0; p < np; p++) env.cfg.wr_quota_port[p] = env.cfg.hw.wr_pool / np;
    // As col_rate: refresh postponement 1 and no pull-in, so that the window holds REFs.
    env.cfg.ref_postpone = 1;
    env.cfg.ref_pullin   = 0;
    bring_up();
    bytes = longint'(env.cfg.gran_bytes) * nbank_rank() * (longint'(1) << env.cfg.gcol_w);
    base  = sys_addr(0, 0, 0, row_sel, 0);
    for (longint unsigned a = 0; a < bytes; a += env.cfg.gran_bytes) begin
      int unsigned rank, bgi, ba, row, gcol;
      env.cfg.dram_addr(base + a, rank, bgi, ba, row, gcol);
      if (rank != 0 || row != row_sel) begin
        env.error($sformatf(
                  "address %h is not in row %0d of rank 0 under the map", base + a, row_sel));
        return;
      end
    end
    // Every granule written once, so that the read-back knows all of them.
    if (env.cfg.num_ports > 1) begin
      fork
        env.fill(0, base, bytes / 2, 4096);
        env.fill(1, base + bytes / 2, bytes / 2, 4096);
      join
    end else begin
      env.fill(0, base, bytes, 4096);
    end
    env.wait_core(1500);
    n = min_wr * 5 / env.cfg.hw.dfi_ratio + 2 * env.perf.refi_cycles() + 1000;
    for (int unsigned p = 0; p < np; p++) begin
      rg = new(env.cfg, p, "bank_groups_wr", 1, base, 4096, int'(bytes / 4096), 4096);
      rg.burst_bytes = 256;
      rg.y = p * rg.lines / np;
      rg.id_lo = 0;
      rg.id_hi = 3;
      g[p] = rg;
      env.axi[p].max_wr_out = 16;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    env.dfi_ev.delete();
    env.dfi_ev_max  = 1 << 22;
    env.dfi_ev_lost = 0;
    env.rmw_log_reset();
    env.dfi_log_on = 1;
    env.rmw_log_on = 1;
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 8);
      join_none
    end
    env.wait_core(warm);
    w0 = env.vif.core_cycle;
    env.wait_core(n);
    w1 = env.vif.core_cycle;
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    env.drain(50000, ok);
    env.wait_core(200);
    env.dfi_log_on = 0;
    env.rmw_log_on = 0;
    note($sformatf("window of %0d core cycles, %0d ports writing", w1 - w0, np));
    analyse(w0, w1);
    // Every write's CRC checked by the device model, none failed.
    n_wr_log = 0;
    foreach (env.dfi_ev[i]) if (is_wr(env.dfi_ev[i].kind)) n_wr_log++;
    env.crc_stats(st, run_w, run_why);
    note($sformatf(
         "device model: %0d write bursts checked with CRC, %0d mismatches; %0d writes in the log",
         st[0],
         st[1],
         n_wr_log
         ));
    if (st[0] < n_wr_log || n_wr_log == 0)
      env.error($sformatf(
                "%0d write bursts checked with CRC, %0d writes issued in the run", st[0], n_wr_log
                ));
    else if (st[1] != 0) env.error($sformatf("%0d CRC mismatches without any injection", st[1]));
    else env.sb.n_pass++;
    if (run_w.size() != 0)
      env.error($sformatf("%0d ALERT_n pulses without any injection", run_w.size()));
    // Read back what the run wrote.
    rg = new(env.cfg, 0, "read_back", 0, base, 4096, int'(bytes / 4096), 4096);
    rg.burst_bytes = 256;
    rg.limit = int'(bytes / 256);
    env.feed(0, rg, 8);
    finish();
  endtask
endclass
