// elb_test_refresh_corner: the refresh unit's less common paths, from its specification
// (doc/units/refresh.rst, "Refresh per rank", "ZQ short calibration", "Operation sequencer",
// "DFI controller-update windows") and the register map (REF_CTRL, REF_STATUS, UPD_CNT). The
// device model's refresh_interval rule is off in this test (case 1 stops refresh on purpose);
// every other timing rule and the scoreboard stay on. 1. REF_CTRL.EN off for three tREFI: no REF
// and no ZQCS on DFI, REF_CNT unchanged; on again: a REF of every rank within two tREFI. 2. The
// deadline flag: postponement 1 and a PHY update held for tREFI - 16: REF_STATUS shows the flag of
// a rank (device count at the limit, legal) and no REF_DEADLINE fault; once the update ends the
// owed REFs issue and the flags clear. 3. An owed ZQCS: ZQCS_INTERVAL 400 with a PHY update held
// for 900 cycles: REF_STATUS.ZQCS_OWED set during the update, a ZQCS of every rank after it, the
// flag clear. 4. Self-refresh exit: every rank in self-refresh on its idle timer for two tREFI; a
// read to each rank: the first REF or ACT to the rank after its CKE rises is a REF (the urgent
// refresh after the exit). 5. A controller-update window with every rank in self-refresh: the
// ranks stay in self-refresh (CKE low through the window), UPD_CNT.CTRLUPD counts it.
class elb_test_refresh_corner extends elb_test_fault_detect;
  int unsigned refi;

  function new(elb_tb_env e);
    super.new(e);
    name = "refresh_corner";
  endfunction

  task ref_status(output bit [31:0] v);
    rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, v);
  endtask

  task ref_ctrl(bit en, int unsigned postpone, int unsigned pullin);
    wr_reg(elb_reg_pkg::ELB_REG_REF_CTRL_OFFSET,
           (32'(en) << elb_reg_pkg::ELB_REG_REF_CTRL_EN_LSB) |
           (32'(postpone) << elb_reg_pkg::ELB_REG_REF_CTRL_POSTPONE_LSB) |
           (32'(pullin) << elb_reg_pkg::ELB_REG_REF_CTRL_PULLIN_LSB));
  endtask

  task ref_cnt(int unsigned r, output int unsigned n);
    bit [31:0] v;
    rd_reg(12'(elb_reg_pkg::ELB_REG_REF_CNT_OFFSET + 4 * r), v);
    n = v;
  endtask

  function int unsigned nr();
    return env.cfg.hw.num_ranks;
  endfunction

  task refresh_off_on();
    longint unsigned t0, t1;
    int unsigned c0[2], c1[2];
    longint unsigned ts[$];
    bit ok;
    env.mlog.ev.delete();
    env.mlog.on = 1;
    ref_ctrl(0, env.cfg.ref_postpone, env.cfg.ref_pullin);
    env.wait_core(300);
    for (int unsigned r = 0; r < nr(); r++) ref_cnt(r, c0[r]);
    t0 = now();
    env.wait_core(3 * refi);
    t1 = now();
    for (int unsigned r = 0; r < nr(); r++) begin
      ref_cnt(r, c1[r]);
      check_eq(env.mlog.count(r, elb_dfi_ev::EV_REF, t0, t1) + env.mlog.count(
               r, elb_dfi_ev::EV_ZQCS, t0, t1), 0, $sformatf(
               "rank %0d: REF or ZQCS on DFI with REF_CTRL.EN 0", r));
      check_eq(c1[r], c0[r], $sformatf("rank %0d: REF_CNT with REF_CTRL.EN 0", r));
    end
    ref_ctrl(1, env.cfg.ref_postpone, env.cfg.ref_pullin);
    t0 = now();
    for (int unsigned r = 0; r < nr(); r++) begin
      int unsigned k;
      k = 0;
      do begin
        env.wait_core(4);
        k += 4;
        env.mlog.times(r, elb_dfi_ev::EV_REF, t0, now() + 1, ts);
      end while (ts.size() == 0 && k < 2 * refi);
      check(ts.size() != 0, $sformatf("rank %0d: no REF within 2 tREFI of REF_CTRL.EN 1", r));
    end
    env.mlog.on = 0;
  endtask

  task deadline_flag();
    bit [31:0] v, st;
    longint unsigned t, ta;
    bit seen;
    bit ok;
    ref_ctrl(1, 1, 0);
    env.wait_core(2 * refi);
    clear_all("deadline flag");
    env.mlog.phy_resp_bound = 4096;
    env.mlog.phy_resp_set   = 1;
    // Held for tREFI - 16 cycles after the acknowledge, which follows UPD_SETTLE (16 cycles) of
    // idle at least: a device expiry (every rank's, tREFI apart) falls into the update, and as
    // a rule no second one.
    env.mlog.phy_req_q.push_back((32'(3) << 16) | (refi - 16));
    seen = 0;
    for (int unsigned k = 0; k < refi - 16; k += 64) begin
      env.wait_core(64);
      ref_status(v);
      seen |= (v[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+:2] != 0);
    end
    check(seen, "no REF_STATUS.DEADLINE flag with refresh held off at postponement 1");
    env.wait_core(refi);
    ref_status(v);
    check(v[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+:2] == 0, $sformatf(
          "REF_STATUS %08h: a deadline flag still set after the update", v));
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE], $sformatf(
          "FAULT_STATUS %08h: REF_DEADLINE for a device count at the limit", st));
    ref_ctrl(1, env.cfg.ref_postpone, env.cfg.ref_pullin);
    clear_all("after the deadline flag");
  endtask

  task zqcs_owed();
    bit [31:0] v;
    longint unsigned t0;
    bit seen;
    env.mlog.ev.delete();
    env.mlog.on = 1;
    wr_reg(elb_reg_pkg::ELB_REG_ZQCS_INTERVAL_OFFSET, 400);
    env.wait_core(100);
    env.mlog.phy_resp_bound = 4096;
    env.mlog.phy_resp_set   = 1;
    env.mlog.phy_req_q.push_back((32'(0) << 16) | 900);
    seen = 0;
    for (int unsigned k = 0; k < 900; k += 50) begin
      env.wait_core(50);
      ref_status(v);
      seen |= (v[elb_reg_pkg::ELB_REG_REF_STATUS_ZQCS_OWED_LSB+:2] != 0);
    end
    check(seen, "no REF_STATUS.ZQCS_OWED during a PHY update longer than ZQCS_INTERVAL");
    wr_reg(elb_reg_pkg::ELB_REG_ZQCS_INTERVAL_OFFSET, 0);
    // Nothing issues while the update is acknowledged: a ZQCS after its acknowledge came after it.
    t0 = (env.phyupd_ack_q.size() != 0) ? env.phyupd_ack_q[env.phyupd_ack_q.size()-1] : 0;
    env.wait_core(1000);
    for (int unsigned r = 0; r < nr(); r++)
      check(t0 != 0 && env.mlog.count(r, elb_dfi_ev::EV_ZQCS, t0, now()) != 0, $sformatf(
            "rank %0d: no ZQCS after the update", r));
    ref_status(v);
    check(v[elb_reg_pkg::ELB_REG_REF_STATUS_ZQCS_OWED_LSB+:2] == 0, $sformatf(
          "REF_STATUS %08h: ZQCS still owed", v));
    env.mlog.on = 0;
  endtask

  // Every rank into self-refresh on its idle timer; ok = 0 after the bound. SR_IDLE stays set
  // (a rank stays in self-refresh only while its entry condition holds); the caller clears it.
  task enter_sr(output bit ok);
    int unsigned k;
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 200);
    k = 0;
    do begin
      env.wait_core(1);
      k++;
      ok = 1;
      for (int unsigned r = 0; r < nr(); r++) ok &= !env.cke[r];
    end while (!ok && k < 3 * refi + 2000);
  endtask

  // The granule of the self-refresh exit case's wake-up read to rank r.
  function bit [63:0] sr_gran(int unsigned r);
    bit [63:0] a;
    a = gran(16 + r);
    if (env.cfg.map_rank < 63) a[env.cfg.map_rank] = r[0];
    return a;
  endfunction

  task sr_exit_refresh();
    bit ok;
    bit [31:0] kinds0;
    longint unsigned t_up[2];
    kinds0 = env.mlog.kinds;
    env.mlog.kinds = kinds0 | (32'(1) << elb_dfi_ev::EV_ACT);
    // The granules the wake-up reads below read are written first, so that the scoreboard
    // checks those reads (with two ranks the granule of rank 1 is otherwise never written).
    for (int unsigned r = 0; r < nr(); r++) begin
      bit [63:0] a;
      a = sr_gran(r);
      env.axi[0].push(burst(0, 1, a, env.cfg.gran_bytes, 8'(r)));
    end
    finish();
    enter_sr(ok);
    check(ok, "self-refresh exit: the ranks did not enter self-refresh");
    if (!ok) begin
      wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      return;
    end
    env.wait_core(2 * refi);
    env.mlog.ev.delete();
    env.mlog.on = 1;
    foreach (t_up[r]) t_up[r] = 0;
    for (int unsigned r = 0; r < nr(); r++) begin
      env.axi[0].push(burst(0, 0, sr_gran(r), env.cfg.gran_bytes, 8'(r)));
    end
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    for (int unsigned k = 0; k < 20000; k++) begin
      bit all;
      env.wait_core(1);
      all = 1;
      for (int unsigned r = 0; r < nr(); r++) begin
        if (t_up[r] == 0 && env.cke[r]) t_up[r] = now();
        all &= (t_up[r] != 0);
      end
      if (all) break;
    end
    finish();
    env.mlog.on = 0;
    for (int unsigned r = 0; r < nr(); r++) begin
      longint unsigned first;
      int unsigned kind;
      first = 0;
      kind  = 0;
      foreach (env.mlog.ev[i])
      if (env.mlog.ev[i].rank == r && env.mlog.ev[i].cycle >= t_up[r] &&
            (env.mlog.ev[i].kind == elb_dfi_ev::EV_REF || env.mlog.ev[i].kind == elb_dfi_ev::EV_ACT)
            && (first == 0 || env.mlog.ev[i].cycle < first)) begin
        first = env.mlog.ev[i].cycle;
        kind  = env.mlog.ev[i].kind;
      end
      check(t_up[r] != 0 && kind == elb_dfi_ev::EV_REF, $sformatf(
            "rank %0d: self-refresh exit (CKE up at %0d): first REF or ACT is kind %0d, at %0d",
            r,
            t_up[r],
            kind,
            first
            ));
    end
    env.mlog.kinds = kinds0;
  endtask

  task ctrlupd_in_sr();
    bit ok;
    bit [31:0] u0, u1;
    bit cke_up;
    int unsigned n;
    enter_sr(ok);
    check(ok, "controller update in self-refresh: the ranks did not enter self-refresh");
    if (!ok) begin
      wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      return;
    end
    rd_reg(elb_reg_pkg::ELB_REG_UPD_CNT_OFFSET, u0);
    n = env.ctrlupd_rise_q.size();
    wr_reg(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, 200);
    cke_up = 0;
    for (int unsigned k = 0; k < 2000 && env.ctrlupd_rise_q.size() == n; k++) begin
      env.wait_core(1);
      for (int unsigned r = 0; r < nr(); r++) cke_up |= env.cke[r];
    end
    wr_reg(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, 0);
    for (int unsigned k = 0; k < 300; k++) begin
      env.wait_core(1);
      for (int unsigned r = 0; r < nr(); r++) cke_up |= env.cke[r];
    end
    check(env.ctrlupd_rise_q.size() > n,
          "no controller-update window with the ranks in self-refresh");
    check(!cke_up, "a rank left self-refresh for a controller-update window");
    rd_reg(elb_reg_pkg::ELB_REG_UPD_CNT_OFFSET, u1);
    check(u1[15:0] > u0[15:0], $sformatf(
          "UPD_CNT.CTRLUPD %0d -> %0d after a window", u0[15:0], u1[15:0]));
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    env.axi[0].push(burst(0, 0, gran(20), env.cfg.gran_bytes, 8'h1));
    finish();
  endtask

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  function void check_eq(longint unsigned a, longint unsigned b, string what);
    if (a == b) env.sb.n_pass++;
    else env.error($sformatf("%s: %0d, expected %0d", what, a, b));
  endfunction

  virtual task run();
    base = 64'h0040_0000;
    refi = env.cfg.tm.refi >> $clog2(env.cfg.hw.dfi_ratio);
    env.refresh_check = 0;
    bring_up();
    env.fill(0, base, 64'h2000);
    refresh_off_on();
    deadline_flag();
    zqcs_owed();
    sr_exit_refresh();
    ctrlupd_in_sr();
    final_traffic();
  endtask
endclass
