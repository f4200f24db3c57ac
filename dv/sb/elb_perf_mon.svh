// elb_perf_mon: performance figures of a test, over a measurement window that the test opens
// and closes (the whole run when it sets none): DQ utilization and DFI read-slot use (cycles in
// which the memory model's DQ carries a burst, from its per-cycle bits), per-port bandwidth
// (bytes of active lanes per R and W beat), row-hit rate from the memory model's command counts
// (column commands without an ACT of their own), and read latency percentiles in core cycles
// from the AR handshake to the first R handshake. Every figure is printed with the make target
// that measured it, and the window with its length in tREFI and its REF and ACT counts.
// Steady-state refresh: the tests open their window only once the refresh of every rank is in
// steady state under their load (wait_steady_refresh of elb_test_base), from the REFs per rank
// and the device's refresh debt (REFs due minus issued, by the memory model's interval rule):
// a rank is steady from a REF taken at least half a tREFI after the rank's previous REF with a
// debt before it at least that of the previous REF (the pulled-in credit is spent or, on a rank
// idle enough to keep it, kept full at one REF per interval; a pull-in run has REFs closer
// together); under a saturating load the REF must also be one forced by the postponement limit
// (debt at least P). The window must then hold floor(window / tREFI) - 1 REFs per rank.
// Refresh windows ("one refresh excepted"): a read overlaps one when a REF of its rank (the rank
// of its first granule) was issued between its AR handshake and its first R beat, or its AR
// handshake fell within tRFC after a REF of its rank; lat_clean holds the latencies of the reads
// that overlap none. A REF of the other rank excepts no read.
class elb_perf_mon;
  elb_dv_cfg cfg;
  string make_target;
  bit active;
  bit used;
  longint unsigned t_start;
  longint unsigned t_stop;
  longint unsigned cycles;
  longint unsigned dq_busy;
  longint unsigned rd_busy;
  int unsigned cnt_start[5];  // act, pre, rd, wr, ref at the window start
  int unsigned cnt_now[5];
  int unsigned cnt_stop[5];
  longint unsigned ref_ps[$];  // times of the REF commands seen
  longint unsigned ref_rk_ps[elb_pkg::ELB_MAX_RANKS][$];  // the same per rank
  // Per rank: REFs executed, at the window start and stop; time of and debt before the last
  // REF; steady-state detection.
  int unsigned ref_rk_now[elb_pkg::ELB_MAX_RANKS];
  int unsigned ref_rk_start[elb_pkg::ELB_MAX_RANKS];
  int unsigned ref_rk_stop[elb_pkg::ELB_MAX_RANKS];
  longint unsigned ref_rk_t[elb_pkg::ELB_MAX_RANKS];
  int ref_rk_debt[elb_pkg::ELB_MAX_RANKS];
  bit steady_arm;
  bit steady_sat;
  bit steady[elb_pkg::ELB_MAX_RANKS];
  longint unsigned steady_ps[elb_pkg::ELB_MAX_RANKS];
  int steady_debt[elb_pkg::ELB_MAX_RANKS];
  longint unsigned rd_bytes[DV_MAX_PORTS];
  longint unsigned wr_bytes[DV_MAX_PORTS];
  int unsigned lat[$];
  int unsigned lat_port[DV_MAX_PORTS][$];
  int unsigned lat_clean[DV_MAX_PORTS][$];  // reads overlapping no refresh window

  function new(elb_dv_cfg c);
    cfg = c;
    active = 0;
    used = 0;
    make_target = "";
    clear();
  endfunction

  function void clear();
    cycles  = 0;
    dq_busy = 0;
    rd_busy = 0;
    foreach (rd_bytes[i]) begin
      rd_bytes[i] = 0;
      wr_bytes[i] = 0;
      lat_port[i].delete();
      lat_clean[i].delete();
    end
    lat.delete();
  endfunction

  // Opens the window (figures before it are discarded).
  function void start();
    clear();
    active = 1;
    used = 1;
    t_start = now_ps();
    cnt_start = cnt_now;
    ref_rk_start = ref_rk_now;
  endfunction

  function void stop();
    if (!active) return;
    active = 0;
    t_stop = now_ps();
    cnt_stop = cnt_now;
    ref_rk_stop = ref_rk_now;
  endfunction

  // Called every core cycle by the testbench top per rank with the memory model's REF count of
  // the rank and the device's refresh debt just before the rank's last REF.
  function void sample_rank(int unsigned r, int unsigned n_ref, int debt_last);
    longint unsigned t;
    if (n_ref == ref_rk_now[r]) return;
    t = now_ps();
    if (steady_arm && !steady[r] && t - ref_rk_t[r] >= longint'(refi_cycles()) * cfg.core_ps / 2
        && debt_last >= ref_rk_debt[r] && (!steady_sat || debt_last >= int'(cfg.ref_postpone)))
    begin
      steady[r] = 1;
      steady_ps[r] = t;
      steady_debt[r] = debt_last;
    end
    ref_rk_ps[r].push_back(t);
    ref_rk_now[r]  = n_ref;
    ref_rk_t[r]    = t;
    ref_rk_debt[r] = debt_last;
  endfunction

  // Starts the steady-state detection of every rank (saturating: the load pushes refresh to
  // the postponement limit).
  function void arm_steady(bit saturating);
    steady_arm = 1;
    steady_sat = saturating;
    foreach (steady[r]) steady[r] = 0;
  endfunction

  function bit all_steady();
    for (int unsigned r = 0; r < cfg.hw.num_ranks; r++) if (!steady[r]) return 0;
    return 1;
  endfunction

  // REFs of rank r in the window, and the least a steady window holds.
  function int unsigned win_refs(int unsigned r);
    return (active ? ref_rk_now[r] : ref_rk_stop[r]) - ref_rk_start[r];
  endfunction

  function int unsigned min_refs();
    int unsigned n;
    n = int'(cycles / longint'(refi_cycles()));
    return (n > 0) ? n - 1 : 0;
  endfunction

  // Called every core cycle by the testbench top with the memory model's bits and counters.
  function void sample_cycle(bit dq, bit rd, int unsigned n_act, int unsigned n_pre,
                             int unsigned n_rd, int unsigned n_wr, int unsigned n_ref);
    cnt_now[0] = n_act;
    cnt_now[1] = n_pre;
    cnt_now[2] = n_rd;
    cnt_now[3] = n_wr;
    if (n_ref != cnt_now[4]) ref_ps.push_back(now_ps());
    cnt_now[4] = n_ref;
    if (!active && used) return;
    cycles++;
    if (dq) dq_busy++;
    if (rd) rd_busy++;
  endfunction

  function void read_first(elb_axi_txn t, longint unsigned now);
    int unsigned l, rank, bg, ba, row, gcol;
    if (!active && used) return;
    if (used && t.t_addr < t_start) return;
    l = int'((now - t.t_addr + cfg.core_ps - 1) / cfg.core_ps);
    lat.push_back(l);
    lat_port[t.port].push_back(l);
    cfg.dram_addr(t.addr, rank, bg, ba, row, gcol);
    if (!in_refresh_rank(rank, t.t_addr, now)) lat_clean[t.port].push_back(l);
  endfunction

  // Core cycles of tREFI and tRFC of the timing set.
  function int unsigned refi_cycles();
    return (cfg.tm.refi + cfg.hw.dfi_ratio - 1) / cfg.hw.dfi_ratio;
  endfunction

  function longint unsigned rfc_ps();
    return longint'((cfg.tm.rfc + cfg.hw.dfi_ratio - 1) / cfg.hw.dfi_ratio) * cfg.core_ps;
  endfunction

  // A REF of any rank issued in [t0, t1], or one issued within tRFC before t0.
  function bit in_refresh(longint unsigned t0, longint unsigned t1);
    for (int i = ref_ps.size() - 1; i >= 0; i--) begin
      if (ref_ps[i] + rfc_ps() < t0) break;
      if (ref_ps[i] <= t1) return 1;
    end
    return 0;
  endfunction

  // The same for the REFs of rank r alone.
  function bit in_refresh_rank(int unsigned r, longint unsigned t0, longint unsigned t1);
    for (int i = ref_rk_ps[r].size() - 1; i >= 0; i--) begin
      if (ref_rk_ps[r][i] + rfc_ps() < t0) break;
      if (ref_rk_ps[r][i] <= t1) return 1;
    end
    return 0;
  endfunction

  // A measurement window of at least eight tREFI, so that refresh weighs in every figure.
  function bit window_ok();
    return cycles >= 8 * longint'(refi_cycles());
  endfunction

  // Window length that covers eight tREFI with a margin of half an interval.
  function int unsigned min_window();
    return 8 * refi_cycles() + refi_cycles() / 2;
  endfunction

  function void beat(int unsigned port, bit write, int unsigned nbytes, longint unsigned now);
    if (!active && used) return;
    if (write) wr_bytes[port] += nbytes;
    else rd_bytes[port] += nbytes;
  endfunction

  static function int unsigned pct(ref int unsigned v[$], input int unsigned p);
    int unsigned s [$];
    int unsigned i;
    if (v.size() == 0) return 0;
    s = v;
    s.sort();
    i = (s.size() * p + 99) / 100;
    if (i > 0) i--;
    if (i >= s.size()) i = s.size() - 1;
    return s[i];
  endfunction

  function real dq_util();
    return (cycles == 0) ? 0.0 : real'(dq_busy) / real'(cycles) * 100.0;
  endfunction

  // Read-data slots: DQ carries a read burst in a core cycle; one burst occupies
  // burst_cycles() core cycles, so a fully used channel reads in every cycle.
  function real rd_slot_use();
    return (cycles == 0) ? 0.0 : real'(rd_busy) / real'(cycles) * 100.0;
  endfunction

  function real row_hit_rate();
    int unsigned act, col;
    int unsigned c[5];
    c   = active ? cnt_now : (used ? cnt_stop : cnt_now);
    act = c[0] - (used ? cnt_start[0] : 0);
    col = (c[2] - (used ? cnt_start[2] : 0)) + (c[3] - (used ? cnt_start[3] : 0));
    if (col == 0) return 0.0;
    if (act > col) return 0.0;
    return real'(col - act) / real'(col) * 100.0;
  endfunction

  function real window_ns();
    longint unsigned t1;
    t1 = active ? now_ps() : t_stop;
    if (!used) return real'(cycles) * real'(cfg.core_ps) / 1000.0;
    return real'(t1 - t_start) / 1000.0;
  endfunction

  // GB/s = bytes per ns.
  function real port_gbps(int unsigned p, bit write);
    real ns;
    ns = window_ns();
    if (ns <= 0.0) return 0.0;
    return real'(write ? wr_bytes[p] : rd_bytes[p]) / ns;
  endfunction

  function void report();
    int unsigned p50, p90, p99, pmax;
    longint unsigned w0, w1;
    $display("[perf] measured by `%s` over %0d core cycles%s", make_target, cycles, str_if(
             used, " (test window)", " (whole run)"));
    w0 = used ? t_start : 0;
    w1 = (used && !active) ? t_stop : now_ps();
    $display("[perf]   window: core cycles %0d to %0d, %0.1f tREFI; %0d REF, %0d ACT",
             w0 / cfg.core_ps, w1 / cfg.core_ps, real'(cycles) / real'(refi_cycles()), cnt_delta(4
             ), cnt_delta(0));
    // Pulled-in refreshes before the window and postponed ones in it move the REF count.
    $display("[perf]   window: %0.1f REFs fall due in it (%0d ranks)",
             real'(cycles) / real'(refi_cycles()) * real'(cfg.hw.num_ranks), cfg.hw.num_ranks);
    for (int unsigned r = 0; r < cfg.hw.num_ranks; r++) begin
      $display("[perf]   window: rank %0d %0d REF (at least %0d); %s", r, win_refs(r), min_refs(),
               steady[r] ? $sformatf
               ("refresh steady from core cycle %0d (debt %0d before that REF)",
                steady_ps[r] / cfg.core_ps, steady_debt[r]) : "refresh steady state not detected");
    end
    $display("[perf]   DQ utilization     %6.2f %%", dq_util());
    $display("[perf]   DFI read-slot use  %6.2f %%", rd_slot_use());
    $display("[perf]   row-hit rate       %6.2f %% (%0d ACT, %0d RD, %0d WR)", row_hit_rate(),
             cnt_delta(0), cnt_delta(2), cnt_delta(3));
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      real rd_bw, wr_bw;
      rd_bw = port_gbps(p, 0);
      wr_bw = port_gbps(p, 1);
      $display("[perf]   port %0d bandwidth   read %6.2f GB/s, write %6.2f GB/s", p, rd_bw, wr_bw);
    end
    p50  = pct(lat, 50);
    p90  = pct(lat, 90);
    p99  = pct(lat, 99);
    pmax = pct(lat, 100);
    $display("[perf]   read latency (AR to first R, core cycles): %0d reads, %s", lat.size(),
             $sformatf("p50 %0d, p90 %0d, p99 %0d, max %0d", p50, p90, p99, pmax));
  endfunction

  function int unsigned cnt_delta(int i);
    int unsigned c[5];
    c = active ? cnt_now : (used ? cnt_stop : cnt_now);
    return c[i] - (used ? cnt_start[i] : 0);
  endfunction

  // Prints a figure against its target, MET or MISS. The figure alone fails no test:
  // elb_test_base::require_target fails the test on a miss of a requirement's target.
  function void target(string what, real fig, real tgt, bit higher_better, string unit_s,
                       string note = "");
    bit met;
    met = higher_better ? (fig >= tgt) : (fig <= tgt);
    $display("[target] %s %s: %0.2f %s, target %s %0.2f %s (measured by `%s`)%s%s", str_if(
             met, "MET ", "MISS"), what, fig, unit_s, str_if(higher_better, ">=", "<="), tgt,
             unit_s, make_target, str_if(note != "", "; ", ""), note);
  endfunction
endclass
