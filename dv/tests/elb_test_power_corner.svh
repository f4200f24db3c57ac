// elb_test_power_corner: the power-state manager's less common paths, from its specification
// (doc/units/power.rst, "Per-rank states", "DFI low-power handshake", "Q-channel quiesce",
// "Errors"). 1. A quiesce request withdrawn during the drain: reads on every port with RREADY
// low keep the drain from completing; qreq_n falls, PWR_STATUS.QCH shows draining, qreq_n rises
// again before any accept: qaccept_n and qdeny stay high and low in every cycle, the Q-channel
// returns to run, and the stalled and new bursts complete (scoreboard). 2. Power-down, then
// self-refresh from power-down on the idle timers (PD_IDLE 64, SR_IDLE 3 tREFI): every rank
// enters power-down (a new PDE in the device model), later self-refresh (a new SRE) without any
// request, PWR_STATUS shows self-refresh; a read wakes the ranks. 3. The DFI low-power
// handshake left during its request: with PWR_LP.EN and a PHY that acknowledges only after 100
// cycles (PWR_LP.RESP 200), every rank in self-refresh raises the low-power requests; a read
// presented 8 cycles later makes a rank want to wake: the requests fall within 32 cycles with
// no acknowledge seen, the handshake returns to off, the read completes with its data. 4. The
// handshake declined: the PHY never acknowledges, the requests fall after PWR_LP.RESP, the
// handshake shows declined and no fault is raised; a read wakes the ranks from there.
class elb_test_power_corner extends elb_test_pwr_base;
  localparam int unsigned QCH_RUN = 0;
  localparam int unsigned QCH_DRAIN = 2;
  localparam int unsigned LP_OFF = 0;
  localparam int unsigned LP_DECLINED = 4;
  localparam int unsigned ST_SR = 5;

  function new(elb_tb_env e);
    super.new(e, "power_corner");
  endfunction

  task status(output bit [31:0] v);
    env.fw.rd(elb_reg_pkg::ELB_REG_PWR_STATUS_OFFSET, v);
  endtask

  function int unsigned qch(bit [31:0] v);
    return v[elb_reg_pkg::ELB_REG_PWR_STATUS_QCH_LSB+:3];
  endfunction

  function int unsigned lp(bit [31:0] v);
    return v[elb_reg_pkg::ELB_REG_PWR_STATUS_LP_LSB+:3];
  endfunction

  task wr_pwr_lp(bit en, int unsigned resp, int unsigned wake_max);
    env.fw.wr(elb_reg_pkg::ELB_REG_PWR_LP_OFFSET,
              (32'(en) << elb_reg_pkg::ELB_REG_PWR_LP_EN_LSB) |
              (32'(resp) << elb_reg_pkg::ELB_REG_PWR_LP_RESP_LSB) |
              (32'(wake_max) << elb_reg_pkg::ELB_REG_PWR_LP_WAKE_MAX_LSB));
  endtask

  function int unsigned refi_cyc();
    return env.cfg.tm.refi >> $clog2(env.cfg.hw.dfi_ratio);
  endfunction

  // Reads on every port with RREADY low.
  task stalled_reads(int unsigned k);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      env.axi[p].set_backpressure(100, 0, 100);
      for (int unsigned i = 0; i < 8; i++)
      env.axi[p].push(burst(
                      p,
                      0,
                      in_rank(
                          base + 64'(k * 8 + i) * 64'h400 + 64'(p) * 64'h100, i % nr()
                      ),
                      env.cfg.gran_bytes * 2,
                      8'(i)
                      ));
    end
  endtask

  task release_r();
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) env.axi[p].set_backpressure(100, 100, 100);
  endtask

  task withdrawn_quiesce();
    bit [31:0] v;
    bit bad;
    stalled_reads(0);
    env.wait_core(300);
    env.q_req_n = 0;
    bad = 0;
    for (int unsigned k = 0; k < 600; k++) begin
      env.wait_core(1);
      bad |= !env.q_accept_n || env.q_deny;
    end
    status(v);
    check(qch(v) == QCH_DRAIN, $sformatf(
          "PWR_STATUS %08h: Q-channel %0d while draining with R held", v, qch(v)));
    env.q_req_n = 1;
    for (int unsigned k = 0; k < 400; k++) begin
      env.wait_core(1);
      bad |= !env.q_accept_n || env.q_deny;
    end
    check(!bad, "withdrawn quiesce: qaccept_n fell or qdeny rose");
    release_r();
    finish(50000);
    status(v);
    check(qch(v) == QCH_RUN, $sformatf(
          "PWR_STATUS %08h: Q-channel %0d after the withdrawn request", v, qch(v)));
    // New traffic is accepted again.
    random_traffic(0, 20);
    finish(50000);
    check(all_answered(), "bursts unanswered after the withdrawn quiesce");
  endtask

  task pd_then_sr();
    int unsigned pde0[2], sre0[2];
    int unsigned st;
    bit ok;
    for (int unsigned r = 0; r < nr(); r++) begin
      pde0[r] = env.n_pde[r];
      sre0[r] = env.n_sre[r];
    end
    env.fw.wr(elb_reg_pkg::ELB_REG_PD_IDLE_OFFSET, 64);
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 3 * refi_cyc());
    wait_cke_low(all_ranks(), 4000, ok);
    check(ok, "idle timers: the ranks did not enter power-down");
    env.wait_core(8);
    for (int unsigned r = 0; r < nr(); r++) begin
      check(env.n_pde[r] > pde0[r], $sformatf("rank %0d: no PDE in the device model", r));
      check(env.n_sre[r] == sre0[r], $sformatf("rank %0d: SRE before SR_IDLE", r));
    end
    env.wait_core(3 * refi_cyc() + 2000);
    for (int unsigned r = 0; r < nr(); r++) begin
      check(env.n_sre[r] > sre0[r], $sformatf("rank %0d: no SRE after SR_IDLE in power-down", r));
      pwr_state(r, st);
      check(st == ST_SR, $sformatf("rank %0d: PWR_STATUS state %0d, self-refresh expected", r, st));
    end
    env.fw.wr(elb_reg_pkg::ELB_REG_PD_IDLE_OFFSET, 0);
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    for (int unsigned r = 0; r < nr(); r++)
      env.axi[0].push(burst(0, 0, in_rank(base + 64'h800, r), env.cfg.gran_bytes, 8'(r)));
    finish(50000);
    check(all_answered(), "reads after power-down and self-refresh unanswered");
  endtask

  // Every rank into self-refresh with the DFI low-power handshake on; returns when the
  // requests rose (ok) and the cycle. SR_IDLE stays set: the caller clears it after its wake.
  task enter_sr_lp(output bit ok, output longint unsigned t);
    int unsigned n;
    n = env.lp_req_rise_q.size();
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 300);
    ok = 0;
    for (int unsigned k = 0; k < 3 * refi_cyc() + 4000; k++) begin
      env.wait_core(1);
      if (env.lp_req_rise_q.size() > n) begin
        ok = 1;
        break;
      end
    end
    t = ok ? env.lp_req_rise_q[n] : 0;
  endtask

  task lp_left_in_request();
    bit ok;
    bit [31:0] v;
    longint unsigned t;
    int unsigned nf;
    env.set_phy_lp(1, 100, 0);
    wr_pwr_lp(1, 200, 64);
    enter_sr_lp(ok, t);
    check(ok, "self-refresh with PWR_LP.EN: no low-power request");
    if (!ok) begin
      env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      return;
    end
    nf = env.lp_req_fall_q.size();
    env.wait_core(8);
    env.axi[0].push(burst(0, 0, base + 64'h1000, env.cfg.gran_bytes, 8'h2));
    ok = 0;
    for (int unsigned k = 0; k < 64 && !ok; k++) begin
      env.wait_core(1);
      ok = env.lp_req_fall_q.size() > nf;
    end
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    check(ok && env.lp_req_fall_q[nf] <= t + 48, $sformatf(
          "wake during the low-power request: requests fell %s",
          ok ? $sformatf(
              "%0d cycles after they rose", env.lp_req_fall_q[nf] - t
          ) : "never"
          ));
    finish(50000);
    status(v);
    check(lp(v) == LP_OFF, $sformatf("PWR_STATUS %08h: low-power state %0d after the wake", v, lp(v)
          ));
    env.set_phy_lp(1, 4, 0);
  endtask

  task lp_declined();
    bit ok;
    bit [31:0] v;
    bit [31:0] st;
    longint unsigned t;
    int unsigned nf;
    env.set_phy_lp(0, 4, 0);
    wr_pwr_lp(1, 40, 64);
    nf = env.lp_req_fall_q.size();
    enter_sr_lp(ok, t);
    check(ok, "self-refresh with PWR_LP.EN: no low-power request");
    if (!ok) begin
      env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      return;
    end
    env.wait_core(100);
    ok = env.lp_req_fall_q.size() > nf;
    check(ok && env.lp_req_fall_q[nf] >= t + 40 && env.lp_req_fall_q[nf] <= t + 48, $sformatf(
          "declined low power: requests fell %s, PWR_LP.RESP 40",
          ok ? $sformatf(
              "%0d cycles after they rose", env.lp_req_fall_q[nf] - t
          ) : "never"
          ));
    status(v);
    check(lp(v) == LP_DECLINED, $sformatf(
          "PWR_STATUS %08h: low-power state %0d, declined expected", v, lp(v)));
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    check(st[15:0] == 0, $sformatf("FAULT_STATUS %08h after a declined low-power request", st));
    env.axi[0].push(burst(0, 0, base + 64'h1400, env.cfg.gran_bytes, 8'h3));
    env.fw.wr(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    finish(50000);
    check(all_answered(), "read after the declined low-power request unanswered");
    status(v);
    check(lp(v) == LP_OFF, $sformatf("PWR_STATUS %08h: low-power state %0d after the wake", v, lp(v)
          ));
    env.set_phy_lp(1, 4, 0);
    wr_pwr_lp(0, 16, 64);
  endtask

  virtual task run();
    bring_up();
    setup_window(64'h0040_0000);
    withdrawn_quiesce();
    pd_then_sr();
    lp_left_in_request();
    lp_declined();
    finish();
  endtask
endclass
