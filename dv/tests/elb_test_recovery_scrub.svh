// elb_test_recovery_scrub: recovery start from an uncorrectable stop with the patrol scrubber
// running under load (ECC unit specification, "Patrol scrubber"; safety monitor specification,
// "Replay sequence", step 7; init unit specification, "Second start"). Rule: a scrub read is
// counted once, for that read; a scrub read released from the replay buffer at the stop with its
// data lost gives no result and leaves the in-flight count; one still queued in the read pool
// issues after the new init and is counted then; the init start keeps the reads in flight and
// an offer not yet taken (valid with its address until the read pool takes it), and restarts the
// walk at SCRUB_START once that offer is taken (at once with none).
// CA parity on, REPLAY_CTRL.EN = 0. Each case writes the first NFILL granules of the packed
// order (scrub reads before the stop read clean data), then runs the scrubber over the whole
// capacity (SCRUB_START 0, SCRUB_END the configuration's top, SCRUB_AGE_LIMIT 32,
// SCRUB_INTERVAL 8) while every port runs random reads and writes, 10 % of the writes partial,
// in a 16 KB window that maps to none of those granules. One parity error goes on the next
// command: case 1 once a scrub read has waited AIM_WAIT cycles in the read pool (subject: a
// scrub read queued at the stop), case 2 right after a scrub read's column command, its window
// off the scrub bank (subject: a scrub read in the replay buffer at the stop). At the stop (as
// step 7 gives it): SCRUB_STATUS.IN_FLIGHT is the scrub reads taken without a column command
// (the released ones left it), SCRUB_GRANULES the results seen at the scrub port, no SCRUB_CE,
// SCRUB_UE or pass. About 3,900 cycles after the stop software disables the ports and writes
// INIT_CTRL.START; while the init runs SCRUB_STATUS shows the same reads in flight, and no result
// came and nothing was counted from the alert on. An offer pending at the start (offered at the
// scrub port before it and not taken; the stop holds any new one) stays: SCRUB_STATUS.WAITING
// is set, SCRUB_ADDR is its granule (the walk's next after the last read taken), it is the
// first read taken after the start and the read after it is at SCRUB_START. With none pending
// WAITING is clear, SCRUB_ADDR is SCRUB_START and so is the first read taken after the start.
// After the training-done interrupt software writes SCRUB_INTERVAL = 0 and enables the ports.
// After the drain of the pools (bound and progress watchdog of elb_test_recovery_rmw): every
// scrub read queued at the start, and every one taken after it (the pending offer among them),
// issues exactly once on the DFI, with one result each; SCRUB_GRANULES grows by
// that number, SCRUB_CE and SCRUB_UE by the classes the stored code words give at each read's
// issue (testbench SECDED; the DRAM content is lost at the start), SCRUB_PASSES by the reads of
// SCRUB_END among them (none); SCRUB_STATUS shows no read in flight or offered. Every write
// queued at the start issues after the init, every burst is answered, the pools end empty; then
// random traffic over the window passes the scoreboard.
class elb_test_recovery_scrub extends elb_test_recovery_rmw;
  localparam int unsigned NFILL = 1024;  // granules written before the stop, packed 0 to NFILL - 1
  localparam int unsigned SCRUB_IVL = 8;  // SCRUB_INTERVAL (core cycles)
  localparam int unsigned SCRUB_AGE = 32;  // SCRUB_AGE_LIMIT (core cycles)
  localparam int unsigned AIM_WAIT = 16;  // a scrub read's wait in the pool when the error is armed
  localparam int unsigned START_GAP = 3900;  // core cycles from the stop to the recovery start
  // From ALERT_n on the DFI pins to the last scrub result a read released before the alert can
  // give: the input register, the release in the cycle the first low phase is there, the three
  // cycles of the result (safety monitor specification, "Fault reporting"), one of margin.
  localparam int unsigned RES_MARGIN = 6;

  bit hooks_on;  // the recovery_init hooks act (this test's case)
  bit [31:0] st_init;  // SCRUB_STATUS during the recovery init
  bit [31:0] addr_init;  // SCRUB_ADDR during the recovery init
  bit [3:0][31:0] cnt_init;  // scrub counts during the recovery init (see scrub_counts)
  int unsigned n_take_init;  // scrub reads taken at the scrub port before the start
  int unsigned n_off_init;  // scrub reads offered at the scrub port before the start
  int unsigned n_iss_init;  // scrub column commands before the start
  int unsigned n_res_init;  // scrub results before the start
  bit cls_on;  // the class watcher runs
  bit cls_done;
  int unsigned n_cls;  // scrub column commands after the start seen by the class watcher
  int unsigned n_cls_ce;  // of them, granules stored correctable at the read's issue
  int unsigned n_cls_ue;  // ... uncorrectable
  int unsigned n_cls_end;  // ... at SCRUB_END (the last read of a pass)

  function new(elb_tb_env e);
    super.new(e);
    name = "recovery_scrub";
  endfunction

  // SCRUB_GRANULES, SCRUB_CE, SCRUB_UE, SCRUB_PASSES (elements 0 to 3).
  task scrub_counts(output bit [3:0][31:0] c);
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_GRANULES_OFFSET, c[0]);
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_CE_OFFSET, c[1]);
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_UE_OFFSET, c[2]);
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_PASSES_OFFSET, c[3]);
  endtask

  function string counts_str(bit [3:0][31:0] c);
    return $sformatf("GRANULES %0d, CE %0d, UE %0d, PASSES %0d", c[0], c[1], c[2], c[3]);
  endfunction

  function int unsigned in_flight(bit [31:0] st);
    return st[elb_reg_pkg::ELB_REG_SCRUB_STATUS_IN_FLIGHT_LSB+:2];
  endfunction

  function bit waiting(bit [31:0] st);
    return st[elb_reg_pkg::ELB_REG_SCRUB_STATUS_WAITING_LSB];
  endfunction

  // Highest packed granule address of the configuration (the whole capacity: every rank).
  function bit [31:0] scrub_top();
    int unsigned a, rw;
    rw = elb_pkg::rank_w(env.cfg.hw);
    a = env.cfg.gcol_w + env.cfg.hw.row_w + elb_pkg::ba_w(env.cfg.hw) + elb_pkg::bg_w(env.cfg.hw) +
        rw;
    return 32'((64'(env.cfg.hw.num_ranks) << (a - rw)) - 1);
  endfunction

  // System address of the granule of granule key k.
  function bit [63:0] gkey_addr(longint k);
    return env.cfg.sys_addr(
        int'((k >> 40) & 'hF),
        int'((k >> 36) & 'hF),
        int'((k >> 32) & 'hF),
        int'((k >> 8) & 'hFF_FFFF),
        int'(k & 'hFF)
    );
  endfunction

  function bit is_scrub_col(int unsigned i);
    return !env.col_write[i] && env.col_src[i] == int'(elb_pkg::ELB_SRC_SCRUB);
  endfunction

  // Scrub column commands of the column log.
  function int unsigned n_scrub_cols();
    int unsigned n;
    n = 0;
    foreach (env.col_cycle[i]) if (is_scrub_col(i)) n++;
    return n;
  endfunction

  // Entries of q in (t0, t1].
  function int unsigned n_between(ref longint unsigned q[$], input longint unsigned t0,
                                  input longint unsigned t1);
    int unsigned n;
    n = 0;
    foreach (q[i]) if (q[i] > t0 && q[i] <= t1) n++;
    return n;
  endfunction

  // The first window from base on, in steps of SPAN, with no granule in the scrub range's bank
  // (rank 0, bank group 0, bank 0), so that port traffic opens no other row there; ok = 0 when
  // none of 256 is.
  function bit [63:0] window_off_scrub_bank(bit [63:0] base, output bit ok);
    int unsigned rank, bg, ba, row, gcol;
    for (int unsigned k = 0; k < 256; k++) begin
      bit [63:0] w;
      bit hit;
      w   = base + 64'(k) * 64'(SPAN);
      hit = 0;
      for (bit [63:0] a = w; a < w + 64'(SPAN) && !hit; a += 64'(env.cfg.gran_bytes)) begin
        env.cfg.dram_addr(a, rank, bg, ba, row, gcol);
        hit = rank == 0 && bg == 0 && ba == 0;
      end
      if (!hit) begin
        ok = 1;
        return w;
      end
    end
    ok = 0;
    return base;
  endfunction

  // Writes the first n granules of the packed order (rank 0, bank group 0, bank 0, rows from 0,
  // granule column fastest) through every port.
  task fill_scrub_range(int unsigned n);
    int unsigned np, gpr;
    np  = env.cfg.num_ports;
    gpr = 1 << env.cfg.gcol_w;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned p;
      p = i % np;
      env.axi[p].push(burst(p, 1, sys_addr(0, 0, 0, i / gpr, i % gpr), env.cfg.gran_bytes, 8'(i % 4)
                      ));
    end
    finish();
  endtask

  // From column log entry i0 on, until cls_on falls: for every scrub column command, the class
  // of its granule's stored code words at its issue (before a write-back can change them).
  task watch_classes(int unsigned i0);
    int unsigned i;
    elb_ref_secded::gran_dec_t r;
    bit [7:0] bytes[];
    bit [7:0] wr;
    i = i0;
    while (cls_on || i < env.col_cycle.size()) begin
      if (i >= env.col_cycle.size()) begin
        env.wait_core(1);
        continue;
      end
      if (is_scrub_col(i)) begin
        bit [63:0] a;
        a = gkey_addr(env.col_key[i]);
        env.stored_class(a, r, bytes, wr);
        n_cls++;
        if (r.ue) n_cls_ue++;
        else if (r.ce) n_cls_ce++;
        if (env.pack_addr(a) >= 64'(scrub_top())) n_cls_end++;
      end
      i++;
    end
    cls_done = 1;
  endtask

  // Right after INIT_CTRL.START: the logs' counts at the start (the stop holds new offers, so an
  // offer not taken by now was pending at the start) and the class watcher from here on (nothing
  // issues during the init); once STATUS.INIT_BUSY shows the init running (polled),
  // the scrubber's state during the init.
  virtual task after_start(string what);
    bit [31:0] v;
    int unsigned k;
    if (!hooks_on) return;
    n_take_init = env.scrub_take_c.size();
    n_off_init = env.scrub_off_c.size();
    n_iss_init = n_scrub_cols();
    n_res_init = env.scrub_done_c.size();
    n_cls = 0;
    n_cls_ce = 0;
    n_cls_ue = 0;
    n_cls_end = 0;
    cls_done = 0;
    cls_on = 1;
    fork
      watch_classes(env.col_cycle.size());
    join_none
    k = 0;
    do begin
      rd_reg(elb_reg_pkg::ELB_REG_STATUS_OFFSET, v);
      k++;
    end while (!v[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB] && k < 20);
    check(v[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB], $sformatf(
          "%s: STATUS %08h: init not busy after INIT_CTRL.START (%0d reads)", what, v, k));
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_STATUS_OFFSET, st_init);
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_ADDR_OFFSET, addr_init);
    scrub_counts(cnt_init);
  endtask

  // After INIT_DONE, before the ports' enable: the scrubber is turned off.
  virtual task before_port_enable(string what);
    if (!hooks_on) return;
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, 0);
  endtask

  // Waits (at most max_cycles) for the moment to arm the parity error; ok = 0 on a time-out.
  // released = 0: the oldest scrub read taken without a scrub column command since has waited
  // AIM_WAIT cycles (issue in take order). released = 1: a scrub column command was issued.
  task wait_scrub_aim(bit released, int unsigned max_cycles, output bit ok);
    int unsigned ic, n_iss, n_iss0;
    ok = 0;
    ic = 0;
    n_iss = 0;
    for (; ic < env.col_cycle.size(); ic++) if (is_scrub_col(ic)) n_iss++;
    n_iss0 = n_iss;
    for (int unsigned k = 0; k < max_cycles && !ok; k++) begin
      env.wait_core(1);
      for (; ic < env.col_cycle.size(); ic++) if (is_scrub_col(ic)) n_iss++;
      if (released) ok = n_iss > n_iss0;
      else
        ok = env.scrub_take_c.size() > n_iss &&
            env.vif.core_cycle >= env.scrub_take_c[n_iss] + longint'(AIM_WAIT);
    end
  endtask

  // One case; the parity error goes on the next command once a scrub read has waited AIM_WAIT
  // cycles in the read pool (released = 0; subject: a scrub read queued in the pool at the stop)
  // or right after a scrub read's column command (released = 1; subject: a scrub read in the
  // replay buffer at the stop). ok = 0 when the case could not go on.
  task scrub_stop_case(string what, bit released, bit [63:0] win, output bit ok);
    elb_traffic_mixw g[DV_MAX_PORTS];
    bit [31:0] st, sched, top;
    bit [3:0][31:0] c_stop, c_end;
    int unsigned np, gb, n_alert, n_ue, n_ce, n_q, n_part, n_overlap;
    int unsigned n_take, n_iss, n_res, q_stop, n_lost, q_init, n_take1, n_iss1, n_res1;
    int unsigned n_inj, n_rel, n_pend;
    bit [31:0] pend_a;
    longint unsigned t_stop, t_start, t_wait, t_alert, e;
    bit seen;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    top = scrub_top();
    ok = 0;
    // The scrub range before the stop is written (a never-written granule reads uncorrectable);
    // the port window must map to none of it.
    n_overlap = 0;
    for (bit [63:0] a = win; a < win + 64'(SPAN); a += 64'(gb))
      if (env.pack_addr(a) < 64'(NFILL)) n_overlap++;
    check(n_overlap == 0, $sformatf(
          "%s: %0d granules of the port window lie in the first %0d scrub granules",
          what,
          n_overlap,
          NFILL
          ));
    fill_scrub_range(NFILL);
    env.fill(0, win, SPAN);
    env.model.lose_window(win, SPAN);
    clear_faults(32'hFFFF_FFFF);
    env.wait_core(8);
    check(!env.vif.fault_ue && !env.vif.fault_ce, $sformatf(
          "%s: fault outputs high before the case", what));
    wr_reg(REG_REPLAY_CTRL, 32'h0 | (32'(3) << 4));
    env.rmw_log_reset();
    env.rmw_log_on = 1;
    env.scrub_log_reset();
    env.scrub_log_on = 1;
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_CTRL_OFFSET,
           32'(1) << elb_reg_pkg::ELB_REG_SCRUB_CTRL_CLEAR_LSB);
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_START_OFFSET, 0);
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_END_OFFSET, top);
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_AGE_LIMIT_OFFSET, SCRUB_AGE);
    wr_reg(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, SCRUB_IVL);
    stop_txns.delete();
    n_unknown_rd = 0;
    stop_feed = 0;
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "scrub_stop", win, SPAN);
      g[p].rd_pct = 50;
      g[p].partial_pct = 10;
      g[p].narrow_pct = 0;
      g[p].max_beats = 16;
      env.axi[p].max_rd_out = 16;
      env.axi[p].max_wr_out = 10;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_mix(pp, g[pp]);
      join_none
    end
    env.wait_core(1500 + $urandom_range(1000));
    n_alert = env.alert_fall_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    n_inj = env.par_inj_q.size();
    wait_scrub_aim(released, 20000, seen);
    if (!seen) begin
      env.error($sformatf(
                "%s: within 20000 cycles %s (%0d scrub reads taken)",
                what,
                released ? "no scrub column command" : $sformatf(
                    "no scrub read waited %0d cycles in the read pool", AIM_WAIT
                ),
                env.scrub_take_c.size()
                ));
      stop_feed = 1;
      finish();
      return;
    end
    env.inject_parity_cmd("any", 1);
    wait_ue_stop(what, n_alert, ok);
    if (!ok) begin
      stop_feed = 1;
      return;
    end
    check_ue_stop(what, n_alert, 1, n_ue, n_ce);
    t_stop = (env.fault_ue_rise_q.size() > n_ue) ? env.fault_ue_rise_q[n_ue] : env.vif.core_cycle;
    t_alert = (env.alert_fall_q.size() > n_alert) ? env.alert_fall_q[n_alert] : t_stop;
    e = (env.par_inj_q.size() > n_inj) ? env.par_inj_q[n_inj] : t_alert;
    // In the replay buffer at the stop: every command younger than ALERT_WINDOW cycles in the
    // cycle after ALERT_n is on the pins, the unit's input register and the last cycle in which
    // the buffer may release (safety monitor specification, "Replay buffer" and "Replay
    // sequence", step 1), with one cycle of margin.
    n_rel = 0;
    foreach (env.col_cycle[i])
      if (is_scrub_col(i) && env.col_cycle[i] + longint'(alert_window) >= t_alert + 3) n_rel++;
    // At the stop: the reads issued before it are released (data lost, no result) and leave
    // the in-flight count; the reads taken without a column command stay in flight.
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_STATUS_OFFSET, st);
    scrub_counts(c_stop);
    n_take = env.scrub_take_c.size();
    n_iss  = n_scrub_cols();
    n_res  = env.scrub_done_c.size();
    q_stop = n_take - n_iss;
    n_lost = n_iss - n_res;
    note($sformatf(
         "%s: errant command at %0d, ALERT_n at %0d, stop (fault_ue) at %0d; %0d %s; %s; %s",
         what,
         e,
         t_alert,
         t_stop,
         n_rel,
         "scrub reads in the replay buffer",
         $sformatf(
             "%0d scrub reads taken, %0d issued, %0d results", n_take, n_iss, n_res
         ),
         $sformatf(
             "%0d queued in the read pool, %0d issued without a result; SCRUB_STATUS %08h, %s",
             q_stop,
             n_lost,
             st,
             counts_str(
                 c_stop
             )
         )
         ));
    check(
        n_take < NFILL, $sformatf(
        "%s: %0d scrub reads before the stop, beyond the %0d granules written", what, n_take, NFILL
        ));
    check(in_flight(st) == q_stop, $sformatf(
          "%s: SCRUB_STATUS %08h at the stop: %0d in flight, expected %0d %s",
          what,
          st,
          in_flight(
              st
          ),
          q_stop,
          "(the reads taken and not issued; the released ones leave the count)"
          ));
    check(
        c_stop[0] == n_res, $sformatf(
        "%s: SCRUB_GRANULES %0d at the stop, %0d results at the scrub port", what, c_stop[0], n_res
        ));
    check(c_stop[1] == 0 && c_stop[2] == 0 && c_stop[3] == 0, $sformatf(
          "%s: %s at the stop: no CE, UE or pass expected over the written granules",
          what,
          counts_str(
              c_stop
          )
          ));
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    check(
        sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_RD_USED_LSB+:7] != 0 ||
              sched[elb_reg_pkg::ELB_REG_SCHED_STATUS_WR_USED_LSB+:7] != 0,
        $sformatf("%s: SCHED_STATUS %08h: no request queued at the stop", what, sched));
    // About START_GAP cycles stopped, traffic still offered, then the recovery start.
    t_wait = t_stop + longint'(START_GAP - 100 + $urandom_range(200));
    while (env.vif.core_cycle < t_wait) env.wait_core(1);
    stop_feed = 1;
    hooks_on  = 1;
    recovery_init(what, 0, t_start, ok);
    hooks_on = 0;
    if (!ok) begin
      cls_on = 0;
      return;
    end
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    drain_after_start(what, drain_bound(open_granules(sched)), ok);
    // The last scrub results (read latency and decode) and the class watcher's last reads.
    env.wait_core(200);
    cls_on = 0;
    while (!cls_done) env.wait_core(1);
    env.allow_unknown_beats += n_unknown_rd;
    rd_reg(elb_reg_pkg::ELB_REG_SCRUB_STATUS_OFFSET, st);
    scrub_counts(c_end);
    env.scrub_log_on = 0;
    q_init = n_take_init - n_iss_init;
    // An offer pending at the start: offered before it and not taken (at most one at a time);
    // its granule is the walk's next after the last read taken (the reads before the stop stay
    // below NFILL, checked above, so it is that read's granule + 1; SCRUB_START with none taken).
    n_pend = n_off_init - n_take_init;
    pend_a = (n_take_init > 0) ? 32'(env.scrub_take_a[n_take_init-1]) + 1 : 0;
    n_take1 = env.scrub_take_c.size() - n_take_init;
    n_iss1 = n_scrub_cols() - n_iss_init;
    n_res1 = env.scrub_done_c.size() - n_res_init;
    note($sformatf(
         "%s: init start at %0d: %0d scrub reads queued, %0d offered, not taken (walk next %0h); %s",
         what,
         t_start,
         q_init,
         n_pend,
         pend_a,
         $sformatf(
             "SCRUB_STATUS %08h, SCRUB_ADDR %0h, %s", st_init, addr_init, counts_str(cnt_init)
         )
         ));
    note($sformatf(
         "%s: after the init %0d scrub reads taken, %0d issued (%0d CE, %0d UE stored), %s",
         what,
         n_take1,
         n_iss1,
         n_cls_ce,
         n_cls_ue,
         $sformatf(
             "%0d results; SCRUB_STATUS %08h, %s", n_res1, st, counts_str(c_end)
         )
         ));
    // The case's subject: a scrub read queued in the read pool at the stop, or one in the
    // replay buffer.
    if (released)
      check(n_rel > 0, $sformatf(
            "%s: no scrub read in the replay buffer at the stop (the case does not reach %s)",
            what,
            "its subject"
            ));
    else
      check(q_stop > 0, $sformatf(
            "%s: no scrub read queued in the read pool at the stop (the case does not reach %s)",
            what,
            "its subject"
            ));
    // From the alert to the start: no result (the buffer releases nothing from the alert on,
    // RES_MARGIN cycles for the last release's decode), nothing counted; the init start keeps
    // the reads in flight and an offer not yet taken, and restarts the walk after that offer.
    check(n_between(env.scrub_done_c, t_alert + RES_MARGIN, t_start) == 0, $sformatf(
          "%s: %0d scrub results between ALERT_n + %0d and the init start",
          what,
          n_between(
              env.scrub_done_c, t_alert + RES_MARGIN, t_start
          ),
          RES_MARGIN
          ));
    check(cnt_init == c_stop, $sformatf(
          "%s: scrub counts changed from the stop (%s) to the start (%s)",
          what,
          counts_str(
              c_stop
          ),
          counts_str(
              cnt_init
          )
          ));
    check(n_pend <= 1, $sformatf(
          "%s: %0d scrub reads offered and not taken at the init start, at most one expected",
          what,
          n_pend
          ));
    if (n_pend > 0) begin
      // The offer pending at the start stays with its granule; the walk restarts after it.
      check(in_flight(st_init) == q_init && waiting(st_init), $sformatf(
            "%s: SCRUB_STATUS %08h during the init: %0d in flight, expected %0d, %s",
            what,
            st_init,
            in_flight(
                st_init
            ),
            q_init,
            "and the offer pending at the start waiting"
            ));
      check(addr_init == pend_a, $sformatf(
            "%s: SCRUB_ADDR %0h during the init, %0h expected (the offer pending at the start)",
            what,
            addr_init,
            pend_a
            ));
      check(n_take1 >= 2, $sformatf(
            "%s: %0d scrub reads taken after the init start, %s",
            what,
            n_take1,
            "the pending offer and one at SCRUB_START expected"
            ));
      if (n_take1 >= 1)
        check(env.scrub_take_a[n_take_init] == 64'(pend_a), $sformatf(
              "%s: first scrub read taken after the init start at %0h, %0h expected (%s)",
              what,
              env.scrub_take_a[n_take_init],
              pend_a,
              "the offer pending at the start"
              ));
      if (n_take1 >= 2)
        check(env.scrub_take_a[n_take_init+1] == 0, $sformatf(
              "%s: second scrub read taken after the init start at %0h, SCRUB_START 0 expected",
              what,
              env.scrub_take_a[n_take_init+1]
              ));
    end else begin
      check(in_flight(st_init) == q_init && !waiting(st_init), $sformatf(
            "%s: SCRUB_STATUS %08h during the init: %0d in flight, expected %0d, and no offer",
            what,
            st_init,
            in_flight(
                st_init
            ),
            q_init
            ));
      check(addr_init == 0, $sformatf(
            "%s: SCRUB_ADDR %0h during the init, SCRUB_START 0 expected", what, addr_init));
      check(n_take1 >= 1, $sformatf(
            "%s: no scrub read taken after the init start, one at SCRUB_START expected", what));
      if (n_take1 >= 1)
        check(env.scrub_take_a[n_take_init] == 0, $sformatf(
              "%s: first scrub read taken after the init at %0h, SCRUB_START 0 expected",
              what,
              env.scrub_take_a[n_take_init]
              ));
    end
    // After the init: each queued read and each read taken since issues once, one result each,
    // counted once.
    check(n_iss1 == q_init + n_take1, $sformatf(
          "%s: %0d scrub column commands after the init, %0d queued at the start + %0d taken",
          what,
          n_iss1,
          q_init,
          n_take1
          ));
    check(n_cls == n_iss1, $sformatf(
          "%s: class watcher saw %0d scrub column commands, the log %0d", what, n_cls, n_iss1));
    check(n_res1 == n_iss1, $sformatf(
          "%s: %0d scrub results after the init for %0d scrub reads issued", what, n_res1, n_iss1));
    check(c_end[0] - cnt_init[0] == n_iss1, $sformatf(
          "%s: SCRUB_GRANULES grew by %0d after the init, %0d scrub reads issued on the DFI",
          what,
          c_end[0] - cnt_init[0],
          n_iss1
          ));
    check(c_end[1] - cnt_init[1] == n_cls_ce && c_end[2] - cnt_init[2] == n_cls_ue, $sformatf(
          "%s: SCRUB_CE / SCRUB_UE grew by %0d / %0d, the stored granules give %0d / %0d",
          what,
          c_end[1] - cnt_init[1],
          c_end[2] - cnt_init[2],
          n_cls_ce,
          n_cls_ue
          ));
    check(c_end[3] - cnt_init[3] == n_cls_end, $sformatf(
          "%s: SCRUB_PASSES grew by %0d, %0d reads of SCRUB_END issued",
          what,
          c_end[3] - cnt_init[3],
          n_cls_end
          ));
    check(in_flight(st) == 0 && !waiting(st), $sformatf(
          "%s: SCRUB_STATUS %08h after the drain: a scrub read in flight or offered", what, st));
    check_queued_writes(what, t_start, -1, n_q, n_part);
    if (!ok) return;
    // The window is written again and random traffic over it is checked.
    env.rmw_log_on = 0;
    env.model.lose_end();
    env.model.clear();
    clear_faults(32'hFFFF_FFFF);
    for (int unsigned p = 0; p < np; p++) begin
      env.axi[p].max_rd_out = 8;
      env.axi[p].max_wr_out = 8;
    end
    checked_traffic(win, SPAN, 40, {what, ": after the recovery"});
    fault_status(st);
    check(
        st[elb_pkg::ELB_FLT_CA_PAR_UE] == 0 && st[elb_pkg::ELB_FLT_CA_PAR_CE] == 0 &&
              st[elb_pkg::ELB_FLT_ECC_UE] == 0,
        $sformatf("%s: FAULT_STATUS %08h after the checked traffic", what, st));
    wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
    ok = 1;
  endtask

  virtual task run();
    bit ok;
    bit [1:0] cases;
    bit [63:0] w;
    longint unsigned t0;
    parity_on();
    t0 = env.vif.core_cycle;
    bring_up();
    init_cycles = env.vif.core_cycle - t0;
    wdog = 32'(2 * init_cycles + 4000);
    note($sformatf(
         "bring-up in %0d core cycles; recovery watchdog %0d; stall limit %0d; scrub top %0h",
         init_cycles,
         wdog,
         stall_limit(),
         scrub_top()
         ));
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    // +DV_SCRUB_CASES=<mask>: bit 0 the queued read, bit 1 the released read (default both).
    if (!$value$plusargs("DV_SCRUB_CASES=%d", cases)) cases = 3;
    if (cases[0]) begin
      scrub_stop_case("queued scrub read", 0, 64'h0080_0000, ok);
      if (!ok) return;
    end
    if (cases[1]) begin
      // Scrub reads of this case meet no port traffic in their bank, so they issue soon after
      // their insertion.
      w = window_off_scrub_bank(64'h00A0_0000, ok);
      check(ok, "no 16 KB window from 0xA0_0000 on avoids the scrub range's bank");
      note($sformatf("released scrub read: port window %0h", w));
      if (ok) scrub_stop_case("released scrub read", 1, w, ok);
    end
  endtask
endclass
