// elb_test_drain_read_wait: the read-wait bound of the write drain. A reader on port 1 reads
// single granules at normal priority (AxQOS in the normal class), one at a time with a random
// gap, from banks that no write uses (bank addresses 2 and 3 of rank 0); a writer on port 0
// writes granule bursts to random rows of the other banks. The test programs the drain
// watermarks, the read-wait limit T (SCHED_DRAIN.RD_WAIT) and a write limit per run
// (SCHED_DRAIN.MAX_WRITES). The read sequence runs twice: first with no writer, which gives the
// reads' worst latency without writes (L0), then with the writer offering writes continuously, so
// that the write pool stays above the low watermark and runs follow each other. The bound of the
// transaction scheduler's specification for a normal read under continuous writes is
// L0 + T + 3 + NB * tCCD_S + tWTR_L (NB banks, timing in core cycles as the register block
// converts it); every read of the second pass must be within it. Latency is measured from the AR
// handshake to the first R handshake in core cycles. The test also requires that drain runs took
// place (SCHED_STATUS.DRAIN seen set) and that the write pool was above the low watermark in at
// least half of the status samples of the second pass. Reads never share a bank with writes, so
// what the bound covers is the drain itself, not write recovery in the read's bank.
// The bound holds with drain_req_i low (the specification's precondition): a refresh raises it,
// so reads that overlap a refresh window (a REF issued between the AR handshake and the first R
// beat, or the AR handshake within tRFC after a REF, as the performance monitor defines it) are
// excepted in both passes, counted and printed; at least three quarters of each pass must remain.
// Every beat is checked by the scoreboard.
class elb_test_drain_read_wait extends elb_test_base;
  int unsigned n_reads = 150;
  int unsigned rd_rows = 4;
  int unsigned rd_cols = 32;
  int unsigned wr_rows = 64;
  int unsigned rd_wait;  // T, SCHED_DRAIN.RD_WAIT
  int unsigned max_wr;  // SCHED_DRAIN.MAX_WRITES
  bit writer_on;
  int unsigned n_samples;
  int unsigned n_drain;
  int unsigned n_above_lo;

  function new(elb_tb_env e);
    super.new(e, "drain_read_wait");
  endfunction

  // A DDR4 distance of n nCK between two commands on the same DFI phase, in core cycles, as the
  // register block converts it (doc/registers.rst: max(1, ceil(n / R))).
  function int unsigned core_cycles(int unsigned n);
    int unsigned r, v;
    r = env.cfg.hw.dfi_ratio;
    v = (n + r - 1) / r;
    return (v < 1) ? 1 : v;
  endfunction

  // Random granule of the read region: rows 0 .. rd_rows-1, bank address 2 or 3, columns below
  // rd_cols, every bank group.
  function bit [63:0] rd_addr();
    return sys_addr(0, $urandom % env.cfg.hw.num_bg, 2 + $urandom % 2, $urandom % rd_rows,
                    $urandom % rd_cols);
  endfunction

  // Writes of four granules (from an even column, over the bank groups) to random rows of bank
  // address 0 or 1.
  task writer();
    elb_traffic g;
    g = new(env.cfg, 0, "writer");
    while (writer_on) begin
      while (writer_on && env.axi[0].pending() < 8) begin
        elb_axi_txn t;
        t = g.make_incr(
            1,
            sys_addr(
                0, 0, $urandom % 2, $urandom % wr_rows, ($urandom % (1 << env.cfg.gcol_w)) & ~1
            ),
            4 * env.cfg.gran_bytes
        );
        t.port = 0;
        env.axi[0].push(t);
      end
      env.wait_core(1);
    end
  endtask

  // Samples SCHED_STATUS every 100 core cycles while the writer runs.
  task sampler();
    while (writer_on) begin
      bit [31:0] v;
      int unsigned wr_used;
      env.fw.rd(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, v);
      wr_used = (v >> elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB) &
          ((1 << elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_W) - 1);
      n_samples++;
      if (v[elb_reg_pkg::ELB_REG_SCHED_STATUS_DRAIN_LSB]) n_drain++;
      if (wr_used > env.cfg.wr_lo_wm) n_above_lo++;
      env.wait_core(100);
    end
  endtask

  // The read sequence (the same addresses and gaps in both passes); returns the latencies.
  task reads(ref bit [63:0] addr[$], ref int unsigned gap[$], ref int unsigned lat[$],
             output int unsigned n_ref);
    lat.delete();
    n_ref = 0;
    foreach (addr[i]) begin
      elb_axi_txn r;
      r = burst(1, 0, addr[i], env.cfg.gran_bytes, 8'(i % 2));
      r.port = 1;
      r.qos = 4'd8;
      env.axi[1].push(r);
      while (r.t_done == 0 && !r.dropped) env.wait_core(1);
      if (env.perf.in_refresh(r.t_addr, r.t_first)) n_ref++;
      else lat.push_back(int'((r.t_first - r.t_addr + env.cfg.core_ps - 1) / env.cfg.core_ps));
      env.wait_core(gap[i]);
    end
  endtask

  virtual task run();
    bit [63:0] addr[$];
    int unsigned gap[$];
    int unsigned lat0[$], lat[$];
    int unsigned nb, l0, lmax, bound, ccd_s, wtr_l;
    int unsigned n_ref0, n_ref1;
    nb = env.cfg.hw.num_ranks * env.cfg.hw.num_bg * env.cfg.hw.banks_per_bg;
    rd_wait = 64;
    max_wr = env.cfg.hw.wr_pool / 2;
    env.cfg.promote_cycles = 0;
    env.cfg.wr_hi_wm = env.cfg.hw.wr_pool / 2;
    env.cfg.wr_lo_wm = env.cfg.hw.wr_pool / 8;
    // The writer holds most of the write-data slots, so it can keep the pool above the high
    // watermark.
    env.cfg.wr_quota_port[0] = env.cfg.hw.wr_pool - env.cfg.hw.wr_pool / 8;
    bring_up();
    env.fw.wr(elb_reg_pkg::ELB_REG_SCHED_DRAIN_OFFSET,
              (32'(max_wr) << elb_reg_pkg::ELB_REG_SCHED_DRAIN_MAX_WRITES_LSB) |
              (32'(rd_wait) << elb_reg_pkg::ELB_REG_SCHED_DRAIN_RD_WAIT_LSB));
    for (int unsigned p = 0; p < 2; p++) env.axi[p].set_backpressure(100, 100, 100);
    env.axi[0].max_wr_out = 12;
    for (int unsigned r = 0; r < rd_rows; r++)
      for (int unsigned ba = 2; ba < 4; ba++)
        env.fill(1, sys_addr(0, 0, ba, r, 0), rd_cols * env.cfg.hw.num_bg * env.cfg.gran_bytes);
    for (int unsigned i = 0; i < n_reads; i++) begin
      addr.push_back(rd_addr());
      gap.push_back($urandom % 40);
    end
    ccd_s = core_cycles(env.cfg.tm.ccd_s);
    wtr_l = core_cycles(env.cfg.tm.al + env.cfg.tm.cwl + env.cfg.tm.pl + 4 + env.cfg.tm.wtr_l);
    note($sformatf("watermarks %0d / %0d, RD_WAIT %0d, MAX_WRITES %0d; tCCD_S %0d, tWTR_L %0d \
core cycles, %0d banks", env.cfg.wr_hi_wm, env.cfg.wr_lo_wm, rd_wait, max_wr, ccd_s, wtr_l, nb));

    // Pass 1: no writes.
    reads(addr, gap, lat0, n_ref0);
    l0 = elb_perf_mon::pct(lat0, 100);

    // Pass 2: writes offered continuously.
    n_samples = 0;
    n_drain = 0;
    n_above_lo = 0;
    writer_on = 1;
    fork
      writer();
      sampler();
    join_none
    env.wait_core(1000);
    reads(addr, gap, lat, n_ref1);
    writer_on = 0;
    wait fork;
    finish(100000);
    lmax  = elb_perf_mon::pct(lat, 100);
    bound = l0 + rd_wait + 3 + nb * ccd_s + wtr_l;
    $display("[perf]   normal read latency without writes: p50 %0d, max %0d; with writes offered \
continuously: p50 %0d, max %0d, bound %0d core cycles (measured by `%s`)",
             elb_perf_mon::pct(lat0, 50), l0, elb_perf_mon::pct(lat, 50), lmax, bound,
             env.perf.make_target);
    note($sformatf(
         "reads overlapping a refresh window (excepted): %0d without writes, %0d with",
         n_ref0,
         n_ref1
         ));
    if (4 * lat0.size() < 3 * n_reads || 4 * lat.size() < 3 * n_reads)
      env.error($sformatf(
                "too many reads overlap a refresh: %0d and %0d of %0d remain",
                lat0.size(),
                lat.size(),
                n_reads
                ));
    else env.sb.n_pass++;
    note($sformatf("status samples with the writer on: %0d, drain set in %0d, write pool above \
the low watermark in %0d", n_samples, n_drain, n_above_lo));
    if (lmax > bound)
      env.error($sformatf(
                "worst normal read latency %0d core cycles under a continuous write \
drain, above the read-wait bound %0d (%0d + T %0d + 3 + %0d x tCCD_S %0d + tWTR_L %0d)",
                lmax,
                bound,
                l0,
                rd_wait,
                nb,
                ccd_s,
                wtr_l
                ));
    if (n_drain == 0) env.error("no drain run seen in SCHED_STATUS while the writer was on");
    if (2 * n_above_lo < n_samples)
      env.error(
          $sformatf(
          "write pool above the low watermark in only %0d of %0d samples", n_above_lo, n_samples));
  endtask
endclass
