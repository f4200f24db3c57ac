// elb_test_quiesce: the SoC quiesce handshake (Q-channel: qreq_n, qaccept_n, qdeny, qactive),
// from the power-state manager's specification. 1. Before initialization a request is denied:
// qdeny rises, qaccept_n stays high, qdeny falls after qreq_n rises. 2. Three quiesces under
// random traffic on every port: qreq_n falls, the controller stops accepting (no AW or AR
// handshake while quiesced), drains, delivers every R and B of the accepted bursts (checked at
// the accept), then qaccept_n falls; STATUS.QUIESCED reads 1 and no ACT, RD or WR reaches the
// DRAM while quiesced (refresh continues). The second quiesce sets QUIESCE_CTRL.SR: every rank
// is in self-refresh (CKE low, a new SRE in the device model) at the accept and stays there. The
// third applies a changed timing set in the quiesced state (tRCD, tRP, tRC each 2 nCK longer):
// TIMING_APPLY completes while quiesced, the device model's checker takes the new values, and
// the traffic after the exit runs under them. After qreq_n rises qaccept_n rises and the held
// bursts complete; the scoreboard checks every beat. 3. qactive (high while a port is busy, a
// pool is not empty, or refresh needs the clock: refresh enabled with a populated rank out of
// self-refresh): a quiesce with QUIESCE_CTRL.SR and no traffic; with every rank in self-refresh
// and every master idle, qactive stays low for 256 core cycles although refresh is enabled; a
// read then presented on port 0 (held, no AR handshake while quiesced) raises qactive within 64
// core cycles; after the exit the read completes.
class elb_test_quiesce extends elb_test_pwr_base;
  int unsigned accept_max = 60000;  // core cycles from qreq_n low to the accept
  int unsigned hold_cycles;  // time spent quiesced

  function new(elb_tb_env e);
    super.new(e, "quiesce");
  endfunction

  task deny_before_init();
    env.q_req_n = 0;
    env.wait_core(32);
    check(
        env.q_deny && env.q_accept_n, $sformatf(
        "quiesce before init: qdeny %0d, qaccept_n %0d (expected 1, 1)", env.q_deny, env.q_accept_n
        ));
    env.q_req_n = 1;
    env.wait_core(32);
    check(!env.q_deny && env.q_accept_n, $sformatf(
          "after qreq_n rose: qdeny %0d, qaccept_n %0d (expected 0, 1)", env.q_deny, env.q_accept_n
          ));
  endtask

  // The changed timing set: programmed into the shadow registers, applied while quiesced.
  task apply_slower_timing();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    bit [31:0] v;
    int unsigned n;
    t = env.cfg.tm;
    t.rcd += 2;
    t.rp += 2;
    t.rc += 2;
    env.fw.wr(elb_reg_pkg::ELB_REG_T_RCD_OFFSET, t.rcd);
    env.fw.wr(elb_reg_pkg::ELB_REG_T_RP_OFFSET, t.rp);
    env.fw.wr(elb_reg_pkg::ELB_REG_T_RC_OFFSET, t.rc);
    env.fw.wr(elb_reg_pkg::ELB_REG_TIMING_APPLY_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_TIMING_APPLY_REQ_LSB);
    n = 0;
    do begin
      env.wait_core(20);
      env.fw.rd(elb_reg_pkg::ELB_REG_TIMING_APPLY_OFFSET, v);
      n++;
    end while (v[elb_reg_pkg::ELB_REG_TIMING_APPLY_PENDING_LSB] && n < 200);
    check(
        !v[elb_reg_pkg::ELB_REG_TIMING_APPLY_PENDING_LSB] &&
              v[elb_reg_pkg::ELB_REG_TIMING_APPLY_APPLIED_LSB],
        $sformatf("timing apply while quiesced not committed: TIMING_APPLY %08h", v));
    check(env.q_accept_n == 0, "quiesce left during the timing apply");
    env.cfg.tm = t;
    env.mem_set_timing(t);
    note($sformatf(
         "timing applied while quiesced: tRCD %0d, tRP %0d, tRC %0d nCK", t.rcd, t.rp, t.rc));
  endtask

  // The state behind a missing accept: power and Q-channel states, each port's bursts.
  task report_state(int unsigned k);
    bit [31:0] ps, st;
    env.fw.rd(elb_reg_pkg::ELB_REG_PWR_STATUS_OFFSET, ps);
    env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    note($sformatf("quiesce %0d: PWR_STATUS %08h, STATUS %08h, qactive %0d", k, ps, st, env.q_active
         ));
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
      note($sformatf(
           "quiesce %0d: port %0d: %0d AW/AR handshakes, %0d B, %0d reads done, %s",
           k,
           p,
           env.axi[p].n_addr_hs,
           env.axi[p].n_wr_done,
           env.axi[p].n_rd_done,
           $sformatf(
               "%0d writes and %0d reads out, %0d queued",
               env.axi[p].wr_out,
               env.axi[p].rd_out,
               env.axi[p].pending()
           )
           ));
  endtask

  task quiesce_round(int unsigned k, bit sr, bit apply);
    bit ok;
    bit [31:0] v;
    int unsigned hs0, acc0, sre0[2];
    env.fw.wr(elb_reg_pkg::ELB_REG_QUIESCE_CTRL_OFFSET, 32'(sr));
    for (int unsigned r = 0; r < nr(); r++) sre0[r] = env.n_sre[r];
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      automatic int unsigned pp = p;
      env.axi[pp].set_backpressure(70, 70, 90);
      fork
        random_traffic(pp, 40);
      join_none
    end
    env.wait_core(400 + 100 * k);
    env.q_req_n = 0;
    wait_accept(0, accept_max, ok);
    check(ok && !env.q_deny, $sformatf(
          "quiesce %0d: no accept within %0d core cycles (qdeny %0d)", k, accept_max, env.q_deny));
    if (!ok) report_state(k);
    check(all_answered(), $sformatf("quiesce %0d: accepted with bursts unanswered", k));
    env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, v);
    check(v[elb_reg_pkg::ELB_REG_STATUS_QUIESCED_LSB], $sformatf(
          "quiesce %0d: STATUS %08h without QUIESCED", k, v));
    if (sr)
      for (int unsigned r = 0; r < nr(); r++)
        check(!env.cke[r] && env.n_sre[r] > sre0[r], $sformatf(
              "quiesce %0d: rank %0d not in self-refresh at the accept", k, r));
    hs0  = addr_hs_total();
    acc0 = n_access();
    if (apply) apply_slower_timing();
    env.wait_core(hold_cycles);
    check(addr_hs_total() == hs0, $sformatf(
          "quiesce %0d: %0d AW/AR handshakes while quiesced", k, addr_hs_total() - hs0));
    check(n_access() == acc0, $sformatf(
          "quiesce %0d: %0d ACT/RD/WR commands while quiesced", k, n_access() - acc0));
    check(env.q_accept_n == 0, $sformatf("quiesce %0d: qaccept_n rose while qreq_n low", k));
    if (sr)
      for (int unsigned r = 0; r < nr(); r++)
        check(!env.cke[r], $sformatf("quiesce %0d: rank %0d left self-refresh while quiesced", k, r
              ));
    env.q_req_n = 1;
    wait_accept(1, 20000, ok);
    check(ok, $sformatf("quiesce %0d: qaccept_n did not rise after qreq_n rose", k));
    wait fork;
    finish(100000);
    check(all_answered(), $sformatf("quiesce %0d: bursts unanswered after the exit", k));
    note($sformatf("quiesce %0d (self-refresh %0d, timing apply %0d) done", k, sr, apply));
  endtask

  // Quiesce into self-refresh with no traffic, then one read presented to the held port.
  task qactive_round();
    bit ok;
    int unsigned hs0, n_hi, n;
    env.fw.wr(elb_reg_pkg::ELB_REG_QUIESCE_CTRL_OFFSET, 32'(1));
    env.q_req_n = 0;
    wait_accept(0, accept_max, ok);
    check(ok && !env.q_deny, $sformatf(
          "qactive round: no accept within %0d core cycles (qdeny %0d)", accept_max, env.q_deny));
    if (!ok) begin
      report_state(3);
      env.q_req_n = 1;
      return;
    end
    for (int unsigned r = 0; r < nr(); r++)
      check(!env.cke[r], $sformatf("qactive round: rank %0d not in self-refresh at the accept", r));
    env.wait_core(64);
    n_hi = 0;
    for (int unsigned c = 0; c < 256; c++) begin
      env.wait_core(1);
      if (env.q_active) n_hi++;
    end
    check(n_hi == 0, $sformatf(
          "qactive high in %0d of 256 core cycles with every rank in self-refresh and no request",
          n_hi
          ));
    hs0 = addr_hs_total();
    env.axi[0].push(burst(0, 0, base, 64, 8'h1));
    n = 0;
    while (!env.q_active && n < 64) begin
      env.wait_core(1);
      n++;
    end
    check(env.q_active, "qactive round: qactive stayed low with a read presented on port 0");
    check(addr_hs_total() == hs0, "qactive round: AR handshake while quiesced");
    env.q_req_n = 1;
    wait_accept(1, 20000, ok);
    check(ok, "qactive round: qaccept_n did not rise after qreq_n rose");
    finish(100000);
    check(all_answered(), "qactive round: the read is unanswered after the exit");
    note($sformatf("qactive round done: qactive rose %0d core cycles after the read", n));
  endtask

  virtual task run();
    deny_before_init();
    bring_up();
    hold_cycles = 2 * env.perf.refi_cycles();
    setup_window(64'h0030_0000);
    quiesce_round(0, 0, 0);
    quiesce_round(1, 1, 0);
    quiesce_round(2, 0, 1);
    // traffic under the applied timing set, checked by the device model's new values
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      automatic int unsigned pp = p;
      fork
        random_traffic(pp, 60);
      join_none
    end
    wait fork;
    finish(100000);
    qactive_round();
  endtask
endclass
