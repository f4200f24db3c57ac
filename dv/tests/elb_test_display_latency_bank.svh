// elb_test_display_latency_bank: the display latency requirement ("Display port at top QoS, with
// the other five ports saturating: worst read latency within 250 core cycles, one refresh
// excepted") under background traffic aimed at the display's banks. Port 0 is the display:
// INCR reads of 8 full-bus beats (256 bytes in vision_main, 64 in dashcam_lite), sequential from
// 0x2000000, at AxQOS 15 (class HIGH at the reset QOS_CLASS), four outstanding, R never
// backpressured. Ports 1 to 5 at AxQOS 0 offer single-granule reads and writes without a break
// (up to 16 of each outstanding per port, half of the writes with random byte strobes:
// read-modify-writes), every one to the rank and bank of the display's next read, in a random
// bank group and a random other row (elb_traffic_same_bank). Firmware: the reset address map in
// vision_main (dashcam_lite, whose map the reset values do not fit, keeps the bring-up map), open
// page policy, RD_HP_RESERVE 16, SCHED_DRAIN 16 writes and 64 cycles, SCHED_PROMOTE 512.
// Measured over 16,000 core cycles of load from its start (the window closes when the display's
// last read is answered): the display's worst read latency (AR handshake to the first R
// handshake) of the reads counted (a REF of the read's rank that
// overlaps it excepts it, elb_perf_mon) against 250 core cycles in vision_main (printed in
// dashcam_lite). Every beat of every port is checked. Progress of the other ports: each completes
// reads and writes with no gap between completions (or from the window's start or to its end)
// longer than the bound that the promotion rule gives (progress_bound).
class elb_test_display_latency_bank extends elb_test_base;
  localparam int unsigned LOAD_CYCLES = 16000;
  localparam int unsigned N_ROWS = 16;  // rows of the background, above the display's row
  elb_axi_txn bg_q[DV_MAX_PORTS][$];  // every background burst, for the progress check

  function new(elb_tb_env e);
    super.new(e, "display_latency_bank");
  endfunction

  // Core cycles of a DRAM time in nCK (rounded up).
  function int unsigned core(int unsigned nck);
    return (nck + env.cfg.hw.dfi_ratio - 1) / env.cfg.hw.dfi_ratio;
  endfunction

  // Longest a saturating port may go without completing a read (or a write), from the
  // transaction scheduler's rules ("Promotion and aging", "Wait of a high-priority read"): its
  // oldest pooled request is promoted (a write: urgent) within SCHED_PROMOTE + 1 cycles; it then
  // is at level 0 of its bank, oldest first, behind at most the pool sizes' WN + RN - 1 column
  // commands, each of which may cost a row change (tRC); its next request enters the pool within
  // one grant of each other port (round robin, NP - 1 more row changes); refresh may hold the
  // rank for the postponement limit plus one REF (tRFC each); the read's own activate, CAS
  // latency and the 18 cycles of the latency budget's stages follow.
  function int unsigned progress_bound();
    int unsigned n_cmd;
    n_cmd = env.cfg.hw.rd_pool + env.cfg.hw.wr_pool - 1 + env.cfg.num_ports - 1;
    return env.cfg.promote_cycles + 1 + n_cmd * core(
        env.cfg.tm.rc
    ) + (env.cfg.ref_postpone + 1) * core(
        env.cfg.tm.rfc
    ) + core(
        env.cfg.tm.rcd + env.cfg.tm.cl
    ) + 18;
  endfunction

  // Keeps port p's read and write queues each at least depth bursts deep (no break in either
  // direction while the other waits for its outstanding limit).
  task feed_rw(int unsigned p, elb_traffic_same_bank g, int unsigned depth);
    elb_axi_txn t;
    while (!env.feed_stop[p]) begin
      while (env.axi[p].ar_q.size() < depth) begin
        t = g.make_rw(0);
        bg_q[p].push_back(t);
        env.axi[p].push(t);
      end
      while (env.axi[p].aw_q.size() < depth) begin
        t = g.make_rw(1);
        bg_q[p].push_back(t);
        env.axi[p].push(t);
      end
      env.wait_core(1);
    end
  endtask

  // The progress check of port p, one direction: the completions (B or last R handshake) in the
  // window, and the longest gap between window start, completions and window end.
  function void check_progress(int unsigned p, bit write, int unsigned bound);
    longint unsigned t0, t1, prev, gap, worst;
    longint unsigned done[$];
    t0 = env.perf.t_start;
    t1 = env.perf.t_stop;
    foreach (bg_q[p][i])
    if (bg_q[p][i].write == write && bg_q[p][i].t_done >= t0 && bg_q[p][i].t_done <= t1)
      done.push_back(bg_q[p][i].t_done);
    done.sort();
    prev  = t0;
    worst = 0;
    foreach (done[i]) begin
      gap = done[i] - prev;
      if (gap > worst) worst = gap;
      prev = done[i];
    end
    if (t1 - prev > worst) worst = t1 - prev;
    worst = worst / env.cfg.core_ps;
    note($sformatf(
         "port %0d: %0d %s completed in the window, longest gap %0d core cycles (bound %0d)",
         p,
         done.size(),
         str_if(
             write, "writes", "reads"
         ),
         worst,
         bound
         ));
    if (worst > bound)
      env.error($sformatf(
                "port %0d starved: no %s completed for %0d core cycles, above the bound %0d",
                p,
                str_if(
                    write, "write", "read"
                ),
                worst,
                bound
                ));
    else env.sb.n_pass++;
  endfunction

  virtual task run();
    elb_traffic_raster disp;
    elb_traffic_same_bank bg[DV_MAX_PORTS];
    bit [63:0] disp_base;
    longint unsigned blk;
    int unsigned np, dp, rank, bg_i, ba, row, gcol, bound;
    np = env.cfg.num_ports;
    dp = 0;
    disp_base = 64'h0200_0000;
    if (np >= 6) env.cfg.reset_map();
    env.cfg.page_policy = 0;
    // One row of every bank of the rank: the system bits below the lowest row bit (the rank
    // bit is above the row in both maps used here).
    blk = 64'(1) << env.cfg.map_row[0];
    bring_up_display_qos();
    env.cfg.dram_addr(disp_base, rank, bg_i, ba, row, gcol);
    note($sformatf(
         "%s; display rows from 0x%0h: rank %0d row 0x%0h; background rows 0x%0h to 0x%0h",
         str_if(
             np >= 6, "reset address map", "bring-up address map"
         ),
         disp_base,
         rank,
         row,
         row + 1,
         row + N_ROWS
         ));
    // The display frame is one row of every bank; the background's rows follow it. Both are
    // written first, so that every read beat is checked and every partial write merges into
    // known data.
    env.fill(dp, disp_base, blk, 4096);
    begin
      longint unsigned part;
      part = ((longint'(N_ROWS) * blk / (np - 1)) / 4096) * 4096;
      for (int unsigned p = 1; p < np; p++) begin
        automatic int unsigned pp = p;
        automatic bit [63:0] a = disp_base + blk + 64'((p - 1) * part);
        automatic longint unsigned n = (p == np - 1) ? N_ROWS * blk - (np - 2) * part : part;
        fork
          env.fill(pp, a, n, 4096);
        join_none
      end
      wait fork;
    end
    disp = new(env.cfg, dp, "display", 0, disp_base, 4096, int'(blk / 4096), 4096);
    disp.burst_bytes = 8 * env.cfg.bus_bytes;
    disp.qos = 4'd15;
    disp.id_lo = 0;
    disp.id_hi = 3;
    env.axi[dp].max_rd_out = 4;
    env.axi[dp].set_backpressure(100, 100, 100);
    for (int unsigned p = 1; p < np; p++) begin
      bg[p] = new(env.cfg, p, "same_bank", disp);
      bg[p].qos = 4'd0;
      for (int unsigned r = 1; r <= N_ROWS; r++) bg[p].rows.push_back(row + r);
      env.axi[p].max_rd_out = 16;
      env.axi[p].max_wr_out = 16;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    note($sformatf(
         "display on port %0d: %0d-byte INCR reads at AxQOS 15, four outstanding; %0d ports %s",
         dp,
         disp.burst_bytes,
         np - 1,
         "with single-granule reads and writes to its next read's rank and bank"
         ));
    env.perf.start();
    fork
      env.feed(dp, disp, 4);
    join_none
    for (int unsigned p = 1; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_rw(pp, bg[pp], 2);
      join_none
    end
    env.wait_core(LOAD_CYCLES);
    // The display stops first and the window closes once its last read is answered, so that
    // every display read of the window counts under the full background load.
    env.feed_stop[dp] = 1;
    begin
      int unsigned k;
      k = 0;
      while (!env.axi[dp].idle() && k < LOAD_CYCLES) begin
        env.wait_core(1);
        k++;
      end
      if (!env.axi[dp].idle())
        env.error($sformatf("display reads unanswered %0d core cycles after the load", k));
    end
    env.perf.stop();
    for (int unsigned p = 1; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(100000);
    env.perf.report();
    check_display_latency(dp, "display worst read latency, five ports on its banks");
    bound = progress_bound();
    if (bound >= LOAD_CYCLES) env.error("progress bound not below the window: check cannot run");
    for (int unsigned p = 1; p < np; p++) begin
      check_progress(p, 0, bound);
      check_progress(p, 1, bound);
    end
  endtask
endclass
