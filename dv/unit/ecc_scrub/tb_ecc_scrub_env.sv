// tb_ecc_scrub_env: one elb_ecc_scrub against a reference of the address walk written from the
// specification (doc/units/ecc.rst, "Patrol scrubber"): every taken read must name the granule
// the walk rule gives (start, increment, wrap after the end address or before a rank that is not
// enabled), reads must be spaced by at least the interval (exactly the interval when nothing else
// limits them), at most two may be in flight, and the counts (results, corrected, uncorrectable,
// passes, pass pulses) must equal the read-path model's. The read-path model takes offers with
// random backpressure and returns results in order after a random latency with random classes;
// a read it marks lost retires with a lost_i pulse instead of a result and is counted nowhere (no
// result, no pass), and IN_FLIGHT falls with it ("Reset, flush and elaboration checks").
// Phases: walk with backpressure and an end address moved while running, exact rate, the
// in-flight bound, hold, ECC off, start above end, rank wrap, flush (the walk restarts at the
// start and an offer not taken is dropped; the reads in flight stay and their results count
// after it), lost reads (mixed with results while walking; an uncorrectable stop: the read of
// the replay buffer lost, the read still queued returning after the flush), clears.
`include "elb_typedefs.svh"

module tb_ecc_scrub_env #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "scrub"
) (
    output logic        done_o,
    output int unsigned n_check_o,
    output int unsigned n_fail_o
);

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned A = ELB_RANK_W + ELB_BG_W + ELB_BA_W + ELB_ROW_W + ELB_GCOL_W;
  localparam int unsigned RANK_LSB = A - ELB_RANK_W;
  localparam longint unsigned AMASK = (64'd1 << A) - 1;
  localparam int unsigned NR = CFG.num_ranks;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  elb_pkg::elb_csr_t csr;
  logic cnt_clr;
  logic hold;
  logic flush;
  logic rd_valid;
  logic rd_ready;
  elb_dram_addr_t rd_addr;
  logic done_valid;
  logic done_ce;
  logic done_ue;
  logic lost;
  logic pass;
  elb_pkg::elb_scrub_walk_t sts;

  elb_ecc_scrub #(
      .CFG        (CFG),
      .dram_addr_t(elb_dram_addr_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .cnt_clr_i         (cnt_clr),
      .hold_i            (hold),
      .flush_i           (flush),
      .scrub_rd_valid_o  (rd_valid),
      .scrub_rd_ready_i  (rd_ready),
      .scrub_rd_addr_o   (rd_addr),
      .scrub_done_valid_i(done_valid),
      .scrub_done_ce_i   (done_ce),
      .scrub_done_ue_i   (done_ue),
      .lost_i            (lost),
      .pass_o            (pass),
      .sts_o             (sts)
  );

  initial begin
    forever begin
      #1250;
      clk = ~clk;
    end
  end

  function automatic void check(input bit ok, input string msg);
    n_check_o++;
    if (!ok) begin
      n_fail_o++;
      if (n_fail_o <= 12) $display("ecc_scrub %s: FAIL at %0t ps: %s", NAME, $time, msg);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reference of the walk
  // ------------------------------------------------------------------------------------------
  function automatic bit rank_on(longint unsigned a);
    return csr.init.rank_en[(a>>RANK_LSB)&((64'd1<<ELB_RANK_W)-1)];
  endfunction

  // The granule after a, and whether a is the last of its pass, from the registers now.
  function automatic longint unsigned walk_next(longint unsigned a, output bit last);
    longint unsigned s;
    longint unsigned e;
    longint unsigned n;
    s = 64'(csr.scrub.start_addr) & AMASK;
    e = 64'(csr.scrub.end_addr) & AMASK;
    n = (a + 1) & AMASK;
    last = (a >= e) || !rank_on(n);
    return last ? s : n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Read-path model and the checks of every cycle
  // ------------------------------------------------------------------------------------------
  // due: the cycle its result (or its loss) comes; last: the last read of its pass; lost: it
  // retires with lost_i and no result.
  typedef struct {
    longint unsigned due;
    bit last;
    bit lost;
  } rd_t;
  rd_t q[$];

  longint unsigned cyc;
  longint unsigned exp_addr;
  longint unsigned last_due;
  longint unsigned last_xfer;
  int unsigned int_at_xfer;
  bit have_xfer;
  bit exact_rate;
  bit hold_ready_low;
  int unsigned p_ready;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned p_lost;  // percent of the taken reads the model loses
  int unsigned n_lost;  // losses driven
  int unsigned n_lost_last;  // ... of them the last read of a pass
  int unsigned n_xfer;
  int unsigned max_inflight;
  longint unsigned e_gran;
  longint unsigned e_ce;
  longint unsigned e_ue;
  longint unsigned e_pass;
  longint unsigned n_pulse;

  // Inputs change at the falling edge, so the rising edge samples them stable.
  always @(negedge clk) begin
    rd_ready <= !hold_ready_low && (($urandom() % 100) < p_ready);
    // One retirement per cycle at most, of the oldest read: its result or its loss, never both.
    if (q.size() > 0 && q[0].due <= cyc + 1 && q[0].lost) begin
      lost <= 1'b1;
      done_valid <= 1'b0;
      done_ce <= 1'b0;
      done_ue <= 1'b0;
    end else if (q.size() > 0 && q[0].due <= cyc + 1) begin
      int unsigned k;
      k = $urandom() % 10;
      lost <= 1'b0;
      done_valid <= 1'b1;
      done_ce <= (k < 3);
      done_ue <= (k == 3);
    end else begin
      lost <= 1'b0;
      done_valid <= 1'b0;
      done_ce <= 1'b0;
      done_ue <= 1'b0;
    end
  end

  always @(posedge clk) begin
    cyc++;
    if (rst_n) begin
      check(sts.waiting == rd_valid, "SCRUB_STATUS.WAITING differs from the offer");
      check(int'(sts.in_flight) == q.size(), $sformatf(
            "IN_FLIGHT %0d, model %0d", sts.in_flight, q.size()));
      if (rd_valid && rd_ready) begin
        bit last;
        longint unsigned lat;
        check(64'(rd_addr) == exp_addr, $sformatf(
              "read of granule %0h, walk expects %0h", rd_addr, exp_addr));
        check(q.size() < 2, $sformatf("read taken with %0d in flight", q.size()));
        if (have_xfer) begin
          check(cyc - last_xfer >= int_at_xfer, $sformatf(
                "reads %0d cycles apart, interval %0d", cyc - last_xfer, int_at_xfer));
          if (exact_rate)
            check(cyc - last_xfer == int_at_xfer, $sformatf(
                  "reads %0d cycles apart with nothing holding them, interval %0d",
                  cyc - last_xfer,
                  int_at_xfer
                  ));
        end
        exp_addr = walk_next(exp_addr, last);
        lat = lat_min + ($urandom() % (lat_max - lat_min + 1));
        last_due = (cyc + lat > last_due) ? cyc + lat : last_due + 1;
        q.push_back('{due: last_due, last: last, lost: (($urandom() % 100) < p_lost)});
        last_xfer   = cyc;
        int_at_xfer = csr.scrub.interval;
        have_xfer   = 1'b1;
        n_xfer++;
      end
      if (done_valid) begin
        check(q.size() > 0, "result returned with no read in flight (model)");
        if (q.size() > 0) begin
          e_gran++;
          if (done_ce) e_ce++;
          if (done_ue) e_ue++;
          if (q[0].last) e_pass++;
          void'(q.pop_front());
        end
      end
      // A lost read leaves the reads in flight counted nowhere: no result, no pass.
      if (lost) begin
        check(q.size() > 0 && q[0].lost && !done_valid, "loss with no lost read in flight (model)");
        if (q.size() > 0) begin
          n_lost++;
          if (q[0].last) n_lost_last++;
          void'(q.pop_front());
        end
      end
      if (q.size() > max_inflight) max_inflight = q.size();
      if (pass) n_pulse++;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phase helpers
  // ------------------------------------------------------------------------------------------
  task automatic cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_xfers(int unsigned n, int unsigned limit);
    int unsigned n0;
    int unsigned k;
    n0 = n_xfer;
    k  = 0;
    while (n_xfer < n0 + n && k < limit) begin
      @(negedge clk);
      k++;
    end
    check(n_xfer >= n0 + n, $sformatf("only %0d of %0d reads in %0d cycles", n_xfer - n0, n, k));
  endtask

  // Scrubber off, offer taken, results back; then the counts and the idle status are checked.
  task automatic stop_and_check(string what);
    int unsigned k;
    csr.scrub.interval = '0;
    p_ready = 100;
    k = 0;
    while ((rd_valid || q.size() > 0) && k < 2000) begin
      @(negedge clk);
      k++;
    end
    cycles(3);
    check(!rd_valid && q.size() == 0, {what, ": scrubber did not stop"});
    check(sts.granules == 32'(e_gran), $sformatf(
          "%s: SCRUB_GRANULES %0d, model %0d", what, sts.granules, e_gran));
    check(sts.ce == 32'(e_ce), $sformatf("%s: SCRUB_CE %0d, model %0d", what, sts.ce, e_ce));
    check(sts.ue == 32'(e_ue), $sformatf("%s: SCRUB_UE %0d, model %0d", what, sts.ue, e_ue));
    check(sts.passes == 32'(e_pass) && n_pulse == e_pass, $sformatf(
          "%s: SCRUB_PASSES %0d, pass pulses %0d, model %0d", what, sts.passes, n_pulse, e_pass));
    check(!sts.active && sts.in_flight == 0, $sformatf(
          "%s: status active %0d in flight %0d when off", what, sts.active, sts.in_flight));
    check(64'(sts.addr) == (64'(csr.scrub.start_addr) & AMASK), $sformatf(
          "%s: SCRUB_ADDR %0h when off, start %0h", what, sts.addr, csr.scrub.start_addr));
  endtask

  // Programs a range and the rate and turns the scrubber on; the walk starts at the start.
  task automatic start_walk(longint unsigned s, longint unsigned e, int unsigned n);
    csr.scrub.start_addr = 32'(s);
    csr.scrub.end_addr = 32'(e);
    exp_addr = s & AMASK;
    have_xfer = 1'b0;
    @(negedge clk);
    csr.scrub.interval = 24'(n);
  endtask

  function automatic longint unsigned rnd_addr(longint unsigned lim);
    return {$urandom(), $urandom()} % lim;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  initial begin
    longint unsigned s;
    longint unsigned e;
    longint unsigned rank_top;
    int unsigned n;
    int unsigned n0;
    longint unsigned g0;
    done_o = 1'b0;
    n_check_o = 0;
    n_fail_o = 0;
    csr = '0;
    csr.init.ecc_en = 1'b1;
    csr.init.rank_en = elb_pkg::ELB_MAX_RANKS'((1 << NR) - 1);
    cnt_clr = 1'b0;
    hold = 1'b0;
    flush = 1'b0;
    hold_ready_low = 1'b0;
    exact_rate = 1'b0;
    p_ready = 60;
    lat_min = 1;
    lat_max = 8;
    rd_ready = 1'b0;
    done_valid = 1'b0;
    done_ce = 1'b0;
    done_ue = 1'b0;
    lost = 1'b0;
    p_lost = 0;
    n_lost = 0;
    n_lost_last = 0;
    rank_top = 64'd1 << RANK_LSB;  // granules of one rank
    cycles(5);
    rst_n = 1'b1;
    cycles(5);
    check(!rd_valid && !sts.active, "scrubber active out of reset");

    // 1. Walk with backpressure over a few passes; the end address moves while it runs.
    s = rnd_addr(rank_top - 200);
    e = s + 37 + ($urandom() % 20);
    start_walk(s, e, 1);
    wait_xfers(120, 20000);
    csr.scrub.end_addr = 32'(s + 9);
    wait_xfers(60, 20000);
    check(e_pass >= 4, $sformatf("walk: only %0d passes", e_pass));
    stop_and_check("walk");

    // 2. Exact rate: ready at once, results back within the interval.
    for (int r = 0; r < 3; r++) begin
      n = 2 + ($urandom() % 30);
      p_ready = 100;
      lat_min = 1;
      lat_max = n - 1;
      s = rnd_addr(rank_top - 1000);
      start_walk(s, s + 300, n);
      @(negedge clk);
      exact_rate = 1'b1;
      wait_xfers(25, 30 * n + 100);
      exact_rate = 1'b0;
      stop_and_check($sformatf("rate %0d", n));
    end

    // 3. In-flight bound: long read latency at the highest rate.
    max_inflight = 0;
    lat_min = 30;
    lat_max = 60;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 1);
    wait_xfers(30, 5000);
    check(max_inflight == 2, $sformatf("in-flight bound: at most %0d in flight", max_inflight));
    stop_and_check("in-flight bound");
    lat_min = 1;
    lat_max = 8;

    // 4. Hold: at most the read already offered is taken while held; the walk then continues.
    p_ready = 50;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 3);
    wait_xfers(20, 2000);
    hold = 1'b1;
    @(negedge clk);
    n0 = n_xfer;
    cycles(300);
    check(n_xfer - n0 <= 1 && !rd_valid, $sformatf(
          "hold: %0d reads taken while held, offer %0d", n_xfer - n0, rd_valid));
    hold = 1'b0;
    wait_xfers(20, 2000);
    stop_and_check("hold");

    // 5. ECC off stops the scrubber like a zero interval.
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 2);
    wait_xfers(10, 2000);
    csr.init.ecc_en = 1'b0;
    cycles(50);
    n0 = n_xfer;
    cycles(200);
    check(n_xfer == n0 && !sts.active, "ECC off: scrubber still reading");
    stop_and_check("ECC off");
    csr.init.ecc_en = 1'b1;

    // 6. Start above end: every pass is the start granule alone.
    s = rnd_addr(rank_top - 1000) + 10;
    start_walk(s, s - 7, 1);
    wait_xfers(12, 2000);
    stop_and_check("start above end");

    // 7. Rank wrap: a range running past the last enabled rank wraps at the rank's end; with
    // two enabled ranks the walk crosses into the second rank.
    s = rank_top - 6;
    if (NR > 1) begin
      start_walk(s, rank_top + 5, 1);
      wait_xfers(40, 4000);
      stop_and_check("two ranks");
    end
    csr.init.rank_en = elb_pkg::ELB_MAX_RANKS'(1);
    start_walk(s, AMASK, 1);
    wait_xfers(30, 4000);
    stop_and_check("rank wrap");
    csr.init.rank_en = elb_pkg::ELB_MAX_RANKS'((1 << NR) - 1);

    // 8. Flush (the init start) with a read in flight and the next one offered, not taken: the
    // offer is dropped and the walk restarts at the start, but the read in flight stays, and its
    // result, coming after the flush, is counted ("Reset, flush and elaboration checks").
    p_ready = 100;
    lat_min = 40;
    lat_max = 60;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 1);
    wait_xfers(2, 500);
    hold_ready_low = 1'b1;
    // The second read's result comes long after the flush.
    @(posedge clk);
    if (q.size() > 0) begin
      last_due = q[$].due + 300;
      q[$].due = last_due;
    end
    n = 0;
    while (!(q.size() == 1 && rd_valid) && n < 500) begin
      @(negedge clk);
      n++;
    end
    cycles(2);
    check(q.size() == 1 && rd_valid && int'(sts.in_flight) == 1, $sformatf(
          "flush: %0d in flight (model), offer %0d before the flush, one in flight and an offer \
expected", q.size(), rd_valid));
    g0 = e_gran;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    exp_addr = s;
    have_xfer = 1'b0;
    check(64'(sts.addr) == s && int'(sts.in_flight) == 1 && !rd_valid, $sformatf(
          "flush: SCRUB_ADDR %0h (start %0h), in flight %0d (1 kept), offer %0d (dropped)",
          sts.addr,
          s,
          sts.in_flight,
          rd_valid
          ));
    @(negedge clk);
    hold_ready_low = 1'b0;
    lat_min = 1;
    lat_max = 8;
    wait_xfers(20, 2000);
    stop_and_check("flush");
    check(e_gran >= g0 + 21, $sformatf(
          "flush: %0d results after the flush, the kept read and 20 new ones expected", e_gran - g0
          ));

    // 9. Lost reads: lost_i retires the oldest read in flight with no result. (a) Mixed with
    // results while walking short passes, so that some lost reads are the last of their pass
    // (no pass then). (b) An uncorrectable stop: hold high, the read of the replay buffer lost,
    // the read still queued in the read pool kept over the flush (the init start) and counted
    // when its result comes after it; the walk restarts at the start.
    p_ready = 70;
    lat_min = 1;
    lat_max = 12;
    p_lost = 30;
    n0 = n_lost;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 3, 1);
    wait_xfers(200, 20000);
    p_lost = 0;
    stop_and_check("lost reads");
    check(n_lost - n0 >= 20 && n_lost_last > 0, $sformatf(
          "lost reads: %0d losses, %0d of them the last of a pass", n_lost - n0, n_lost_last));
    p_ready = 100;
    lat_min = 40;
    lat_max = 60;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 1);
    wait_xfers(2, 500);
    hold = 1'b1;
    hold_ready_low = 1'b1;
    @(posedge clk);
    check(q.size() == 2, $sformatf("stop: %0d reads in flight, 2 expected", q.size()));
    if (q.size() == 2) begin
      q[0].lost = 1'b1;
      last_due  = q[1].due + 300;
      q[1].due  = last_due;
    end
    n0 = n_lost;
    n  = 0;
    while (n_lost == n0 && n < 500) begin
      @(negedge clk);
      n++;
    end
    @(negedge clk);
    check(n_lost == n0 + 1 && int'(sts.in_flight) == 1 && q.size() == 1, $sformatf(
          "stop: %0d losses, IN_FLIGHT %0d after the loss, 1 expected", n_lost - n0, sts.in_flight
          ));
    g0 = e_gran;
    cycles(5);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    exp_addr = s;
    have_xfer = 1'b0;
    check(64'(sts.addr) == s && int'(sts.in_flight) == 1, $sformatf(
          "stop: SCRUB_ADDR %0h (start %0h), in flight %0d after the flush (1 kept)",
          sts.addr,
          s,
          sts.in_flight
          ));
    cycles(5);
    hold = 1'b0;
    hold_ready_low = 1'b0;
    lat_min = 1;
    lat_max = 8;
    wait_xfers(10, 2000);
    stop_and_check("stop");
    check(e_gran >= n0 + 11, $sformatf(
          "stop: %0d results after the flush, the kept read and 10 new ones expected", e_gran - g0
          ));

    // 10. Clears: SCRUB_CTRL.CLEAR and CNT_CTRL.CLEAR zero the counts.
    check(sts.granules != 0, "clear: nothing counted before the clear");
    @(negedge clk);
    csr.scrub.scrub_clr = 1'b1;
    @(negedge clk);
    csr.scrub.scrub_clr = 1'b0;
    @(negedge clk);
    check(sts.granules == 0 && sts.passes == 0 && sts.ce == 0 && sts.ue == 0,
          "SCRUB_CTRL.CLEAR left a count");
    e_gran = 0;
    e_ce = 0;
    e_ue = 0;
    e_pass = 0;
    n_pulse = 0;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 3, 1);
    wait_xfers(16, 2000);
    stop_and_check("after the clear");
    cnt_clr = 1'b1;
    @(negedge clk);
    cnt_clr = 1'b0;
    @(negedge clk);
    check(sts.granules == 0 && sts.passes == 0, "CNT_CTRL.CLEAR left a count");

    $display("ecc_scrub %s: %0d checks, %0d failures, %0d reads, %0d lost", NAME, n_check_o,
             n_fail_o, n_xfer, n_lost);
    done_o = 1'b1;
  end

endmodule : tb_ecc_scrub_env
