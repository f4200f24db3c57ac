// elb_test_idle_read_latency: isolated one-granule reads to idle banks (closed page policy, so
// every bank is precharged when its read arrives; the channel is otherwise idle). Fails when the
// first-beat latency (AR handshake to first R handshake, core cycles) beyond tRCD + CL is above
// the 16-cycle target, as the median or the worst of the reads. The reads repeat, one every
// ~130 core cycles, over a window of at least eight tREFI with refresh on, opened once the
// refresh of every rank is in steady state under these reads; a bank being refreshed
// is not idle, so the target applies to the reads that overlap no refresh window (a REF between
// the AR handshake and the first R beat, or the AR handshake within tRFC after a REF); the worst
// over all reads and the number of reads left out are printed beside it.
class elb_test_idle_read_latency extends elb_test_base;
  int unsigned n_banks = 16;

  function new(elb_tb_env e);
    super.new(e, "idle_read_latency");
  endfunction

  virtual task run();
    bit [63:0] a[$];
    int unsigned beyond[$];
    int unsigned beyond_all[$];
    real rcd_cl;
    int unsigned k;
    env.cfg.page_policy = 1;  // closed: auto-precharge
    bring_up();
    // One granule in each of n_banks different banks (bank bits walk, row 3).
    for (int unsigned i = 0; i < n_banks; i++) begin
      bit [63:0] x;
      x = 64'(3) << env.cfg.map_row[0];
      for (int unsigned b = 0; b < 2; b++)
      if (env.cfg.map_bg[b] < 63) x |= 64'((i >> b) & 1) << env.cfg.map_bg[b];
      for (int unsigned b = 0; b < 2; b++)
      if (env.cfg.map_ba[b] < 63) x |= 64'((i >> (2 + b)) & 1) << env.cfg.map_ba[b];
      a.push_back(x);
    end
    foreach (a[i]) env.axi[0].push(burst(0, 1, a[i], env.cfg.gran_bytes, 8'(i)));
    finish();
    env.wait_core(200);
    rcd_cl = real'(env.cfg.tm.rcd + env.cfg.tm.cl) / real'(env.cfg.hw.dfi_ratio);
    k = 0;
    // The same reads run before the window until refresh is in steady state (at most 32 tREFI),
    // then over the window; only the window's reads count.
    env.perf.arm_steady(0);
    for (int unsigned phase = 0; phase < 2; phase++) begin
      longint unsigned t0;
      t0 = now_ps();
      while (phase == 0 ? (!env.perf.all_steady() &&
                           now_ps() - t0 < 32 * longint'(env.perf.refi_cycles()) *
                           longint'(env.cfg.core_ps))
                        : (env.perf.cycles < env.perf.min_window())) begin
        elb_axi_txn r;
        int unsigned lat, i;
        int d;
        i = k % a.size();
        r = burst(0, 0, a[i], env.cfg.gran_bytes, 8'(i));
        env.axi[0].push(r);
        while (r.t_done == 0) env.wait_core(1);
        lat = int'((r.t_first - r.t_addr + env.cfg.core_ps - 1) / env.cfg.core_ps);
        d   = int'(lat) - int'($ceil(rcd_cl));
        if (phase == 1) begin
          beyond_all.push_back((d > 0) ? d : 0);
          if (!env.perf.in_refresh(r.t_addr, r.t_first)) beyond.push_back((d > 0) ? d : 0);
        end
        env.wait_core(100);
        k++;
      end
      if (phase == 0) begin
        if (!env.perf.all_steady())
          env.error("refresh of some rank not in steady state after 32 tREFI");
        note($sformatf("refresh steady after %0d reads; window opens", k));
        env.perf.start();
      end
    end
    env.perf.stop();
    check_window();
    if (beyond.size() == 0) env.error("every read overlapped a refresh window");
    note($sformatf(
         "tRCD + CL = %0d + %0d nCK = %0.1f core cycles", env.cfg.tm.rcd, env.cfg.tm.cl, rcd_cl));
    env.perf.report();
    require_target("isolated read to an idle bank, first-beat latency beyond tRCD + CL (median)",
                   real'(elb_perf_mon::pct(beyond, 50)), 16.0, 0, "core cycles");
    require_target("isolated read to an idle bank, first-beat latency beyond tRCD + CL (worst)",
                   real'(elb_perf_mon::pct(beyond, 100)), 16.0, 0, "core cycles", $sformatf(
                   "%0d reads, %0d overlapping a refresh left out; worst over all reads %0d",
                   beyond_all.size(),
                   beyond_all.size() - beyond.size(),
                   elb_perf_mon::pct(
                       beyond_all, 100
                   )
                   ));
    finish();
  endtask
endclass
