// elb_test_refresh: per-rank refresh and ZQ short calibration against the DDR4 refresh rule and
// the refresh unit's specification (doc/units/refresh.rst, "Refresh per rank", "ZQ short
// calibration"). Postponement P = 4, pull-in I = 4, a pull-in idle time and a ZQCS interval are
// programmed at bring-up; every port then saturates the channel (raster streams of 256-byte
// bursts and random full-strobe bursts, over both ranks) for several tREFI, and the channel
// idles as long. The test keeps its own model of the debt rule: per rank the rank's interval
// expiries (first after tREFI plus the rank's stagger from init-done, the cycle of the last ZQCL
// of init, then every tREFI) and the REFs of the DFI log give the owed count o, which must stay
// within -I..P. The same replay on the device's intervals (the first one tREFI long on every
// rank, "Interval start and stagger") gives the device count d, on which urgency, the deadline
// fault and the counters are taken: d must stay at most P, the expiries postponed are the device
// expiries at d >= 1, the REFs pulled in those issued at d <= 0. As the expiry cycle is known
// only to a few cycles, the model runs with the expiries shifted by -SLACK and +SLACK: each
// bound is checked under the shift that favours the design, each counter read over APB must lie
// between the two counts. REF_CNT must equal the REFs of the log exactly. The idle phase must
// show pull-ins. ZQCS: every ZQCS of a rank answers an owed ZQCS of the interval timer (the
// specification's owed flag), every expiry is answered unless it came while one was owed, and
// in the idle phase an owed ZQCS is issued within the idle bound (tRFC, tRAS, tWR, tRP, tZQCS
// and 256 cycles). The device model checks tREFI with postponement and pull-in itself (rule
// refresh_interval, on in this test) and every timing parameter; the scoreboard every beat.
class elb_test_refresh extends elb_test_base;
  int unsigned post_lim = 4;
  int unsigned pull_lim = 4;
  int unsigned pullin_idle = 256;  // REF_PULLIN_IDLE, core cycles
  int unsigned zq_interval = 6000;  // ZQCS_INTERVAL, core cycles
  int unsigned busy_intervals = 6;
  int unsigned idle_intervals = 6;
  localparam int SLACK = 4;  // uncertainty of an expiry cycle (init-done edge, grant to DFI)

  longint unsigned t_init;  // start of the refresh obligation (last ZQCL of init on DFI)
  longint unsigned refi;  // tREFI in core cycles (as the register block converts it)
  int unsigned nr;

  function new(elb_tb_env e);
    super.new(e, "refresh");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Stagger of rank r: r * (refi >> log2(NR)) cycles.
  function int stagger(int unsigned r);
    return int'(longint'(r) * (refi >> $clog2(nr)));
  endfunction

  // First interval expiry of rank r: tREFI plus the rank's stagger; of its device (dev): tREFI.
  function longint unsigned first_expiry(int unsigned r, bit dev);
    return t_init + refi + (dev ? 0 : longint'(stagger(r)));
  endfunction

  // Replays the debt rule of rank r over [t_init, t_end) on the rank's intervals (dev = 0: the
  // owed count o) or on the device's (dev = 1: the device count d), with the expiries shifted by
  // `shift` cycles (a negative shift also puts an expiry before a REF of the same cycle).
  // n_post counts the expiries at a count >= 1, n_pull the REFs at a count <= 0: on the device's
  // intervals these are REF_POSTPONE_CNT and REF_PULLIN_CNT.
  function void replay(int unsigned r, bit dev, int shift, longint unsigned t_end, output int o_max,
                       output int o_min, output int unsigned n_post, output int unsigned n_pull,
                       output int unsigned n_ref);
    longint unsigned refs[$];
    longint unsigned te;
    int o;
    int k;
    env.mlog.times(r, elb_dfi_ev::EV_REF, t_init, t_end, refs);
    o = 0;
    o_max = 0;
    o_min = 0;
    n_post = 0;
    n_pull = 0;
    n_ref = refs.size();
    te = longint'(first_expiry(r, dev)) + shift;
    k = 0;
    forever begin
      bit take_exp;
      if (k >= refs.size() && te >= t_end) break;
      if (k >= refs.size()) take_exp = 1;
      else if (te >= t_end) take_exp = 0;
      else take_exp = (te < refs[k]) || (te == refs[k] && shift < 0);
      if (take_exp) begin
        if (o >= 1) n_post++;
        o++;
        te += refi;
      end else begin
        if (o <= 0) n_pull++;
        o--;
        k++;
      end
      if (o > o_max) o_max = o;
      if (o < o_min) o_min = o;
    end
  endfunction

  task rd_reg(bit [11:0] a, output bit [31:0] d);
    env.fw.rd(a, d);
  endtask

  function void widen(int unsigned v, ref int unsigned lo, ref int unsigned hi);
    if (v < lo) lo = v;
    if (v > hi) hi = v;
  endfunction

  function bit [11:0] arr(bit [11:0] base, int unsigned stride, int unsigned i);
    return base + 12'(stride * i);
  endfunction

  // Saturating traffic: per port a raster stream of 256-byte INCR bursts over its own 16 KB
  // region (one port in three writes, the others read their filled region), plus random
  // full-strobe bursts over the same region; half of the ports on each rank where there are two.
  task busy_phase(longint unsigned cycles);
    elb_traffic_raster gr[DV_MAX_PORTS];
    elb_traffic_random gx[DV_MAX_PORTS];
    bit [63:0] base[DV_MAX_PORTS];
    longint unsigned span;
    int unsigned np;
    np   = env.cfg.num_ports;
    span = 16 * 1024;
    for (int unsigned p = 0; p < np; p++) begin
      base[p] = 64'h0020_0000 + 64'(p) * 64'(span);
      if (nr > 1 && (p % 2) == 1) base[p] |= 64'(1) << env.cfg.map_rank;
      env.fill(p, base[p], span);
      gr[p] = new(env.cfg, p, "raster", (p % 3) == 0, base[p], 4096, int'(span / 4096), 4096);
      gx[p] = new(env.cfg, p, "random", base[p], span);
      gx[p].rd_pct = 60;
      gx[p].max_beats = 64;
      env.axi[p].max_wr_out = 16;
      env.axi[p].max_rd_out = 16;
    end
    finish(200000);
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, gr[pp], 6);
        env.feed(pp, gx[pp], 2);
      join_none
    end
    env.wait_core(int'(cycles));
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(200000);
  endtask

  virtual task run();
    bit [31:0] v;
    longint unsigned t_busy_end, t_idle_start, t_stop_a, t_stop_b, t_end;
    nr = env.cfg.hw.num_ranks;
    refi = longint'(env.cfg.tm.refi) >> $clog2(env.cfg.hw.dfi_ratio);
    env.refresh_check = 1;
    env.cfg.ref_postpone = post_lim;
    env.cfg.ref_pullin = pull_lim;
    env.cfg.ref_pullin_idle = pullin_idle;
    env.cfg.zqcs_interval = zq_interval;
    env.mlog.on = 1;
    env.mlog.kinds |= 32'(1) << elb_dfi_ev::EV_MRS;
    bring_up();
    // The DRAM owes refreshes from the ZQCL of init, training or not.
    t_init = env.mlog.last(elb_dfi_ev::EV_ZQCL);
    check(t_init != 0, "no ZQCL of init in the DFI log");
    note($sformatf(
         "refresh owed from the ZQCL at cycle %0d, tREFI %0d cycles, P %0d, I %0d, %0d rank(s)",
         t_init,
         refi,
         post_lim,
         pull_lim,
         nr
         ));
    // Training (up to its last MRS) lasts several tREFI: each rank has its REFs within it, one
    // per interval that expired before the training's last tREFI.
    begin
      longint unsigned t_train_end;
      t_train_end = env.mlog.last(elb_dfi_ev::EV_MRS);
      for (int unsigned r = 0; r < nr; r++) begin
        int unsigned n_tr;
        longint unsigned t_first;
        n_tr = env.mlog.count(r, elb_dfi_ev::EV_REF, t_init, t_train_end + 1);
        t_first = first_expiry(r, 0);
        if (t_train_end > t_first + refi) begin
          check(longint'(n_tr) >= (t_train_end - t_first) / refi, $sformatf(
                "rank %0d: %0d REF during training (cycles %0d to %0d, tREFI %0d)",
                r,
                n_tr,
                t_init,
                t_train_end,
                refi
                ));
        end
        note($sformatf(
             "rank %0d: %0d REF during training (cycles %0d to %0d)", r, n_tr, t_init, t_train_end
             ));
      end
    end

    busy_phase(refi * busy_intervals);
    t_busy_end   = env.vif.core_cycle;
    t_idle_start = t_busy_end;
    env.wait_core(int'(refi * idle_intervals));

    // Stop refresh and ZQCS, let a request already raised complete, then read the counters.
    t_stop_a = env.vif.core_cycle;
    env.fw.wr(elb_reg_pkg::ELB_REG_REF_CTRL_OFFSET,
              (32'(post_lim) << elb_reg_pkg::ELB_REG_REF_CTRL_POSTPONE_LSB) |
              (32'(pull_lim) << elb_reg_pkg::ELB_REG_REF_CTRL_PULLIN_LSB));
    env.fw.wr(elb_reg_pkg::ELB_REG_ZQCS_INTERVAL_OFFSET, 0);
    t_stop_b = env.vif.core_cycle;
    env.wait_core(4 * int'(env.cfg.tm.rfc) + 200);
    t_end = env.vif.core_cycle;

    for (int unsigned r = 0; r < nr; r++) begin
      int o_max_l, o_min_l, o_max_e, o_min_e, o_max_x, o_min_x;
      int unsigned post_l, pull_l, post_e, pull_e, nref_l, nref_e, post_x, pull_x, nref_x;
      int unsigned post_lo, post_hi, pull_lo, pull_hi, idle_pull_a, idle_pull_b;
      int unsigned reg_ref, reg_post, reg_pull;
      int unsigned nref_all;
      int shifts[2] = '{-SLACK, SLACK};
      int d_max_l, d_min_l, d_max_e, d_min_e;
      int unsigned post_dl, pull_dl, nref_dl, post_de, pull_de, nref_de;
      // Bounds of the owed count under the shift that favours the design.
      replay(r, 0, SLACK, t_stop_b, o_max_l, o_min_l, post_l, pull_l, nref_l);
      replay(r, 0, -SLACK, t_stop_b, o_max_e, o_min_e, post_e, pull_e, nref_e);
      check(
          o_max_l <= int'(post_lim), $sformatf(
          "rank %0d: owed count reached %0d, above the postponement limit %0d", r, o_max_l, post_lim
          ));
      check(o_min_e >= -int'(pull_lim), $sformatf(
            "rank %0d: owed count fell to %0d, below the pull-in limit -%0d", r, o_min_e, pull_lim
            ));
      // The device count: the device's expiries, the latest under the slack for its bound.
      replay(r, 1, SLACK, t_stop_b, d_max_l, d_min_l, post_dl, pull_dl, nref_dl);
      replay(r, 1, -SLACK, t_stop_b, d_max_e, d_min_e, post_de, pull_de, nref_de);
      check(d_max_l <= int'(post_lim), $sformatf(
            "rank %0d: device count reached %0d, above the postponement limit %0d",
            r,
            d_max_l,
            post_lim
            ));
      // Counter ranges: the device's expiries shifted both ways, up to either end of the stop
      // write (postponed: device expiries at d >= 1; pulled in: REFs at d <= 0).
      post_lo = post_dl;
      post_hi = post_dl;
      pull_lo = pull_dl;
      pull_hi = pull_dl;
      widen(post_de, post_lo, post_hi);
      widen(pull_de, pull_lo, pull_hi);
      foreach (shifts[i]) begin
        replay(r, 1, shifts[i], t_stop_a, o_max_x, o_min_x, post_x, pull_x, nref_x);
        widen(post_x, post_lo, post_hi);
        widen(pull_x, pull_lo, pull_hi);
      end
      nref_all = env.mlog.count(r, elb_dfi_ev::EV_REF, 0, t_end + 1);
      rd_reg(arr(elb_reg_pkg::ELB_REG_REF_CNT_OFFSET, elb_reg_pkg::ELB_REG_REF_CNT_STRIDE0, r), v);
      reg_ref = v;
      rd_reg(arr(
             elb_reg_pkg::ELB_REG_REF_POSTPONE_CNT_OFFSET,
             elb_reg_pkg::ELB_REG_REF_POSTPONE_CNT_STRIDE0,
             r
             ), v);
      reg_post = v;
      rd_reg(
          arr(
          elb_reg_pkg::ELB_REG_REF_PULLIN_CNT_OFFSET, elb_reg_pkg::ELB_REG_REF_PULLIN_CNT_STRIDE0, r
          ), v);
      reg_pull = v;
      note($sformatf(
           "rank %0d: %0d REF on DFI (register %0d); postponed %0d (model %0d..%0d), pulled in %0d (model %0d..%0d), owed count %0d..%0d, device count %0d..%0d",
           r,
           nref_all,
           reg_ref,
           reg_post,
           post_lo,
           post_hi,
           reg_pull,
           pull_lo,
           pull_hi,
           o_min_e,
           o_max_l,
           d_min_e,
           d_max_l
           ));
      check(reg_ref == nref_all, $sformatf(
            "rank %0d: REF_CNT %0d, but the DFI log shows %0d REF", r, reg_ref, nref_all));
      check(reg_post >= post_lo && reg_post <= post_hi, $sformatf(
            "rank %0d: REF_POSTPONE_CNT %0d outside the model's %0d..%0d",
            r,
            reg_post,
            post_lo,
            post_hi
            ));
      check(
          reg_pull >= pull_lo && reg_pull <= pull_hi, $sformatf(
          "rank %0d: REF_PULLIN_CNT %0d outside the model's %0d..%0d", r, reg_pull, pull_lo, pull_hi
          ));
      // The idle phase pulls refreshes in (rank idle and pools empty for REF_PULLIN_IDLE) past
      // the device's count: REFs at d <= 0, as REF_PULLIN_CNT counts them.
      replay(r, 1, SLACK, t_idle_start, o_max_x, o_min_x, post_x, idle_pull_a, nref_x);
      replay(r, 1, SLACK, t_stop_a, o_max_x, o_min_x, post_x, idle_pull_b, nref_x);
      check(idle_pull_b > idle_pull_a, $sformatf(
            "rank %0d: no refresh pulled in during %0d idle intervals", r, idle_intervals));
      check(nref_l > 0, $sformatf("rank %0d: no REF at all", r));
      // ZQCS against the owed flag of the specification: every expiry of the ZQCS interval
      // (from init-done) sets it, a further expiry while it is set adds nothing, a ZQCS needs
      // it and clears it. Under traffic an owed ZQCS waits for the operation in progress (a
      // normal refresh until it turns urgent, other ranks' urgent refreshes); in the idle
      // phase, from (P + 1) tREFI after the traffic, it must be issued within the idle bound.
      begin
        longint unsigned zq[$];
        longint unsigned bound, t_quiet, te, t_owed;
        int unsigned n_exp, n_lost, n_late, k;
        bit owed, bad;
        bound = longint'(env.cfg.tm.rfc + env.cfg.tm.ras + env.cfg.tm.wr + env.cfg.tm.rp +
                         env.cfg.tm.zqcs) / env.cfg.hw.dfi_ratio + 256;
        t_quiet = t_idle_start + longint'(post_lim + 1) * refi;
        env.mlog.times(r, elb_dfi_ev::EV_ZQCS, t_init, t_stop_a, zq);
        owed = 0;
        bad = 0;
        n_exp = 0;
        n_lost = 0;
        n_late = 0;
        t_owed = 0;
        te = t_init + zq_interval - SLACK;
        k = 0;
        while (k < zq.size() || te < t_stop_a) begin
          if (k >= zq.size() || (te < t_stop_a && te <= zq[k])) begin
            n_exp++;
            if (owed) n_lost++;
            else t_owed = te;
            owed = 1;
            te += zq_interval;
          end else begin
            if (!owed) bad = 1;
            if (owed && t_owed >= t_quiet && zq[k] - t_owed > bound + SLACK) n_late++;
            owed = 0;
            k++;
          end
        end
        if (owed && t_owed >= t_quiet && t_stop_a - t_owed > bound + SLACK) n_late++;
        note($sformatf(
             "rank %0d: %0d ZQCS for %0d interval expiries (%0d while one was owed)",
             r,
             zq.size(),
             n_exp,
             n_lost
             ));
        check(!bad, $sformatf("rank %0d: a ZQCS without an owed ZQCS", r));
        check(zq.size() > 0 && zq.size() + n_lost + 1 >= n_exp, $sformatf(
              "rank %0d: %0d ZQCS for %0d expiries of which %0d came while one was owed",
              r,
              zq.size(),
              n_exp,
              n_lost
              ));
        check(n_late == 0, $sformatf(
              "rank %0d: %0d ZQCS of the idle phase later than %0d cycles after their expiry",
              r,
              n_late,
              bound
              ));
      end
    end
    finish();
  endtask
endclass
