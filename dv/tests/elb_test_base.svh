// elb_test_base: base of the top-level tests. run() is the test; helpers bring the controller up
// in the firmware order, make single bursts, run exclusive pairs and drain at the end.
class elb_test_base;
  elb_tb_env env;
  string name;

  function new(elb_tb_env e, string n);
    env  = e;
    name = n;
  endfunction

  virtual task run();
    env.error("test has no body");
  endtask

  function void note(string msg);
    $display("[%s] %s", name, msg);
  endfunction

  // Performance windows cover at least eight tREFI, so that refresh weighs in every figure, and
  // hold at least floor(window / tREFI) - 1 REFs of every rank (refresh in steady state).
  function void check_window();
    if (!env.perf.window_ok())
      env.error($sformatf(
                "performance window of %0d core cycles is shorter than 8 tREFI (%0d core cycles)",
                env.perf.cycles,
                8 * env.perf.refi_cycles()
                ));
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      if (env.perf.win_refs(r) < env.perf.min_refs())
        env.error($sformatf(
                  "performance window holds %0d REF of rank %0d, fewer than floor(%0.1f tREFI) - 1",
                  env.perf.win_refs(
                      r
                  ),
                  r,
                  real'(env.perf.cycles) / real'(env.perf.refi_cycles())
                  ));
      else env.sb.n_pass++;
    end
  endfunction

  // A performance target of the requirements: printed as MET or MISS (elb_perf_mon::target), and
  // a miss fails the test with the error "performance target missed: <what>".
  function void require_target(string what, real fig, real tgt, bit higher_better, string unit_s,
                               string note = "");
    bit met;
    met = higher_better ? (fig >= tgt) : (fig <= tgt);
    env.perf.target(what, fig, tgt, higher_better, unit_s, note);
    if (!met)
      env.error($sformatf(
                "performance target missed: %s: %0.2f %s, target %s %0.2f %s",
                what,
                fig,
                unit_s,
                str_if(
                    higher_better, ">=", "<="
                ),
                tgt,
                unit_s
                ));
    else env.sb.n_pass++;
  endfunction

  // Waits until the refresh of every rank is in steady state under the load the test has
  // started (elb_perf_mon: pulled-in credit spent or kept full, and under a saturating load the
  // REF forced by the postponement limit issued), at most max_refi tREFI; then opens the window.
  task start_steady_window(bit saturating, int unsigned max_refi = 32);
    longint unsigned k, lim;
    env.perf.arm_steady(saturating);
    lim = longint'(max_refi) * longint'(env.perf.refi_cycles());
    k   = 0;
    while (!env.perf.all_steady() && k < lim) begin
      env.wait_core(16);
      k += 16;
    end
    if (!env.perf.all_steady())
      env.error($sformatf("refresh of some rank not in steady state after %0d tREFI", max_refi));
    note($sformatf(
         "refresh steady after %0d core cycles of load%s; window opens",
         k,
         str_if(
             saturating, " (saturating: the first forced REF issued)", ""
         )
         ));
    env.perf.start();
  endtask

  // ---- Display latency (requirement: display port at top QoS, the other five ports
  // saturating, worst read latency within 250 core cycles, one refresh excepted) ----
  // Bring-up with the firmware settings of the display latency tests: RD_HP_RESERVE 16,
  // SCHED_PROMOTE 512, then SCHED_DRAIN 16 writes per run and a read wait of 64 cycles.
  task bring_up_display_qos();
    env.cfg.rd_hp_reserve  = 16;
    env.cfg.promote_cycles = 512;
    bring_up();
    env.fw.wr(elb_reg_pkg::ELB_REG_SCHED_DRAIN_OFFSET,
              (32'(16) << elb_reg_pkg::ELB_REG_SCHED_DRAIN_MAX_WRITES_LSB) |
              (32'(64) << elb_reg_pkg::ELB_REG_SCHED_DRAIN_RD_WAIT_LSB));
  endtask

  // Display port dp's read latencies of the window (AR handshake to the first R handshake, core
  // cycles): percentiles, the reads counted and excepted (elb_perf_mon, "one refresh excepted"),
  // the worst counted read against 250 core cycles with six ports (a miss fails the test), and
  // printed as information with fewer (the target is vision_main's, with five other ports).
  // Fails when the display completed no read or every read was excepted.
  function void check_display_latency(int unsigned dp, string what);
    int unsigned l50, l99, lmax, lclean, n_exc;
    l50 = elb_perf_mon::pct(env.perf.lat_port[dp], 50);
    l99 = elb_perf_mon::pct(env.perf.lat_port[dp], 99);
    lmax = elb_perf_mon::pct(env.perf.lat_port[dp], 100);
    lclean = elb_perf_mon::pct(env.perf.lat_clean[dp], 100);
    n_exc = env.perf.lat_port[dp].size() - env.perf.lat_clean[dp].size();
    $display("[perf]   display port %0d: %0d reads, latency p50 %0d, p99 %0d, max %0d %s", dp,
             env.perf.lat_port[dp].size(), l50, l99, lmax, "core cycles");
    $display("[perf]   display port %0d: %0d reads counted, %0d excepted (%s); %s %0d", dp,
             env.perf.lat_clean[dp].size(), n_exc, "a REF of their rank overlaps", "worst counted",
             lclean);
    if (env.perf.lat_port[dp].size() == 0) env.error("the display port completed no read");
    if (env.perf.lat_clean[dp].size() == 0) env.error("every display read overlapped a refresh");
    if (env.cfg.num_ports >= 6)
      require_target(what, real'(lclean), 250.0, 0, "core cycles", $sformatf(
                     "DQ utilization %0.1f %%; worst over all reads %0d (%0d reads excepted)",
                     env.perf.dq_util(),
                     lmax,
                     n_exc
                     ));
    else
      note($sformatf(
           "display worst read latency %0d core cycles, %0d over all reads (%s)",
           lclean,
           lmax,
           "the 250-cycle target is vision_main's"
           ));
  endfunction

  // Firmware bring-up, then the memory model's checker rules for the test.
  task bring_up(bit [7:0] ports = 8'hFF);
    bit ok;
    env.apply_refresh_check();
    env.fw.bring_up(ports & 8'((1 << env.cfg.num_ports) - 1), ok);
    if (!ok) env.error("bring-up failed");
  endtask

  // Before a second INIT_CTRL.START (init unit specification, "Second start"): ports off, the
  // closed page policy so that idle banks are precharged, and STATUS.QUIESCED = 1 (polled every
  // 50 cycles, at most 100 times). The DRAM content is lost at the start: the reference model
  // forgets it. Firmware restores its scheduler settings after the init (program_sched).
  task quiesce_for_init();
    bit [31:0] v;
    int unsigned k;
    env.fw.enable_ports(8'h0);
    env.fw.wr(elb_reg_pkg::ELB_REG_SCHED_CTRL_OFFSET,
              (32'(1) << elb_reg_pkg::ELB_REG_SCHED_CTRL_PAGE_POLICY_LSB) |
              (32'(1) << elb_reg_pkg::ELB_REG_SCHED_CTRL_FWD_EN_LSB));
    k = 0;
    do begin
      env.wait_core(50);
      env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, v);
      k++;
    end while (!v[elb_reg_pkg::ELB_REG_STATUS_QUIESCED_LSB] && k < 100);
    if (!v[elb_reg_pkg::ELB_REG_STATUS_QUIESCED_LSB])
      env.error($sformatf("STATUS %08h: channel not quiesced before the second start", v));
    else env.sb.n_pass++;
    env.model.clear();
  endtask

  // Single INCR burst of full-bus beats (write data random).
  function elb_axi_txn burst(int unsigned p, bit write, bit [63:0] addr, int unsigned bytes,
                             bit [7:0] id = 0);
    elb_traffic g = new(env.cfg, p, name);
    elb_axi_txn t;
    t = g.make_incr(write, addr, bytes);
    t.id = id;
    return t;
  endfunction

  // Frame buffers of the camera tests: region p at p MB. A 1 MB stride changes only row bits,
  // so without hashing every region would sit in the same banks and the streams would only
  // meet in row conflicts. As firmware would set it up for such buffers, the second BA bit is
  // XOR-hashed with the row bit of address bit 20 and, with two ranks, address bit 17 (rank)
  // is set for regions 2 and 3 (mod 4): the six 64 KB regions then fall into the four groups
  // of eight banks {rank, BA1} (each region spans every BG and both values of BA0). With
  // +DV_CAM_LAYOUT=0 the regions stay at p MB without hashing (for comparison).
  function void camera_regions(int unsigned np, ref bit [63:0] region[DV_MAX_PORTS]);
    int unsigned rb;
    int unsigned layout;
    string how;
    if (!$value$plusargs("DV_CAM_LAYOUT=%d", layout)) layout = 1;
    rb = 63;
    for (int i = 0; i < 18; i++) if (env.cfg.map_row[i] == 20) rb = i;
    for (int unsigned p = 0; p < np; p++) begin
      region[p] = 64'(p) << 20;
      if (layout != 0 && env.cfg.map_rank < 63 && ((p >> 1) & 1) != 0)
        region[p] |= 64'(1) << env.cfg.map_rank;
    end
    if (layout != 0 && rb < 63) begin
      env.cfg.xor_ba_en[1]  = 1;
      env.cfg.xor_ba_row[1] = rb;
    end
    how = "at p MB, no bank hashing";
    if (layout != 0) how = "at p MB, BA1 XOR the row bit of address bit 20";
    if (layout != 0 && env.cfg.map_rank < 63) how = {how, ", regions 2 and 3 (mod 4) on rank 1"};
    note({"frame regions ", how});
  endfunction

  // Firmware settings of the camera tests, before bring_up(): frame regions and bank hashing
  // (camera_regions), reads promoted after 1024 core cycles, and with six ports the write-data
  // slots given to the two writing ports (ISP, ports 0 and 1: 12 each of the pool's 32) with
  // drain watermarks inside what they can queue (16 down to 4 of their 24 writes).
  function void camera_setup(int unsigned np, ref bit [63:0] region[DV_MAX_PORTS]);
    camera_regions(np, region);
    env.cfg.promote_cycles = 1024;
    if (np >= 6) begin
      env.cfg.wr_quota_port[0] = env.cfg.hw.wr_pool * 3 / 8;
      env.cfg.wr_quota_port[1] = env.cfg.hw.wr_pool * 3 / 8;
      env.cfg.wr_hi_wm = env.cfg.hw.wr_pool / 2;
      env.cfg.wr_lo_wm = env.cfg.hw.wr_pool / 8;
    end
  endfunction

  // Waits for the end of every burst in flight; a port still busy after max_cycles fails.
  task finish(int unsigned max_cycles = 50000);
    bit ok;
    env.drain(max_cycles, ok);
    env.wait_core(50);
  endtask

  // Sizes of the exclusive pairs: mostly within one granule, every fourth one of two granules
  // (128 bytes in vision_main, 64 in dashcam_lite): an exclusive burst over several granules.
  function int unsigned excl_bytes(int unsigned i);
    int unsigned gb;
    gb = env.cfg.gran_bytes;
    if (i % 4 == 3) return (gb >= 64) ? 128 : 64;
    return (i % 2 == 0) ? gb : gb / 2;
  endfunction

  // Exclusive read of size bytes at a (aligned), then the exclusive write of new data to it.
  task excl_pair(int unsigned p, bit [63:0] a, int unsigned bytes, bit [7:0] id);
    elb_axi_txn r, w;
    elb_traffic  g = new(env.cfg, p, "excl");
    int unsigned sz;
    sz = (bytes < env.cfg.bus_bytes) ? bytes : env.cfg.bus_bytes;
    a = (a / 64'(bytes)) * 64'(bytes);
    r = new();
    r.write = 0;
    r.id = id;
    r.addr = a;
    r.size = 3'(elb_traffic::log2(sz));
    r.len = 8'(bytes / sz - 1);
    r.burst = 2'd1;
    r.lock = 1;
    r.tag = "excl";
    env.axi[p].push(r);
    while (r.t_done == 0 && !r.dropped) env.wait_core(1);
    w = new();
    w.write = 1;
    w.id = id;
    w.addr = a;
    w.size = r.size;
    w.len = r.len;
    w.burst = 2'd1;
    w.lock = 1;
    w.tag = "excl";
    g.fill_full(w);
    env.axi[p].push(w);
    while (w.t_done == 0 && !w.dropped) env.wait_core(1);
  endtask

  // ---- Scheduler datapath ----
  // System address of a granule (rank, bg, ba, row, granule column) under the programmed map:
  // the inverse of elb_dv_cfg::dram_addr (elb_dv_cfg::sys_addr).
  function bit [63:0] sys_addr(int unsigned rank, int unsigned bg, int unsigned ba,
                               int unsigned row, int unsigned gcol);
    return env.cfg.sys_addr(rank, bg, ba, row, gcol);
  endfunction
endclass
