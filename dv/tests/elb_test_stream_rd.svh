// elb_test_stream_rd: sequential 256-byte reads. Phase 1: one port streams; phase 2: two ports
// stream disjoint halves. Fails when the DFI read-slot use of a phase is below the 90 % target.
// One AXI port cannot reach it: it carries at most bus bytes x 500 MHz, 62.5 % of the DQ peak
// (the port bound of the specification); the two-port figure shows what the scheduler sustains.
// Each phase measures over a window of at least eight tREFI with refresh on, opened once the
// refresh of every rank is in steady state under the phase's load.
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
    start_steady_window(0);
    env.wait_core(env.perf.min_window());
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
