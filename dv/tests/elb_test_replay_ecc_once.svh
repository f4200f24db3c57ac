// elb_test_replay_ecc_once: a read replayed by a CA parity alert reports its ECC result once
// (doc/registers.rst, "Patrol scrubber": SCRUB_GRANULES counts results, SCRUB_CE corrected
// results, a scrub read's error is counted once by FAULT_CNT and ECC_CNT; doc/units/ecc.rst,
// "Counting of scrub errors"; doc/units/safety.rst, "Replay sequence" and "Read data inside the
// window": the replayed read's data is the one delivered). CA parity on at the speed bin's
// lowest parity latency, ALERT_WINDOW random in 12 to 24. Device parity errors come from the
// PHY model on the first command from 16 to 48 nCK after a read's RD (the read's data may then
// reach the decoder before the alert while the read is still in the window), at most one every
// 150 to 400 core cycles and only once the previous sequence has ended (REPLAY_STATUS.ACTIVE 0).
// Expected results come from DRAM: a read's granule is classified from its stored word (the
// testbench's SECDED) when the read starts. The one case DRAM leaves open: a replayed read
// whose own write-back reached DRAM before the alert reads the corrected word again, so its
// kept result may be clean; such reads (corrected granule at their start, their RD in the DFI
// log within the alert window before an alert, the granule clean at that alert) are counted
// apart and widen the expected range.
// 1. The same alerts after port reads: 48 granules, each written, then given one flipped data
//    bit, each read once (one granule) from a random port, 4 to 40 core cycles apart: the data
//    are checked by the scoreboard; FAULT_CNT[ECC_CE] and ECC_CNT[CE] grow by 48 (less the open
//    reads at most).
// 2. The patrol scrubber over 64 consecutive granules of one row, each with one flipped data
//    bit, SCRUB_INTERVAL random in 8 to 12, no port traffic, for at least two passes and twelve
//    alerts. SCRUB_GRANULES must equal the scrub reads taken; SCRUB_CE and the increments of
//    FAULT_CNT[ECC_CE] and ECC_CNT[CE] the corrected ones (less the open reads at most); SCRUB_UE
//    and FAULT_CNT[ECC_UE] 0; no assertion fires; every granule is stored clean at the end.
class elb_test_replay_ecc_once extends elb_test_ecc_base;
  int unsigned alert_window;
  int unsigned dist_min;
  int unsigned dist_max;
  // Shared with the forked processes (class members, not task locals)
  bit inj_stop;
  bit inj_done;
  int unsigned n_alert;
  bit mon_on;
  int unsigned n_take;
  bit [63:0] scrub_g[$];
  // Reads started: granule, core cycle, corrected when started, left open by an alert
  bit [63:0] trk_g[$];
  longint unsigned trk_t[$];
  bit trk_ce[$];
  bit trk_open[$];

  function new(elb_tb_env e);
    super.new(e, "replay_ecc_once");
  endfunction

  task cnt(bit [11:0] a, output bit [31:0] v);
    env.fw.rd(a, v);
  endtask

  task fault_cnt(int unsigned cls, output bit [31:0] v);
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * cls), v);
  endtask

  // Stored class of each granule of ga[] in one core cycle: 0 clean, 1 corrected, 2 UE.
  task peek_classes(bit [63:0] ga[$], output int unsigned cls[$]);
    elb_mem_cmd c[$];
    cls.delete();
    foreach (ga[i]) begin
      elb_mem_cmd m = new(elb_mem_cmd::MEM_PEEK_GRAN);
      env.gran_cmd_args(m, ga[i]);
      c.push_back(m);
      env.mem_q.push_back(m);
    end
    foreach (c[i]) while (!c[i].done) env.wait_core(1);
    foreach (c[i]) begin
      elb_ref_secded::gran_dec_t r;
      bit [63:0] d[8];
      r = env.secded().decode_gran(c[i].beats, env.pack_addr(ga[i]), d);
      cls.push_back(r.ue ? 2 : ((r.nz != 0) ? 1 : 0));
    end
  endtask

  // A read of ga starts now, its granule of class cls (0, 1, 2).
  function void track(bit [63:0] ga, int unsigned cls);
    trk_g.push_back(ga);
    trk_t.push_back(env.vif.core_cycle);
    trk_ce.push_back(cls == 1);
    trk_open.push_back(0);
  endfunction

  function int unsigned n_open();
    int unsigned n;
    n = 0;
    foreach (trk_open[i]) if (trk_open[i]) n++;
    return n;
  endfunction

  // The DFI event log holds an RD or RDA of granule ga in cycles [c0, c1].
  function bit rd_in_log(bit [63:0] ga, longint unsigned c0, longint unsigned c1);
    int unsigned rank, bg, ba, row, gcol;
    env.cfg.dram_addr(ga, rank, bg, ba, row, gcol);
    for (int i = int'(env.dfi_ev.size()) - 1; i >= 0; i--) begin
      elb_dfi_ev e;
      e = env.dfi_ev[i];
      if (e.cycle < c0) break;
      if (e.cycle > c1) continue;
      if ((e.kind == elb_dfi_ev::EV_RD || e.kind == elb_dfi_ev::EV_RDA) && e.rank == rank &&
          e.bg == bg && e.ba == ba && (e.addr & 'h3F8) == ((gcol * 8) & 'h3F8))
        return 1;
    end
    return 0;
  endfunction

  // At an alert seen in cycle a: a read of a corrected granule whose RD lies within the alert
  // window (plus two cycles) before a is replayed; if its granule is clean now, its own
  // write-back reached DRAM before the alert and the replay reads the corrected word: open.
  task mark_open(longint unsigned a);
    bit [63:0] ga[$];
    int unsigned idx[$];
    int unsigned cls[$];
    longint unsigned c0;
    c0 = (a > longint'(alert_window + 2)) ? a - longint'(alert_window + 2) : 0;
    foreach (trk_g[i]) begin
      if (trk_ce[i] && !trk_open[i] && trk_t[i] <= a && rd_in_log(trk_g[i], c0, a)) begin
        ga.push_back(trk_g[i]);
        idx.push_back(i);
      end
    end
    if (ga.size() == 0) return;
    peek_classes(ga, cls);
    foreach (cls[k]) if (cls[k] == 0) trk_open[idx[k]] = 1;
  endtask

  // Parity errors while inj_stop is low (see the header). Only this task uses the APB while it
  // runs; it ends after the sequence of an armed error, so no error stays armed.
  task injector(string what);
    int unsigned scan;
    inj_done = 0;
    while (!inj_stop) begin
      int unsigned gap, w, k, na;
      longint unsigned c_rd;
      bit found, ok;
      bit [31:0] st;
      gap = $urandom_range(400, 150);
      for (k = 0; k < gap && !inj_stop; k++) env.wait_core(1);
      if (inj_stop) break;
      // The next RD (or RDA) on the DFI from now.
      scan = env.dfi_ev.size();
      found = 0;
      k = 0;
      while (!found && !inj_stop && k < 20000) begin
        while (scan < env.dfi_ev.size() && !found) begin
          int unsigned kd;
          kd = env.dfi_ev[scan].kind;
          if (kd == elb_dfi_ev::EV_RD || kd == elb_dfi_ev::EV_RDA) begin
            found = 1;
            c_rd  = env.dfi_ev[scan].cycle;
          end
          scan++;
        end
        if (!found) begin
          env.wait_core(1);
          k++;
        end
      end
      if (!found) break;
      // 16 to 48 nCK after it, in core cycles of the DFI ratio.
      w = $urandom_range(48, 16) / env.cfg.hw.dfi_ratio;
      while (env.vif.core_cycle + 1 < c_rd + longint'(w)) env.wait_core(1);
      na = env.alert_fall_q.size();
      env.inject_parity_cmd("any", 1);
      k = 0;
      while (env.alert_fall_q.size() <= na && k < 20000) begin
        env.wait_core(1);
        k++;
      end
      if (env.alert_fall_q.size() <= na) begin
        env.error($sformatf("%s: no ALERT_n after the armed parity error", what));
        break;
      end
      mark_open(env.alert_fall_q[na]);
      begin
        int unsigned dd;
        dd = int'(env.alert_fall_q[na] - c_rd);
        if (n_alert == 0 || dd < dist_min) dist_min = dd;
        if (n_alert == 0 || dd > dist_max) dist_max = dd;
      end
      n_alert++;
      ok = 0;
      for (int unsigned p = 0; p < 400 && !ok; p++) begin
        env.fw.rd(elb_reg_pkg::ELB_REG_REPLAY_STATUS_OFFSET, st);
        ok = !st[0];
      end
      check(ok, $sformatf("%s: REPLAY_STATUS %08h: sequence did not end", what, st));
      check(!st[1], $sformatf("%s: REPLAY_STATUS %08h: issue stopped after one alert", what, st));
      if (!ok || st[1]) break;
    end
    inj_done = 1;
  endtask

  // A count that must equal n_ce, or lie in [n_ce - n_op, n_ce] with open reads.
  function void check_count(string what, string name, bit [31:0] got, int unsigned n_ce,
                            int unsigned n_op);
    check(got <= n_ce && got + n_op >= n_ce, $sformatf(
          "%s: %s %0d for %0d corrected reads (%0d of them open: replayed after their own %s)",
          what,
          name,
          got,
          n_ce,
          n_op,
          "write-back"
          ));
  endfunction

  task port_part(bit [63:0] base);
    int unsigned np, gb, n, n_op;
    bit [31:0] f_ce0, f_ce1, f_ue0, f_ue1, e_ce0, e_ce1;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    n  = 48;
    env.fill(0, base, 64'(n) * 64'(gb));
    settle();
    for (int unsigned i = 0; i < n; i++) plant(gaddr(base, i), $urandom_range(7), '{rand_bit(0)});
    fault_cnt(elb_pkg::ELB_FLT_ECC_CE, f_ce0);
    fault_cnt(elb_pkg::ELB_FLT_ECC_UE, f_ue0);
    cnt(elb_reg_pkg::ELB_REG_ECC_CNT_OFFSET, e_ce0);
    trk_g.delete();
    trk_t.delete();
    trk_ce.delete();
    trk_open.delete();
    n_alert  = 0;
    inj_stop = 0;
    fork
      injector("port reads");
      begin
        for (int unsigned i = 0; i < n; i++) begin
          int unsigned p;
          p = $urandom_range(np - 1);
          track(gaddr(base, i), 1);
          env.axi[p].push(burst(p, 0, gaddr(base, i), gb, 8'(i)));
          env.wait_core($urandom_range(40, 4));
        end
        inj_stop = 1;
      end
    join
    settle();
    fault_cnt(elb_pkg::ELB_FLT_ECC_CE, f_ce1);
    fault_cnt(elb_pkg::ELB_FLT_ECC_UE, f_ue1);
    cnt(elb_reg_pkg::ELB_REG_ECC_CNT_OFFSET, e_ce1);
    n_op = n_open();
    note($sformatf(
         "port reads: %0d corrected reads (%0d open), %0d alerts (RD to ALERT_n %0d to %0d %s",
         n,
         n_op,
         n_alert,
         dist_min,
         dist_max,
         $sformatf(
             "cycles); FAULT_CNT[ECC_CE] +%0d, ECC_CNT[CE] +%0d", f_ce1 - f_ce0, e_ce1 - e_ce0
         )
         ));
    check(n_alert >= 1, "port reads: no alert came");
    check_count("port reads", "FAULT_CNT[ECC_CE] increment", f_ce1 - f_ce0, n, n_op);
    check_count("port reads", "ECC_CNT[CE] increment", e_ce1 - e_ce0, n, n_op);
    check(f_ue1 == f_ue0, $sformatf("port reads: FAULT_CNT[ECC_UE] +%0d", f_ue1 - f_ue0));
    for (int unsigned i = 0; i < n; i++) check_stored_clean(gaddr(base, i), "port reads, end");
  endtask

  task scrub_part();
    bit [63:0] g[$];
    int unsigned np, gb, ivl, n_ce, n_ue, n_op, target_alerts;
    bit [31:0] grans, ce, ue, f_ce0, f_ce1, f_ue0, f_ue1, e_ce0, e_ce1;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    for (int unsigned c = 0; c < 64; c++) g.push_back(sys_addr(0, 1, 2, 5, c));
    foreach (g[i]) env.axi[i%np].push(burst(i % np, 1, g[i], gb, 8'(i)));
    settle();
    foreach (g[i]) plant(g[i], $urandom_range(7), '{rand_bit(0)});
    scrub_g = g;
    fault_cnt(elb_pkg::ELB_FLT_ECC_CE, f_ce0);
    fault_cnt(elb_pkg::ELB_FLT_ECC_UE, f_ue0);
    cnt(elb_reg_pkg::ELB_REG_ECC_CNT_OFFSET, e_ce0);
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_CTRL_OFFSET, 32'h1);
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_START_OFFSET, 32'(env.pack_addr(g[0])));
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_END_OFFSET, 32'(env.pack_addr(g[63])));
    env.scrub_off_c.delete();
    env.scrub_take_c.delete();
    env.scrub_done_c.delete();
    env.scrub_free.delete();
    env.scrub_log_on = 1;
    trk_g.delete();
    trk_t.delete();
    trk_ce.delete();
    trk_open.delete();
    ivl = $urandom_range(12, 8);
    n_take = 0;
    n_alert = 0;
    target_alerts = 12;
    inj_stop = 0;
    inj_done = 0;
    mon_on = 1;
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, ivl);
    fork
      // Every scrub read taken, classified from the stored word of its granule (the walk starts
      // at SCRUB_START when the scrubber is turned on).
      while (mon_on) begin
        if (env.scrub_take_c.size() > n_take) begin
          int unsigned cls[$];
          bit [63:0] one[$];
          one.push_back(scrub_g[n_take%64]);
          peek_classes(one, cls);
          track(scrub_g[n_take%64], cls[0]);
          n_take++;
        end else env.wait_core(1);
      end
    join_none
    fork
      injector("scrub");
      begin
        while (!(n_take >= 128 && n_alert >= target_alerts) && !inj_done && n_take < 2000)
        env.wait_core(1);
        inj_stop = 1;
      end
    join
    note($sformatf("scrub: stopping after %0d scrub reads taken and %0d alerts", n_take, n_alert));
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, 0);
    // Reads taken while the stop was written are classified too.
    env.wait_core(20);
    mon_on = 0;
    wait fork;
    settle();
    env.scrub_log_on = 0;
    check(env.scrub_take_c.size() == n_take, $sformatf(
          "scrub: %0d reads taken, %0d classified", env.scrub_take_c.size(), n_take));
    n_ce = 0;
    n_ue = 0;
    foreach (trk_ce[i]) if (trk_ce[i]) n_ce++;
    n_op = n_open();
    cnt(elb_reg_pkg::ELB_REG_SCRUB_GRANULES_OFFSET, grans);
    cnt(elb_reg_pkg::ELB_REG_SCRUB_CE_OFFSET, ce);
    cnt(elb_reg_pkg::ELB_REG_SCRUB_UE_OFFSET, ue);
    fault_cnt(elb_pkg::ELB_FLT_ECC_CE, f_ce1);
    fault_cnt(elb_pkg::ELB_FLT_ECC_UE, f_ue1);
    cnt(elb_reg_pkg::ELB_REG_ECC_CNT_OFFSET, e_ce1);
    note($sformatf(
         "scrub: interval %0d, ALERT_WINDOW %0d, %0d alerts (RD to ALERT_n %0d to %0d cycles): %s",
         ivl,
         alert_window,
         n_alert,
         dist_min,
         dist_max,
         $sformatf(
             "%0d reads taken, %0d corrected (%0d open); SCRUB_GRANULES %0d, SCRUB_CE %0d, %s",
             n_take,
             n_ce,
             n_op,
             grans,
             ce,
             $sformatf(
                 "SCRUB_UE %0d, FAULT_CNT[ECC_CE] +%0d, ECC_CNT[CE] +%0d",
                 ue,
                 f_ce1 - f_ce0,
                 e_ce1 - e_ce0
             )
         )
         ));
    check(n_alert >= 1, "scrub: no alert came");
    check(grans == n_take, $sformatf(
          "scrub: SCRUB_GRANULES %0d for %0d scrub reads taken", grans, n_take));
    check_count("scrub", "SCRUB_CE", ce, n_ce, n_op);
    check_count("scrub", "FAULT_CNT[ECC_CE] increment", f_ce1 - f_ce0, n_ce, n_op);
    check_count("scrub", "ECC_CNT[CE] increment", e_ce1 - e_ce0, n_ce, n_op);
    check(f_ce1 - f_ce0 == ce, $sformatf(
          "scrub: SCRUB_CE %0d, FAULT_CNT[ECC_CE] +%0d: not the same results", ce, f_ce1 - f_ce0));
    check(ue == 0, $sformatf("scrub: SCRUB_UE %0d, no uncorrectable granule", ue));
    check(f_ue1 == f_ue0, $sformatf("scrub: FAULT_CNT[ECC_UE] +%0d", f_ue1 - f_ue0));
    foreach (g[i]) check_stored_clean(g[i], "scrub, at the end");
    foreach (g[i]) env.axi[i%np].push(burst(i % np, 0, g[i], gb));
    finish();
  endtask

  virtual task run();
    env.cfg.tm.pl = (env.cfg.tm.tck_ps >= 938) ? 4 : 6;
    env.reload_timing();
    bring_up();
    alert_window = $urandom_range(24, 12);
    env.fw.wr(elb_reg_pkg::ELB_REG_ALERT_WINDOW_OFFSET, alert_window);
    note($sformatf("CA parity on, PL = %0d nCK, ALERT_WINDOW %0d", env.cfg.tm.pl, alert_window));
    env.dfi_log_on = 1;
    port_part(64'h0007_0000);
    env.dfi_ev.delete();
    scrub_part();
    env.dfi_log_on = 0;
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 0, "end");
  endtask
endclass
