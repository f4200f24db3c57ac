// elb_test_fault_detect: each fault detector in turn at the top level, from the safety monitor
// specification ("Fault reporting", "DFI handshake watchdogs", "Error injection", "RAM parity"),
// the refresh unit's ("Refresh per rank", "PHY update requests") and the register map's
// (INIT_TIMEOUT). The PHY model holds the controller-update or low-power acknowledge, holds a PHY
// update request, delays dfi_init_complete at a re-initialization or drops a read burst; the
// controller's bounds are programmed so that they are exceeded; a refresh is held off by a long
// PHY update with one postponement allowed; injections mark a word of the write data SRAM, a
// return buffer and the replay buffer, and an entry of each AXI async FIFO. For each case: the
// class output (fault_ce / fault_ue), the interrupt, the FAULT_STATUS bit, the counter, the
// detector's own status bit, and the core cycles from the cause to the class output: the
// detection bound of the specification plus the reporting latency of 3 cycles is printed, and
// the output must rise no earlier than the bound (a false alarm) and no later than the bound
// plus 8 cycles (a miss). The two conditions the specification says are
// no fault (an acknowledge the PHY withholds) are checked to raise nothing. Every case runs to its
// end whatever an earlier case found; the data of every read is checked by the scoreboard.
class elb_test_fault_detect extends elb_test_safety_base;
  localparam int unsigned CLS_DFI = elb_pkg::ELB_FLT_DFI_TIMEOUT;
  localparam int unsigned CLS_PAR = elb_pkg::ELB_FLT_RAM_PARITY;
  localparam int unsigned WDOG_PHYUPD_HOLD = 5;  // WDOG_STATUS bit of the PHY update length
  localparam int unsigned AFIFO_AW = 0;  // INJ_CTRL.AFIFO_CH
  localparam int unsigned AFIFO_W = 1;
  localparam int unsigned AFIFO_AR = 2;
  localparam int unsigned AFIFO_B = 3;
  localparam int unsigned AFIFO_R = 4;

  bit [63:0] base;
  int unsigned n_det;

  function new(elb_tb_env e);
    super.new(e, "fault_detect");
    n_det = 0;
  endfunction

  function longint unsigned now();
    return env.vif.core_cycle;
  endfunction

  // Core cycle of the first core-clock edge after time t (ps): the testbench numbers the core
  // edges from the first one at half a period.
  function longint unsigned edge_after(longint unsigned t);
    return (t + env.cfg.core_ps / 2 - 1) / env.cfg.core_ps;
  endfunction

  function bit [63:0] gran(int unsigned i);
    return base + 64'(i * env.cfg.gran_bytes);
  endfunction

  // Every status clear and both class outputs low before a case.
  task clear_all(string what);
    clear_faults(32'hFFFF);
    wr_reg(REG_WDOG_STATUS, 32'h3F);
    wr_reg(REG_PARITY_STATUS, 32'hF);
    env.wait_core(8);
    if (env.vif.fault_ce || env.vif.fault_ue)
      env.error($sformatf("%s: a class output is still high after every status was cleared", what));
  endtask

  // The fault of class cls from detector det, whose source bit the specification places b cycles
  // after t_cause: the first rise of the class output after index n0 of its rise queue comes no
  // earlier than t_cause + b - early (early: the uncertainty of a cause the test can only
  // estimate) and no later than t_cause + b + FAULT_BOUND; the interrupt follows, the FAULT_STATUS
  // bit and FAULT_CNT (above cnt0) show it, and the detector's status bit (register sreg, bit
  // sbit; sreg 0: none) is set; then both are cleared, and the output falls unless another class
  // of its kind is still set.
  task expect_det(int unsigned cls, elb_cov_fault::det_e det, int unsigned cnt0, int unsigned n0,
                  longint unsigned t_cause, int unsigned b, bit [11:0] sreg, int unsigned sbit,
                  string what, input int unsigned early = 0);
    bit ue;
    bit ok;
    bit [31:0] st;
    bit [31:0] ds;
    int unsigned cnt;
    longint unsigned hi;
    longint unsigned wait_n;
    string out_name;
    ue = elb_pkg::ELB_FAULT_IS_UE[cls];
    out_name = ue ? "fault_ue" : "fault_ce";
    hi = t_cause + b + FAULT_BOUND;
    wait_n = (hi + 64 > now()) ? hi + 64 - now() : 1;
    if (ue) wait_grow(env.fault_ue_rise_q, n0, int'(wait_n), ok);
    else wait_grow(env.fault_ce_rise_q, n0, int'(wait_n), ok);
    if (!ok) begin
      env.error($sformatf(
                "%s: %s did not rise within %0d cycles of the cause (bound %0d + 3)",
                what,
                out_name,
                b + FAULT_BOUND + 64,
                b
                ));
    end else begin
      longint unsigned r;
      longint d;
      r = ue ? env.fault_ue_rise_q[n0] : env.fault_ce_rise_q[n0];
      d = longint'(r) - longint'(t_cause);
      if (r + early < t_cause + b)
        env.error(
            $sformatf(
            "%s: false alarm: %s rose %0d cycles after the cause, bound %0d", what, out_name, d, b
            ));
      else if (r > hi)
        env.error($sformatf(
                  "%s: %s rose %0d cycles after the cause, bound %0d + %0d",
                  what,
                  out_name,
                  d,
                  b,
                  FAULT_BOUND
                  ));
      else begin
        env.sb.n_pass++;
        note($sformatf(
             "%s: %s %0d cycles after the cause (specification: %0d + 3, at most %0d)",
             what,
             out_name,
             d,
             b,
             b + FAULT_BOUND
             ));
        env.cov_fault.sample_det(det, env.vif.fault_ce, env.vif.fault_ue);
      end
    end
    env.wait_core(2);
    if (ok && !env.vif.irq) env.error($sformatf("%s: irq low with the interrupt enabled", what));
    fault_status(st);
    if (!st[cls]) env.error($sformatf("%s: FAULT_STATUS %08h without class %0d", what, st, cls));
    fault_count(cls, cnt);
    if (cnt <= cnt0) env.error($sformatf("%s: FAULT_CNT[%0d] %0d, was %0d", what, cls, cnt, cnt0));
    if (sreg != 0) begin
      rd_reg(sreg, ds);
      if (!ds[sbit])
        env.error($sformatf("%s: status %03h reads %08h, bit %0d clear", what, sreg, ds, sbit));
      wr_reg(sreg, 32'(1) << sbit);
    end
    clear_faults(32'(1) << cls);
    env.wait_core(8);
    fault_status(st);
    if (st[cls]) env.error($sformatf("%s: FAULT_STATUS bit %0d not cleared", what, cls));
    if ((st[15:0] & (ue ? elb_pkg::ELB_FAULT_IS_UE : ~elb_pkg::ELB_FAULT_IS_UE)) == 0 &&
        (ue ? env.vif.fault_ue : env.vif.fault_ce))
      env.error($sformatf("%s: class output still high after the clear", what));
    n_det++;
  endtask

  // A condition that is no fault: neither class output rises, no status bit is set.
  task expect_none(int unsigned n_ce, int unsigned n_ue, string what);
    bit [31:0] st;
    bit [31:0] ws;
    fault_status(st);
    rd_reg(REG_WDOG_STATUS, ws);
    if (env.fault_ce_rise_q.size() != n_ce || env.fault_ue_rise_q.size() != n_ue ||
        st[15:0] != 0 || ws != 0)
      env.error($sformatf("%s: no fault expected, FAULT_STATUS %08h, WDOG_STATUS %08h", what, st, ws
                ));
    else begin
      env.sb.n_pass++;
      note($sformatf("%s: no fault, as specified", what));
    end
  endtask

  // ---- DFI controller update ----
  task wr_ctrlupd_time(int unsigned mn, int unsigned mx);
    wr_reg(elb_reg_pkg::ELB_REG_CTRLUPD_TIME_OFFSET,
           (32'(mn) << elb_reg_pkg::ELB_REG_CTRLUPD_TIME_MIN_LSB) |
           (32'(mx) << elb_reg_pkg::ELB_REG_CTRLUPD_TIME_MAX_LSB));
  endtask

  // Opens one controller-update window (interval, then off) and returns its request's rise.
  task one_ctrlupd_window(output longint unsigned t, output bit ok);
    int unsigned n;
    n = env.ctrlupd_rise_q.size();
    wr_reg(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, 300);
    wait_grow(env.ctrlupd_rise_q, n, 4000, ok);
    wr_reg(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, 0);
    t = ok ? env.ctrlupd_rise_q[n] : 0;
    if (!ok) env.error("no controller-update request within 4000 cycles of its interval");
  endtask

  // The PHY withholds dfi_ctrlupd_ack: the DFI lets it ignore a controller update, so the request
  // ends at CTRLUPD_TIME.MIN and nothing is reported.
  task ctrlupd_withheld_case();
    int unsigned n_ce, n_ue;
    longint unsigned t;
    bit ok;
    clear_all("ctrlupd acknowledge withheld");
    n_ce = env.fault_ce_rise_q.size();
    n_ue = env.fault_ue_rise_q.size();
    env.set_phy_ctrlupd(0, 2, 4);
    wr_ctrlupd_time(40, 128);
    one_ctrlupd_window(t, ok);
    env.wait_core(300);
    expect_none(n_ce, n_ue, "ctrlupd acknowledge withheld");
    env.set_phy_ctrlupd(1, 2, 4);
  endtask

  // The PHY holds dfi_ctrlupd_ack beyond CTRLUPD_TIME.MAX: the CTRLUPD watchdog, bound MAX from
  // the first cycle of the request.
  task ctrlupd_held_case();
    int unsigned cnt0, n0, mx;
    longint unsigned t;
    bit ok;
    mx = 64;
    clear_all("ctrlupd acknowledge held");
    fault_count(CLS_DFI, cnt0);
    n0 = env.fault_ue_rise_q.size();
    env.set_phy_ctrlupd(1, 2, 1000, 1);
    wr_ctrlupd_time(4, mx);
    one_ctrlupd_window(t, ok);
    if (ok)
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_CTRLUPD, cnt0, n0, t, mx, REG_WDOG_STATUS,
                 elb_pkg::ELB_WDOG_CTRLUPD, "ctrlupd acknowledge held past CTRLUPD_TIME.MAX");
    env.wait_core(200);
    env.set_phy_ctrlupd(1, 2, 4);
    wr_ctrlupd_time(env.cfg.ctrlupd_min, env.cfg.ctrlupd_max);
  endtask

  // ---- DFI PHY update ----
  // The PHY model requests an update of type ty held hold cycles after its acknowledge; returns
  // the rises of the request and of the acknowledge.
  task phy_update(int unsigned ty, int unsigned hold, output longint unsigned t_req,
                  output longint unsigned t_ack, output bit ok);
    int unsigned nr, na;
    nr = env.phyupd_rise_q.size();
    na = env.phyupd_ack_q.size();
    env.mlog.phy_resp_bound = 4096;
    env.mlog.phy_resp_set = 1;
    env.mlog.phy_req_q.push_back((ty << 16) | hold);
    wait_grow(env.phyupd_rise_q, nr, 64, ok);
    t_req = ok ? env.phyupd_rise_q[nr] : 0;
    if (!ok) env.error("the PHY model's update request did not appear on dfi_phyupd_req");
    wait_grow(env.phyupd_ack_q, na, 4096, ok);
    t_ack = ok ? env.phyupd_ack_q[na] : 0;
    if (!ok) env.error($sformatf("PHY update of type %0d not acknowledged", ty));
  endtask

  // The controller's acknowledge needs the channel idle for its settle time (16 cycles), so a
  // PHYUPD_RESP (tphyupd_resp) of 4 is always exceeded: the PHYUPD watchdog.
  task phyupd_resp_case();
    int unsigned cnt0, n0, resp;
    longint unsigned t, ta;
    bit ok;
    resp = 4;
    clear_all("phyupd response bound");
    fault_count(CLS_DFI, cnt0);
    n0 = env.fault_ue_rise_q.size();
    wr_reg(elb_reg_pkg::ELB_REG_PHYUPD_RESP_OFFSET, resp);
    phy_update(1, 8, t, ta, ok);
    if (t != 0)
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_PHYUPD, cnt0, n0, t, resp, REG_WDOG_STATUS,
                 elb_pkg::ELB_WDOG_PHYUPD, "phyupd acknowledge later than PHYUPD_RESP");
    env.wait_core(100);
    wr_reg(elb_reg_pkg::ELB_REG_PHYUPD_RESP_OFFSET, env.cfg.phyupd_resp);
  endtask

  // The PHY model holds its request 200 cycles after the acknowledge, PHYUPD_MAX[2] is 32: the
  // PHYUPD_HOLD watchdog, bound PHYUPD_MAX of the type from the first cycle with both high.
  task phyupd_hold_case();
    int unsigned cnt0, n0, mx;
    longint unsigned t, ta;
    bit ok;
    mx = 32;
    clear_all("phyupd held past PHYUPD_MAX");
    fault_count(CLS_DFI, cnt0);
    n0 = env.fault_ue_rise_q.size();
    wr_reg(
        12'(elb_reg_pkg::ELB_REG_PHYUPD_MAX_OFFSET + 2 * elb_reg_pkg::ELB_REG_PHYUPD_MAX_STRIDE0),
        mx);
    phy_update(2, 200, t, ta, ok);
    if (ta != 0)
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_PHYUPD_HOLD, cnt0, n0, ta, mx, REG_WDOG_STATUS,
                 WDOG_PHYUPD_HOLD, "PHY update of type 2 held past PHYUPD_MAX[2]");
    env.wait_core(300);
    wr_reg(
        12'(elb_reg_pkg::ELB_REG_PHYUPD_MAX_OFFSET + 2 * elb_reg_pkg::ELB_REG_PHYUPD_MAX_STRIDE0),
        0);
  endtask

  // ---- Refresh deadline ----
  // One postponed refresh allowed (REF_CTRL.POSTPONE 1; no pull-in in this test, so the device
  // count left by a REF is 0: at P = 1 every REF is urgent at a device expiry): right after a REF
  // of every rank the PHY model requests an update held for 2.5 tREFI; a pending PHY update goes
  // before every refresh and the intervals keep counting, so a rank's second device expiry after
  // its last REF finds the device count at the limit. The specification places the source bit
  // more than 1 and at most 2 tREFI + 1 cycles after that REF; the test takes the rank whose REF
  // came first, and as the device expiry precedes its REF on an idle rank by the few cycles of
  // the refresh sequencer's STOP and CMD states and the grant, it expects the output
  // 2 tREFI + 1 + 3 cycles after the REF, up to 16 cycles earlier.
  task ref_deadline_case();
    int unsigned cnt0, n0, refi, nr;
    longint unsigned t0, t_first, t, ta;
    longint unsigned ts[$];
    bit ok;
    nr   = env.cfg.hw.num_ranks;
    refi = env.cfg.tm.refi >> $clog2(env.cfg.hw.dfi_ratio);
    wr_reg(elb_reg_pkg::ELB_REG_REF_CTRL_OFFSET,
           (32'(1) << elb_reg_pkg::ELB_REG_REF_CTRL_EN_LSB) |
           (32'(1) << elb_reg_pkg::ELB_REG_REF_CTRL_POSTPONE_LSB));
    env.mlog.ev.delete();
    env.mlog.on = 1;
    t0 = now();
    ok = 1;
    for (int unsigned r = 0; r < nr && ok; r++) begin
      int unsigned k;
      k = 0;
      do begin
        env.wait_core(1);
        k++;
        env.mlog.times(r, elb_dfi_ev::EV_REF, t0, now() + 1, ts);
      end while (ts.size() == 0 && k < 3 * refi);
      ok = (ts.size() != 0);
    end
    if (!ok) begin
      env.error("refresh deadline: no REF of every rank within 3 tREFI");
      env.mlog.on = 0;
      return;
    end
    clear_all("refresh deadline");
    t_first = 0;
    for (int unsigned r = 0; r < nr; r++) begin
      env.mlog.times(r, elb_dfi_ev::EV_REF, t0, now() + 1, ts);
      if (t_first == 0 || ts[ts.size()-1] < t_first) t_first = ts[ts.size()-1];
    end
    fault_count(elb_pkg::ELB_FLT_REF_DEADLINE, cnt0);
    n0 = env.fault_ue_rise_q.size();
    note($sformatf(
         "refresh deadline: last REF of the first rank at cycle %0d, tREFI %0d", t_first, refi));
    phy_update(3, 5 * refi / 2, t, ta, ok);
    expect_det(elb_pkg::ELB_FLT_REF_DEADLINE, elb_cov_fault::DET_REF_DEADLINE, cnt0, n0, t_first,
               2 * refi + 1, 0, 0, "refresh held off past its one postponement", 16);
    // Let the update end and the owed refreshes issue, then back to the test's setting.
    env.wait_core(5 * refi / 2 + 200);
    env.mlog.on = 0;
    wr_reg(elb_reg_pkg::ELB_REG_REF_CTRL_OFFSET,
           (32'(1) << elb_reg_pkg::ELB_REG_REF_CTRL_EN_LSB) |
           (32'(env.cfg.ref_postpone) << elb_reg_pkg::ELB_REG_REF_CTRL_POSTPONE_LSB));
    env.wait_core(200);
  endtask

  // ---- DFI low-power handshake ----
  task wr_pwr_lp(bit en, int unsigned resp, int unsigned wake_max);
    wr_reg(elb_reg_pkg::ELB_REG_PWR_LP_OFFSET,
           (32'(en) << elb_reg_pkg::ELB_REG_PWR_LP_EN_LSB) |
           (32'(resp) << elb_reg_pkg::ELB_REG_PWR_LP_RESP_LSB) |
           (32'(wake_max) << elb_reg_pkg::ELB_REG_PWR_LP_WAKE_MAX_LSB));
  endtask

  // Self-refresh on a short idle timer with the DFI low-power handshake on; returns the rise of
  // the low-power requests.
  task enter_lp(output longint unsigned t, output bit ok);
    int unsigned n;
    n = env.lp_req_rise_q.size();
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 300);
    wait_grow(env.lp_req_rise_q, n, 3 * (env.cfg.tm.refi >> $clog2(env.cfg.hw.dfi_ratio)) + 2000,
              ok);
    t = ok ? env.lp_req_rise_q[n] : 0;
    if (!ok) env.error("no DFI low-power request after the self-refresh idle time");
  endtask

  // A read of filled data wakes the ranks (checked by the scoreboard); the timer is turned off.
  task wake_lp(bit [63:0] a);
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    env.axi[0].push(burst(0, 0, a, env.cfg.gran_bytes, 8'h1));
    finish();
  endtask

  // The PHY withholds dfi_lp_ack: it declines low power, which is no fault; the power-state
  // manager withdraws the requests after PWR_LP.RESP and the ranks stay in self-refresh.
  task lp_withheld_case();
    int unsigned n_ce, n_ue;
    longint unsigned t;
    bit ok;
    clear_all("lp acknowledge withheld");
    n_ce = env.fault_ce_rise_q.size();
    n_ue = env.fault_ue_rise_q.size();
    env.set_phy_lp(0, 4, 0);
    wr_pwr_lp(1, 64, 64);
    enter_lp(t, ok);
    env.wait_core(200);
    expect_none(n_ce, n_ue, "lp acknowledge withheld");
    wake_lp(base);
    env.set_phy_lp(1, 4, 0);
    wr_pwr_lp(0, 16, 64);
  endtask

  // The PHY holds dfi_lp_ack 200 cycles after the requests fell at the wake, PWR_LP.WAKE_MAX is
  // 32: the LP watchdog, bound WAKE_MAX from the first cycle with the acknowledge high and both
  // requests low.
  task lp_wake_case();
    int unsigned cnt0, n0, nf, wmax;
    longint unsigned t;
    bit ok;
    wmax = 32;
    clear_all("lp acknowledge held at the exit");
    env.set_phy_lp(1, 4, 200);
    wr_pwr_lp(1, 64, wmax);
    enter_lp(t, ok);
    if (!ok) return;
    env.wait_core(64);
    fault_count(CLS_DFI, cnt0);
    n0 = env.fault_ue_rise_q.size();
    nf = env.lp_req_fall_q.size();
    wake_lp(gran(1));
    wait_grow(env.lp_req_fall_q, nf, 1, ok);
    if (!ok) env.error("lp acknowledge held: the low-power requests never fell");
    else
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_LP, cnt0, n0, env.lp_req_fall_q[nf], wmax,
                 REG_WDOG_STATUS, elb_pkg::ELB_WDOG_LP, "lp acknowledge held past PWR_LP.WAKE_MAX");
    env.wait_core(300);
    env.set_phy_lp(1, 4, 0);
    wr_pwr_lp(0, 16, 64);
  endtask

  function int unsigned wl_cyc();
    return cyc(env.cfg.tm.al + env.cfg.tm.cwl + env.cfg.tm.pl);
  endfunction

  // ---- RAM parity: write data SRAM and return buffers ----
  // RAM_SEL 0: the next W granule written into the write data SRAM has its parity inverted; the
  // source bit comes one cycle before the granule's first dfi_wrdata word is on the DFI
  // (tphy_wrdata after the first dfi_wrdata_en phase) and the granule is written as poison (its
  // read-back answers SLVERR and reports ECC_UE).
  task wsram_parity_case(int unsigned i);
    int unsigned cnt0, n0, nw;
    longint unsigned pos;
    bit [31:0] st;
    elb_axi_txn r;
    clear_all("write data SRAM parity");
    fault_count(CLS_PAR, cnt0);
    n0 = env.fault_ue_rise_q.size();
    nw = env.wren_pos_q.size();
    wr_reg(REG_INJ_CTRL, 32'(elb_pkg::ELB_PAR_WSRAM) << elb_reg_pkg::ELB_REG_INJ_CTRL_RAM_SEL_LSB);
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << CLS_PAR);
    env.axi[0].push(burst(0, 1, gran(i), env.cfg.gran_bytes, 8'h1));
    finish();
    env.model.corrupt(env.model.gran_of(gran(i)), 2, now_ps());
    if (env.wren_pos_q.size() <= nw) env.error("write data SRAM parity: no dfi_wrdata_en");
    else begin
      pos = env.wren_pos_q[nw] + elb_fw::TPHY_WRDATA;
      expect_det(CLS_PAR, elb_cov_fault::DET_PAR_WSRAM, cnt0, n0, pos / ratio - 1, 0,
                 REG_PARITY_STATUS, elb_pkg::ELB_PAR_WSRAM, "write data SRAM parity");
    end
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    r = burst(0, 0, gran(i), env.cfg.gran_bytes, 8'h2);
    env.axi[0].push(r);
    finish();
    fault_status(st);
    if (!st[elb_pkg::ELB_FLT_ECC_UE])
      env.error($sformatf("write data SRAM parity: read-back FAULT_STATUS %08h without ECC_UE", st
                ));
    else env.sb.n_pass++;
    env.axi[0].push(burst(0, 1, gran(i), env.cfg.gran_bytes, 8'h3));
    finish();
    clear_all("write data SRAM parity, after the rewrite");
  endtask

  // RAM_SEL 1: the next read fill of a return buffer is stored (no bypass while armed) with its
  // parity inverted; on an idle port the source bit comes 5 cycles after the burst's last
  // dfi_rddata_valid word, and the read answers SLVERR.
  task rob_parity_case(int unsigned i);
    int unsigned cnt0, n0, nv;
    elb_axi_txn r;
    clear_all("return-buffer parity");
    fault_count(CLS_PAR, cnt0);
    n0 = env.fault_ue_rise_q.size();
    nv = env.rdv_last_q.size();
    wr_reg(REG_INJ_CTRL, 32'(elb_pkg::ELB_PAR_ROB) << elb_reg_pkg::ELB_REG_INJ_CTRL_RAM_SEL_LSB);
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << CLS_PAR);
    env.model.corrupt(env.model.gran_of(gran(i)), 2, now_ps());
    r = burst(0, 0, gran(i), env.cfg.gran_bytes, 8'h1);
    env.axi[0].push(r);
    finish();
    if (env.rdv_last_q.size() <= nv) env.error("return-buffer parity: no dfi_rddata_valid");
    else
      expect_det(CLS_PAR, elb_cov_fault::DET_PAR_ROB, cnt0, n0, env.rdv_last_q[nv], 5,
                 REG_PARITY_STATUS, elb_pkg::ELB_PAR_ROB, "return-buffer parity");
    if (r.rresp.size() == 0 || r.rresp[0] != RESP_SLVERR)
      env.error("return-buffer parity: the read did not answer SLVERR");
    else env.sb.n_pass++;
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    env.axi[0].push(burst(0, 1, gran(i), env.cfg.gran_bytes, 8'h2));
    finish();
  endtask

  // ---- RAM parity: replay buffer ----
  // RAM_SEL 2: the first command entering the replay buffer after the arming (column, REF or
  // MRS) is stored with inverted parity and reported the cycle after it leaves the window: with
  // CA parity off the window counts 0 and a write leaves once the DFI write path has fetched its
  // data, which it does in time for dfi_wrdata at WL (the bound taken: WL in core cycles + 2).
  task rbuf_parity_case();
    int unsigned cnt0, n0;
    longint unsigned t_arm, t_cmd;
    bit [31:0] st;
    clear_all("replay-buffer parity");
    fault_count(CLS_PAR, cnt0);
    n0 = env.fault_ue_rise_q.size();
    wr_reg(REG_INJ_CTRL, 32'(elb_pkg::ELB_PAR_RBUF) << elb_reg_pkg::ELB_REG_INJ_CTRL_RAM_SEL_LSB);
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    t_arm = now();
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << CLS_PAR);
    env.axi[0].push(burst(0, 1, gran(2), env.cfg.gran_bytes, 8'h2));
    finish();
    env.dfi_log_on = 0;
    t_cmd = 0;
    foreach (env.dfi_ev[i]) begin
      if (t_cmd == 0 && env.dfi_ev[i].cycle >= t_arm &&
          env.dfi_ev[i].kind inside {elb_dfi_ev::EV_RD, elb_dfi_ev::EV_RDA, elb_dfi_ev::EV_WR,
                                     elb_dfi_ev::EV_WRA, elb_dfi_ev::EV_REF, elb_dfi_ev::EV_MRS})
        t_cmd = env.dfi_ev[i].cycle;
    end
    if (t_cmd == 0) env.error("replay-buffer parity: no column, REF or MRS command after arming");
    else
      expect_det(CLS_PAR, elb_cov_fault::DET_PAR_RBUF, cnt0, n0, t_cmd, wl_cyc() + 2,
                 REG_PARITY_STATUS, elb_pkg::ELB_PAR_RBUF, "replay-buffer parity", wl_cyc() + 2);
    rd_reg(REG_INJ_STATUS, st);
    if (st[2]) env.error($sformatf("replay-buffer parity: INJ_STATUS %08h, still pending", st));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
  endtask

  // ---- RAM parity: AXI async FIFOs ----
  // Arms the parity injection into async FIFO ch of port 0.
  task arm_afifo(int unsigned ch);
    wr_reg(REG_INJ_CTRL,
           (32'(3) << elb_reg_pkg::ELB_REG_INJ_CTRL_RAM_SEL_LSB) |
           (32'(ch) << elb_reg_pkg::ELB_REG_INJ_CTRL_AFIFO_CH_LSB));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 32'(1) << CLS_PAR);
  endtask

  // One case per channel, each on a granule written before (i: its index in the window). The
  // source bit comes 4 cycles after the AXI handshake that wrote the entry (AW, W, AR) or that
  // took it (B, and R with a one-beat burst, whose entry holds that beat); W is bounded from the
  // write's presentation to its B handshake (the beats' handshakes are not logged). The marking:
  // AW and AR answered as a decode error without a DRAM command, W poisons its granule (SLVERR
  // on B and on every later read), B and R answer SLVERR for a made access.
  task afifo_case(int unsigned ch, int unsigned i);
    int unsigned cnt0, n0, n_cmd0, lo, early;
    bit [63:0] a;
    bit [31:0] st;
    elb_axi_txn t;
    string what;
    elb_cov_fault::det_e det;
    longint unsigned t_cause;
    a = gran(i);
    case (ch)
      AFIFO_AW: begin
        what = "AW async FIFO parity";
        det  = elb_cov_fault::DET_PAR_AFIFO_AW;
      end
      AFIFO_W: begin
        what = "W async FIFO parity";
        det  = elb_cov_fault::DET_PAR_AFIFO_W;
      end
      AFIFO_AR: begin
        what = "AR async FIFO parity";
        det  = elb_cov_fault::DET_PAR_AFIFO_AR;
      end
      AFIFO_B: begin
        what = "B async FIFO parity";
        det  = elb_cov_fault::DET_PAR_AFIFO_B;
      end
      default: begin
        what = "R async FIFO parity";
        det  = elb_cov_fault::DET_PAR_AFIFO_R;
      end
    endcase
    clear_all(what);
    fault_count(CLS_PAR, cnt0);
    n0 = env.fault_ue_rise_q.size();
    arm_afifo(ch);
    n_cmd0 = env.perf.cnt_now[2] + env.perf.cnt_now[3];
    if (ch == AFIFO_AR || ch == AFIFO_R) begin
      // The read answers SLVERR: the reference model is told so until the granule is rewritten.
      env.model.corrupt(env.model.gran_of(a), 2, now_ps());
      if (ch == AFIFO_AR) t = burst(0, 0, a, env.cfg.gran_bytes, 8'h1);
      else t = burst(0, 0, a, env.cfg.bus_bytes, 8'h1);
    end else begin
      t = burst(0, 1, a, env.cfg.gran_bytes, 8'h1);
      t.exp_slverr = 1;
    end
    env.axi[0].push(t);
    finish();
    if (ch == AFIFO_W) env.model.corrupt(env.model.gran_of(a), 2, now_ps());
    early = 0;
    lo = 4;
    case (ch)
      AFIFO_AW, AFIFO_AR: t_cause = edge_after(t.t_addr);
      AFIFO_W: begin
        t_cause = edge_after(t.t_issue);
        lo = 4 + int'(edge_after(t.t_done) - t_cause);
        early = lo - 4;
      end
      default: t_cause = edge_after(t.t_done);
    endcase
    expect_det(CLS_PAR, det, cnt0, n0, t_cause, lo, REG_PARITY_STATUS, elb_pkg::ELB_PAR_AFIFO, what,
               early);
    if ((ch == AFIFO_AW || ch == AFIFO_AR) && env.perf.cnt_now[2] + env.perf.cnt_now[3] != n_cmd0)
      env.error($sformatf("%s: the marked burst made a DRAM access", what));
    fault_status(st);
    if (st[elb_pkg::ELB_FLT_DECERR]) env.error($sformatf("%s: counted as DECERR", what));
    if (ch == AFIFO_W) begin
      fault_count(elb_pkg::ELB_FLT_ECC_UE, cnt0);
      t = burst(0, 0, a, env.cfg.gran_bytes, 8'h2);
      env.axi[0].push(t);
      finish();
      if (t.rresp.size() == 0 || t.rresp[0] != RESP_SLVERR)
        env.error("W async FIFO parity: the poisoned granule did not read SLVERR");
      else env.sb.n_pass++;
      clear_faults(32'(1) << elb_pkg::ELB_FLT_ECC_UE);
    end
    rd_reg(REG_INJ_STATUS, st);
    if (st[2]) env.error($sformatf("%s: INJ_STATUS %08h, still pending", what, st));
    wr_reg(elb_reg_pkg::ELB_REG_FAULT_INJECT_OFFSET, 0);
    // The granule written again: good data for every later read.
    env.axi[0].push(burst(0, 1, a, env.cfg.gran_bytes, 8'h3));
    finish();
    clear_all({what, ", after the rewrite"});
  endtask

  // ---- Lost read ----
  // The PHY model drops the burst of a read: DFI_TMO_RD after its rddata_en without
  // dfi_rddata_valid the RDDATA watchdog fires (DFI_TIMEOUT), the read answers SLVERR, and once
  // the DFI interface is idle the uncorrectable stop follows (CA_PAR_UE, REPLAY_STATUS.STOPPED).
  task lost_read_case();
    int unsigned cnt0, cnt_ca, n0, nd, tmo;
    bit [31:0] st;
    elb_axi_txn r;
    bit ok;
    tmo = 8;
    clear_all("lost read");
    fault_count(CLS_DFI, cnt0);
    fault_count(elb_pkg::ELB_FLT_CA_PAR_UE, cnt_ca);
    n0 = env.fault_ue_rise_q.size();
    nd = env.rd_drop_q.size();
    wr_reg(REG_DFI_TMO_RD, tmo);
    env.drop_rd(1);
    // Written data, declared lost to the reference model: the read must answer SLVERR.
    env.model.corrupt(env.model.gran_of(gran(3)), 2, now_ps());
    r = burst(0, 0, gran(3), env.cfg.gran_bytes, 8'h3);
    env.axi[0].push(r);
    finish();
    wait_grow(env.rd_drop_q, nd, 1, ok);
    if (!ok) env.error("lost read: the PHY model dropped no burst");
    else
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_RDDATA, cnt0, n0, env.rd_drop_q[nd], tmo,
                 REG_WDOG_STATUS, elb_pkg::ELB_WDOG_RDDATA, "lost read", 1);
    if (r.rresp.size() == 0 || r.rresp[0] != RESP_SLVERR)
      env.error("lost read: the read did not answer SLVERR");
    else env.sb.n_pass++;
    fault_status(st);
    if (!st[elb_pkg::ELB_FLT_CA_PAR_UE])
      env.error($sformatf("lost read: FAULT_STATUS %08h without CA_PAR_UE", st));
    else begin
      fault_count(elb_pkg::ELB_FLT_CA_PAR_UE, cnt0);
      if (cnt0 <= cnt_ca) env.error("lost read: FAULT_CNT of CA_PAR_UE did not count");
      else
        env.cov_fault.sample_det(elb_cov_fault::DET_LOST_READ, env.vif.fault_ce, env.vif.fault_ue);
    end
    rd_reg(REG_REPLAY_STATUS, st);
    if (!st[1]) env.error($sformatf("lost read: REPLAY_STATUS %08h, not stopped", st));
    else env.sb.n_pass++;
    wr_reg(REG_DFI_TMO_RD, 0);
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_UE);
  endtask

  // ---- Initialization ----
  // A second initialization in the firmware order (ports off, apply, start); returns the rise
  // of dfi_init_start. With wait_done the training-done interrupt is awaited and the ports are
  // enabled again.
  task reinit(bit wait_done, output longint unsigned t_start);
    int unsigned n;
    bit [31:0] v;
    bit ok;
    env.fw.enable_ports(0);
    wr_reg(elb_reg_pkg::ELB_REG_TIMING_APPLY_OFFSET, 32'(1));
    for (int unsigned k = 0; k < 200; k++) begin
      rd_reg(elb_reg_pkg::ELB_REG_TIMING_APPLY_OFFSET, v);
      if (!v[elb_reg_pkg::ELB_REG_TIMING_APPLY_PENDING_LSB]) break;
    end
    n = env.init_start_rise_q.size();
    wr_reg(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
           32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    wait_grow(env.init_start_rise_q, n, 2000, ok);
    t_start = ok ? env.init_start_rise_q[n] : 0;
    if (!ok) env.error("re-initialization: dfi_init_start did not rise");
    if (!wait_done) return;
    env.fw.wait_train_done(ok);
    if (!ok) env.error("re-initialization did not finish");
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
  endtask

  // dfi_init_complete 500 cycles after dfi_init_start at a re-initialization (after the lost
  // read's stop), DFI_TMO_INIT 200: the INIT watchdog fires, then the initialization completes.
  task reinit_wdog_case();
    int unsigned cnt0, n0, tmo;
    longint unsigned t;
    bit ok;
    tmo = 200;
    clear_all("dfi_init_complete late at a re-initialization");
    fault_count(CLS_DFI, cnt0);
    n0 = env.fault_ue_rise_q.size();
    env.set_init_delay(500);
    wr_reg(REG_DFI_TMO_INIT, tmo);
    reinit(0, t);
    if (t != 0)
      expect_det(CLS_DFI, elb_cov_fault::DET_WDOG_INIT, cnt0, n0, t, tmo, REG_WDOG_STATUS,
                 elb_pkg::ELB_WDOG_INIT, "dfi_init_complete late at a re-initialization");
    env.fw.wait_train_done(ok);
    if (!ok) env.error("re-initialization with a late dfi_init_complete did not finish");
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    wr_reg(REG_DFI_TMO_INIT, 0);
    env.set_init_delay(10);
  endtask

  // A maintenance grant of init missing within INIT_TIMEOUT at a re-initialization (run by test
  // init_grant_timeout, not by this test's run()): with
  // INIT_TIMEOUT 2, below the waits the command scheduler holds between the init commands (tMRD
  // between MRS commands, tMOD before ZQCL), a grant wait of the MRS sequence times out. The
  // init sequencer reports INIT (its source bit INIT_TIMEOUT + 2 cycles after the previous
  // grant, which is the last init command on DFI less the 2 cycles from grant to pins) and stops
  // in its error state; the next start with the reset INIT_TIMEOUT brings the controller up
  // again. (INIT_TIMEOUT no longer times dfi_init_complete: that is the INIT watchdog alone, case
  // reinit_wdog_case and test dfi_tmo_once.)
  task init_timeout_case();
    int unsigned cnt0, n0, tmo;
    longint unsigned t, t_cmd, t_fault;
    bit [31:0] kinds0;
    bit ok;
    tmo = 2;
    clear_all("init grant beyond INIT_TIMEOUT");
    fault_count(elb_pkg::ELB_FLT_INIT, cnt0);
    n0 = env.fault_ue_rise_q.size();
    kinds0 = env.mlog.kinds;
    env.mlog.kinds = kinds0 | (32'(1) << elb_dfi_ev::EV_MRS);
    env.mlog.ev.delete();
    env.mlog.on = 1;
    // INIT_TIMEOUT is written once dfi_init_complete has come (10 cycles after dfi_init_start),
    // during the fixed RESET_n and CKE waits, so the DFI handshake is not what it times (it does
    // not time it at all) and the MRS grants take the new value.
    reinit(0, t);
    env.wait_core(12);
    wr_reg(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET, tmo);
    wait_grow(env.fault_ue_rise_q, n0, 20000, ok);
    env.mlog.on = 0;
    if (!ok) begin
      env.error("init grant beyond INIT_TIMEOUT: fault_ue did not rise");
    end else begin
      // The last init command before the fault output rose.
      t_fault = env.fault_ue_rise_q[n0];
      t_cmd   = 0;
      foreach (env.mlog.ev[i])
      if (env.mlog.ev[i].cycle < t_fault && env.mlog.ev[i].cycle > t_cmd)
        t_cmd = env.mlog.ev[i].cycle;
      if (t_cmd == 0) env.error("init grant beyond INIT_TIMEOUT: no init command before the fault");
      else
        expect_det(elb_pkg::ELB_FLT_INIT, elb_cov_fault::DET_INIT_TIMEOUT, cnt0, n0, t_cmd - 2,
                   tmo + 2, 0, 0, "init grant beyond INIT_TIMEOUT", 2);
    end
    env.mlog.kinds = kinds0;
    env.wait_core(200);
    wr_reg(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET,
           32'((1 << elb_reg_pkg::ELB_REG_INIT_TIMEOUT_VALUE_W) - 1));
    reinit(1, t);
    clear_all("after the init timeout");
  endtask

  // Written data read back through every port after the cases (the scoreboard checks it).
  task final_traffic();
    env.fill(0, base, 64'h1000);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
      for (int unsigned i = 0; i < 4; i++)
        env.axi[p].push(burst(p, 0, gran(4 * i), 4 * env.cfg.gran_bytes, 8'(i)));
    finish();
  endtask

  virtual task run();
    base = 64'h0040_0000;
    // No pull-in: the owed count stays at 0 or 1 on an idle rank (refresh deadline case).
    env.cfg.ref_pullin = 0;
    bring_up();
    enable_fault_irq(16'hFFFF & ~16'(1 << elb_pkg::ELB_FLT_DECERR));
    env.fill(0, base, 64'h2000);
    ctrlupd_withheld_case();
    ctrlupd_held_case();
    phyupd_resp_case();
    phyupd_hold_case();
    ref_deadline_case();
    lp_withheld_case();
    lp_wake_case();
    wsram_parity_case(6);
    rob_parity_case(7);
    rbuf_parity_case();
    afifo_case(AFIFO_AW, 8);
    afifo_case(AFIFO_W, 9);
    afifo_case(AFIFO_AR, 10);
    afifo_case(AFIFO_B, 11);
    afifo_case(AFIFO_R, 12);
    lost_read_case();
    reinit_wdog_case();
    final_traffic();
    note($sformatf("%0d detector cases checked", n_det));
  endtask
endclass
