// elb_test_ref_trc: REF and self-refresh entry at least tRC after the rank's last ACT (DDR4
// standard, tRC: ACT to ACT or REF command period). A legal, slower timing set in which tRC is
// longer than tRAS + tRP (DDR4-3200: tRAS 52 to 60 nCK, tRP 24 or 28, tRC = tRAS + tRP + 8 to
// 16; DDR4-1600: tRAS 28 to 32, tRP 12 or 14, tRC = tRAS + tRP + 4 to 8), REF_CTRL.POSTPONE 1 so
// that refreshes come urgent into open rows, and random row-missing traffic from every port on
// both ranks for about eight tREFI; then every rank into self-refresh on its idle timer and
// back. The device model checks tRC before every REF and self-refresh entry (with every other
// timing rule). Refresh keeps up under the traffic as the refresh unit's specification states
// ("Refresh per rank", "Interval start and stagger": urgency at P = max(1, POSTPONE) on the
// device's count, whose intervals are the device's, so that the urgent refresh reaches the device
// before a further refresh is due): the device model's refresh debt stays at most P in every
// cycle of the traffic, and REF_CNT grows by at least the intervals of the span plus the debt at
// its start (negative after pull-ins before it) minus P. Every beat is checked against the
// reference model.
class elb_test_ref_trc extends elb_test_base;
  function new(elb_tb_env e);
    super.new(e, "ref_trc");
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

  task ref_cnt(int unsigned r, output int unsigned n);
    bit [31:0] v;
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_REF_CNT_OFFSET + 4 * r), v);
    n = v;
  endtask

  virtual task run();
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    int unsigned nr;
    int unsigned refi_cyc;
    int unsigned c0[2];
    int unsigned c1[2];
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned span;
    bit ok;
    int debt0[2];
    int debt_max[2];
    longint unsigned debt_max_t[2];
    int unsigned p_lim;
    np = env.cfg.num_ports;
    nr = env.cfg.hw.num_ranks;
    if (env.cfg.tm.tck_ps < 1000) begin
      env.cfg.tm.ras = 52 + $urandom_range(8);
      env.cfg.tm.rp  = ($urandom_range(1) == 0) ? 24 : 28;
      env.cfg.tm.rc  = env.cfg.tm.ras + env.cfg.tm.rp + 8 + $urandom_range(8);
    end else begin
      env.cfg.tm.ras = 28 + $urandom_range(4);
      env.cfg.tm.rp  = ($urandom_range(1) == 0) ? 12 : 14;
      env.cfg.tm.rc  = env.cfg.tm.ras + env.cfg.tm.rp + 4 + $urandom_range(4);
    end
    env.reload_timing();
    env.cfg.ref_postpone = 1;
    note($sformatf(
         "tRAS %0d, tRP %0d, tRC %0d nCK; REF_CTRL.POSTPONE 1",
         env.cfg.tm.ras,
         env.cfg.tm.rp,
         env.cfg.tm.rc
         ));
    bring_up();
    refi_cyc = (env.cfg.tm.refi + env.cfg.hw.dfi_ratio - 1) / env.cfg.hw.dfi_ratio;
    span = 16 * 1024;
    for (int unsigned p = 0; p < np; p++) env.fill(p, region(p), span);
    p_lim = (env.cfg.ref_postpone == 0) ? 1 : env.cfg.ref_postpone;
    for (int unsigned r = 0; r < nr; r++) ref_cnt(r, c0[r]);
    t0 = env.vif.core_cycle;
    for (int unsigned r = 0; r < nr; r++) begin
      debt0[r] = env.ref_debt[r];
      debt_max[r] = debt0[r];
      debt_max_t[r] = t0;
    end
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", region(p), span);
      g[p].rd_pct = 60;
      g[p].max_beats = 16;
      env.axi[p].max_wr_out = 1 + $urandom_range(5);
      env.axi[p].max_rd_out = 1 + $urandom_range(7);
      env.axi[p].set_backpressure(60 + $urandom_range(40), 60 + $urandom_range(40),
                                  70 + $urandom_range(30));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    // The device model's debt in every cycle of the traffic.
    for (int unsigned k = 0; k < 8 * refi_cyc; k++) begin
      env.wait_core(1);
      for (int unsigned r = 0; r < nr; r++) begin
        if (env.ref_debt[r] > debt_max[r]) begin
          debt_max[r]   = env.ref_debt[r];
          debt_max_t[r] = env.vif.core_cycle;
        end
      end
    end
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
    t1 = env.vif.core_cycle;
    for (int unsigned r = 0; r < nr; r++) begin
      if (env.ref_debt[r] > debt_max[r]) begin
        debt_max[r]   = env.ref_debt[r];
        debt_max_t[r] = t1;
      end
    end
    // Postponement P: at most P refreshes owed on the device's count; a span of n intervals
    // therefore takes at least n + debt0 - P REFs (debt0 negative when refreshes were pulled in
    // before the span).
    for (int unsigned r = 0; r < nr; r++) begin
      int need;
      ref_cnt(r, c1[r]);
      need = int'((t1 - t0) / refi_cyc) + debt0[r] - int'(p_lim);
      check(int'(c1[r] - c0[r]) >= need, $sformatf(
            "rank %0d: %0d REFs in %0d core cycles of traffic, at least %0d required (debt %0d)",
            r,
            c1[r] - c0[r],
            t1 - t0,
            need,
            debt0[r]
            ));
      check(debt_max[r] <= int'(p_lim), $sformatf(
            "rank %0d: device refresh debt %0d at core cycle %0d, above POSTPONE (%0d)",
            r,
            debt_max[r],
            debt_max_t[r],
            p_lim
            ));
      note($sformatf(
           "rank %0d: %0d REFs under traffic, device debt %0d at the start, at most %0d",
           r,
           c1[r] - c0[r],
           debt0[r],
           debt_max[r]
           ));
    end
    // Self-refresh entry right after traffic: every rank enters on its idle timer.
    for (int unsigned p = 0; p < np; p++)
      env.axi[p].push(burst(p, 0, region(p) + 64'h40 * p, env.cfg.gran_bytes, 8'h3));
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 16);
    ok = 0;
    for (int unsigned k = 0; k < 4 * refi_cyc && !ok; k++) begin
      env.wait_core(1);
      ok = 1;
      for (int unsigned r = 0; r < nr; r++) ok &= !env.cke[r];
    end
    check(ok, "the ranks did not enter self-refresh on the idle timer");
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    for (int unsigned p = 0; p < np; p++)
      env.axi[p].push(burst(p, 0, region(p) + 64'h80, env.cfg.gran_bytes, 8'h2));
    finish();
  endtask
endclass
