// tb_ecc_scrub_env: one elb_ecc_scrub against a reference of the address walk written from the
// specification (doc/units/ecc.rst, "Patrol scrubber"): every taken read must name the granule
// the walk rule gives (start, increment, wrap after the end address or before a rank that is not
// enabled, restart at the start after a flush: at once with nothing offered, else once the offer
// is taken), an offer must stay with a stable address until it is taken (also over a flush),
// reads must be spaced by at least the interval (exactly the interval when nothing else limits
// them; not checked across a flush, of which the specification says nothing), at most two may
// be in flight, and the counts (results, corrected, uncorrectable, passes, pass pulses) must
// equal the read-path model's. The read-path model takes offers with random backpressure and
// returns results in order after a random latency with random classes; a read it marks lost
// retires with a lost_i pulse instead of a result and is counted nowhere (no result, no pass),
// and IN_FLIGHT falls with it ("Reset, flush and elaboration checks").
// Phases: walk with backpressure and an end address moved while running, exact rate, the
// in-flight bound, hold, ECC off, start above end, rank wrap, flush (an offer not yet taken stays
// over it, held, and is taken with its address, the next read is the start; the read in flight
// stays and its result counts after it; a flush with nothing offered and one in the cycle the
// offer is taken: the next read is the start), lost reads (mixed with results while walking; an
// uncorrectable stop: the read of the replay buffer lost, the read still queued returning after
// the flush), clears.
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
  bit restart_pend;  // a flush met an offer not yet taken: the walk restarts once it is taken
  bit held;  // the offer was not taken in the previous cycle
  longint unsigned held_addr;  // ... its granule
  longint unsigned last_taken;  // granule of the last read taken
  int unsigned n_flush_xfer;  // reads taken in a flush cycle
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
      // valid/ready: once offered, the read stays offered with its address until it is taken,
      // whatever hold, the interval or a flush do meanwhile.
      if (held)
        check(rd_valid && 64'(rd_addr) == held_addr, $sformatf(
              "offer of granule %0h not taken, next cycle offer %0d of granule %0h",
              held_addr,
              rd_valid,
              rd_addr
              ));
      held = rd_valid && !rd_ready;
      held_addr = 64'(rd_addr);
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
        // A flush restarts the walk at the start: after the offer it met, or after the read
        // taken in its own cycle; the pass flag follows the walk rule.
        if (restart_pend || flush) exp_addr = 64'(csr.scrub.start_addr) & AMASK;
        if (flush) n_flush_xfer++;
        restart_pend = 1'b0;
        last_taken = 64'(rd_addr);
        lat = lat_min + ($urandom() % (lat_max - lat_min + 1));
        last_due = (cyc + lat > last_due) ? cyc + lat : last_due + 1;
        q.push_back('{due: last_due, last: last, lost: (($urandom() % 100) < p_lost)});
        last_xfer   = cyc;
        int_at_xfer = csr.scrub.interval;
        have_xfer   = 1'b1;
        n_xfer++;
      end else if (flush) begin
        // Nothing taken in the flush cycle: an offer stays and the walk restarts after it, with
        // nothing offered the walk restarts at once.
        if (rd_valid) restart_pend = 1'b1;
        else exp_addr = 64'(csr.scrub.start_addr) & AMASK;
      end
      // The specification does not say whether a flush restarts the interval: the spacing to
      // the previous read (one taken in the flush cycle included) is not checked across it.
      if (flush) have_xfer = 1'b0;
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
    longint unsigned kept;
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

    // 8. Flush (the init start), "Reset, flush and elaboration checks".
    // (a) With a read in flight and the next one offered, not taken, and hold high as at the init
    // start: the offer stays valid with its address over the flush and SCRUB_ADDR stays its
    // granule until the read pool takes it; the read taken is that granule, and the walk restarts
    // at the start after it (no read while held, then the start). The read in flight stays, and
    // its result, coming after the flush, is counted.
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
    kept = 64'(rd_addr);
    check(q.size() == 1 && rd_valid && int'(sts.in_flight) == 1, $sformatf(
          "flush: %0d in flight (model), offer %0d before the flush, one in flight and an offer \
expected", q.size(), rd_valid));
    check(kept == s + 2 && 64'(sts.addr) == kept, $sformatf(
          "flush: offer of granule %0h, SCRUB_ADDR %0h before the flush, %0h expected",
          kept,
          sts.addr,
          s + 2
          ));
    g0 = e_gran;
    n0 = n_xfer;
    hold = 1'b1;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    for (int c = 0; c < 20; c++) begin
      check(rd_valid && 64'(rd_addr) == kept && 64'(sts.addr) == kept && int'(sts.in_flight) == 1,
            $sformatf(
                "flush: %0d cycles after it offer %0d of granule %0h (%0h kept), SCRUB_ADDR %0h, \
in flight %0d (1 kept)", c, rd_valid, rd_addr, kept, sts.addr, sts.in_flight));
      @(negedge clk);
    end
    check(n_xfer == n0, $sformatf("flush: %0d reads taken with ready low", n_xfer - n0));
    // The read pool takes the kept offer while hold is still high.
    hold_ready_low = 1'b0;
    wait_xfers(1, 20);
    @(negedge clk);
    check(last_taken == kept && 64'(sts.addr) == s, $sformatf(
          "flush: read taken after it of granule %0h (kept offer %0h), then SCRUB_ADDR %0h (start \
%0h)", last_taken, kept, sts.addr, s));
    cycles(20);
    check(n_xfer == n0 + 1 && !rd_valid && 64'(sts.addr) == s, $sformatf(
          "flush: %0d reads taken, offer %0d, SCRUB_ADDR %0h while held (1, 0, start %0h expected)",
          n_xfer - n0,
          rd_valid,
          sts.addr,
          s
          ));
    hold = 1'b0;
    lat_min = 1;
    lat_max = 8;
    wait_xfers(1, 2000);
    check(last_taken == s, $sformatf(
          "flush: read after the kept offer of granule %0h, start %0h expected", last_taken, s));
    wait_xfers(19, 2000);
    stop_and_check("flush");
    check(e_gran >= g0 + 22, $sformatf(
          "flush: %0d results after the flush, the kept read, the kept offer and 20 new ones \
expected", e_gran - g0));

    // (b) With nothing offered (the interval not yet run out): the walk restarts at once; the
    // next read is the start.
    lat_min = 1;
    lat_max = 8;
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 40);
    wait_xfers(3, 500);
    cycles(10);
    check(!rd_valid && exp_addr == s + 3 && 64'(sts.addr) == exp_addr, $sformatf(
          "flush, nothing offered: offer %0d, SCRUB_ADDR %0h before the flush, none and %0h \
expected", rd_valid, sts.addr, s + 3));
    n0 = n_xfer;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    check(64'(sts.addr) == s && !rd_valid, $sformatf(
          "flush, nothing offered: SCRUB_ADDR %0h after it (start %0h), offer %0d",
          sts.addr,
          s,
          rd_valid
          ));
    wait_xfers(1, 200);
    check(n_xfer == n0 + 1 && last_taken == s, $sformatf(
          "flush, nothing offered: next read of granule %0h, start %0h expected", last_taken, s));
    wait_xfers(4, 1000);
    stop_and_check("flush, nothing offered");

    // (c) In the cycle the offer is taken: the read taken is the walk's granule and the next
    // read is the start.
    s = rnd_addr(rank_top - 1000);
    start_walk(s, s + 500, 1);
    wait_xfers(3, 500);
    hold_ready_low = 1'b1;
    n = 0;
    while (!rd_valid && n < 100) begin
      @(negedge clk);
      n++;
    end
    cycles(3);
    kept = 64'(rd_addr);
    check(rd_valid && kept != s && kept == exp_addr, $sformatf(
          "flush with the transfer: offer %0d of granule %0h, walk %0h, not the start %0h expected",
          rd_valid,
          kept,
          exp_addr,
          s
          ));
    n0 = n_xfer;
    n  = n_flush_xfer;
    // Ready is driven at the falling edge: released here, it rises at the next one, together
    // with the flush.
    @(posedge clk);
    hold_ready_low = 1'b0;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    check(
        n_flush_xfer == n + 1 && n_xfer == n0 + 1, $sformatf(
        "flush with the transfer: %0d reads taken in the flush cycle, 1 expected", n_flush_xfer - n
        ));
    check(last_taken == kept && 64'(sts.addr) == s, $sformatf(
          "flush with the transfer: read of granule %0h (offer %0h), then SCRUB_ADDR %0h (start \
%0h)", last_taken, kept, sts.addr, s));
    wait_xfers(1, 200);
    check(last_taken == s, $sformatf(
          "flush with the transfer: next read of granule %0h, start %0h expected", last_taken, s));
    wait_xfers(4, 1000);
    stop_and_check("flush with the transfer");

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
    check(e_gran >= g0 + 11, $sformatf(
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
