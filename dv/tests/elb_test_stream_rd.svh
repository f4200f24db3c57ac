// elb_test_stream_rd: sequential 256-byte reads. Phase 1: one port streams; phase 2: two ports
// stream disjoint halves. Fails when the DFI read-slot use of a phase is below the 90 % target.
// One AXI port cannot reach it: it carries at most bus bytes x 500 MHz, 62.5 % of the DQ peak
// (the port bound of the specification); the two-port figure shows what the scheduler sustains.
// Each phase measures over 8.5 tREFI with refresh on. The one-port window opens at the first REF
// of the streamed rank that comes at least half a tREFI after the rank's previous REF and leaves
// its owed count (REF_STATUS) at 0 or above: the credit pulled in at bring-up is spent. The
// two-port window opens once the refresh of every rank is in steady state under the load.
class elb_test_stream_rd extends elb_test_base;

  function new(elb_tb_env e);
    super.new(e, "stream_rd");
  endfunction

  function real port_bound();
    real port_gbps, peak_gbps;
    port_gbps = real'(env.cfg.bus_bytes) * 1000.0 / real'(env.cfg.aclk_ps);
    peak_gbps = real'(env.cfg.gran_bytes) * 1000.0 /
                (real'(env.cfg.core_ps) * real'(elb_pkg::burst_cycles(env.cfg.hw)));
    return port_gbps / peak_gbps * 100.0;
  endfunction

  // Opens the one-port window at the REF of rank r described above; waits at most 32 tREFI.
  task start_ref_window(int unsigned r);
    int unsigned n;
    int owed;
    bit [31:0] v;
    bit [4:0] f;
    longint unsigned t_prev, lim, k;
    bit found;
    n = env.perf.ref_rk_now[r];
    t_prev = env.perf.ref_rk_t[r];
    lim = 32 * longint'(env.perf.refi_cycles());
    k = 0;
    found = 0;
    owed = 0;
    while (!found && k < lim) begin
      env.wait_core(1);
      k++;
      if (env.perf.ref_rk_now[r] != n) begin
        if (env.perf.ref_rk_t[r] - t_prev >= longint'(env.perf.refi_cycles()) * env.cfg.core_ps / 2)
        begin
          env.perf.start();
          env.fw.rd(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, v);
          f = (r == 0) ? v[elb_reg_pkg::ELB_REG_REF_STATUS_OWED0_LSB+:5] :
              v[elb_reg_pkg::ELB_REG_REF_STATUS_OWED1_LSB+:5];
          owed = int'($signed(f));
          found = (owed >= 0);
        end
        n = env.perf.ref_rk_now[r];
        t_prev = env.perf.ref_rk_t[r];
      end
    end
    if (!found) env.error($sformatf("rank %0d: no REF with its owed count at 0 or above", r));
    note($sformatf(
         "window opens at the REF of rank %0d in core cycle %0d (owed count %0d after it)",
         r,
         t_prev / env.cfg.core_ps,
         owed
         ));
  endtask

  task stream(int unsigned nports, bit [63:0] base, longint unsigned span, output real slot_use);
    elb_traffic_raster g[DV_MAX_PORTS];
    longint unsigned part;
    part = span / nports;
    for (int unsigned p = 0; p < nports; p++) begin
      g[p] = new(env.cfg, p, "stream", 0, base + p * part, 4096, int'(part / 4096), 4096);
      g[p].burst_bytes = 256;
      // Odd ports start half way into their region, so that two streams walk different banks.
      g[p].y = (p % 2) * (g[p].lines / 2);
      g[p].id_lo = 0;
      g[p].id_hi = 3;
      env.axi[p].max_rd_out = 32;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    for (int unsigned p = 0; p < nports; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 8);
      join_none
    end
    if (nports == 1) begin
      int unsigned rank, bg, ba, row, gcol;
      env.cfg.dram_addr(base, rank, bg, ba, row, gcol);
      if (env.cfg.hw.num_ranks > 1 && (((base ^ (base + span - 1)) >> env.cfg.map_rank) & 1) != 0)
        env.error("the one-port region spans two ranks");
      start_ref_window(rank);
    end else begin
      start_steady_window(0);
    end
    // The window counts from its opening (the one-port REF_STATUS read runs inside it).
    if (env.perf.cycles < longint'(env.perf.min_window()))
      env.wait_core(int'(longint'(env.perf.min_window()) - env.perf.cycles));
    env.perf.stop();
    slot_use = env.perf.rd_slot_use();
    for (int unsigned p = 0; p < nports; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
    env.perf.report();
    check_window();
  endtask

  virtual task run();
    bit [63:0] base;
    longint unsigned span;
    real use1, use2;
    bring_up();
    base = 64'h0010_0000;
    span = 64 * 1024;
    if (env.cfg.num_ports > 1) begin
      fork
        env.fill(0, base, span / 2, 4096);
        env.fill(1, base + span / 2, span / 2, 4096);
      join
    end else begin
      env.fill(0, base, span, 4096);
    end
    stream(1, base, span, use1);
    require_target(
        "DFI read-slot use, one port streaming 256 B reads", use1, 90.0, 1, "%", $sformatf(
        "port bound %0.1f %% (one %0d-bit AXI port at 500 MHz)", port_bound(), env.cfg.hw.axi_data_w
        ));
    if (env.cfg.num_ports > 1) begin
      stream(2, base, span, use2);
      require_target("DFI read-slot use, two ports streaming 256 B reads", use2, 90.0, 1, "%",
                     "scheduler figure: two ports are not limited by the port bound");
    end
  endtask
endclass
