// elb_test_dfi_update: DFI controller-update windows and PHY update requests under traffic, from
// the refresh unit's specification (doc/units/refresh.rst, "DFI controller-update windows", "PHY
// update requests"). A controller-update interval and its request bounds (CTRLUPD_TIME MIN and
// MAX) are programmed and the PHY model acknowledges after a delay and holds the acknowledge
// beyond MIN; while every port runs random
// traffic with backpressure, the PHY model raises update requests of types 0 to 3 in turn. The
// testbench monitor (elb_maint_log) checks that no command and no data enable is on DFI in a cycle
// where dfi_ctrlupd_req or dfi_phyupd_ack is high, measures each controller-update request (at
// least MIN and at least as long as the acknowledge, at most MAX cycles, never falling while
// acknowledged) and each PHY update's response time (at most PHYUPD_RESP, which
// the PHY model also checks as rule phyupd_resp), and counts both: every PHY request must be
// acknowledged, the number of windows must follow the interval, and UPD_CNT must equal the
// counts of the monitor. The device model's rules ctrlupd_idle and phyupd_idle, every timing
// parameter and the scoreboard run as in every test.
class elb_test_dfi_update extends elb_test_base;
  int unsigned ctrl_interval = 2500;  // CTRLUPD_INTERVAL, core cycles
  int unsigned ctrl_min = 4;  // CTRLUPD_TIME.MIN
  int unsigned ctrl_max = 40;  // CTRLUPD_TIME.MAX
  int unsigned phy_resp = 1024;  // PHYUPD_RESP: covers a refresh under way (tRFC) and the PREAs
  int unsigned n_phy = 8;  // PHY update requests, types 0..3 in turn
  int unsigned ack_delay = 1;  // PHY model: ctrlupd_ack after this many cycles, held ack_hold
  int unsigned ack_hold = 10;  // above MIN: the request must follow the acknowledge

  function new(elb_tb_env e);
    super.new(e, "dfi_update");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  virtual task run();
    elb_traffic_random g[DV_MAX_PORTS];
    bit [63:0] base;
    longint unsigned span;
    longint unsigned t_start, t_stop;
    int unsigned np;
    int unsigned n_ctrl_reg, n_phy_reg;
    bit [31:0] v;
    np = env.cfg.num_ports;
    env.refresh_check = 1;
    env.cfg.ctrlupd_interval = ctrl_interval;
    env.cfg.ctrlupd_min = ctrl_min;
    env.cfg.ctrlupd_max = ctrl_max;
    env.cfg.phyupd_resp = phy_resp;
    env.mlog.ctrl_ack_delay = ack_delay;
    env.mlog.ctrl_ack_hold = ack_hold;
    env.mlog.ctrl_set = 1;
    env.mlog.phy_resp_bound = phy_resp;
    env.mlog.phy_resp_set = 1;
    env.mlog.on = 1;
    env.mlog.kinds |= 32'(1) << elb_dfi_ev::EV_MRS;
    bring_up();
    // Init done: the ZQCL of init, or the last MRS of training (leaving MPR mode) after it.
    t_start = env.mlog.last(elb_dfi_ev::EV_ZQCL);
    check(t_start != 0, "no ZQCL of init in the DFI log");
    if (env.mlog.last(elb_dfi_ev::EV_MRS) > t_start) t_start = env.mlog.last(elb_dfi_ev::EV_MRS);
    base = 64'h0010_0000;
    span = 16 * 1024;
    env.fill(0, base, span);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", base, span);
      g[p].rd_pct = 55;
      g[p].limit = 0;
      g[p].max_beats = 32;
      env.axi[p].max_wr_out = 1 + $urandom_range(7);
      env.axi[p].max_rd_out = 1 + $urandom_range(15);
      env.axi[p].set_backpressure(40 + $urandom_range(50), 40 + $urandom_range(50),
                                  60 + $urandom_range(40));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    // PHY update requests at random points of the traffic, each held 8..40 cycles after its
    // acknowledge; the next one only after the previous has ended.
    for (int unsigned i = 0; i < n_phy; i++) begin
      int unsigned k;
      env.wait_core(600 + $urandom_range(1800));
      env.mlog.phy_req_q.push_back(((i % 4) << 16) | (8 + $urandom_range(32)));
      k = 0;
      while (env.mlog.n_phy_ack <= i && k < phy_resp + 2000) begin
        env.wait_core(1);
        k++;
      end
      env.wait_core(64);
    end
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(200000);
    // Stop the windows, let one under way end, then compare the counts.
    env.fw.wr(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, 0);
    env.wait_core(int'(ctrl_max) + 200);
    t_stop = env.vif.core_cycle;
    env.mlog.on = 0;
    env.fw.rd(elb_reg_pkg::ELB_REG_UPD_CNT_OFFSET, v);
    n_ctrl_reg = (v >> elb_reg_pkg::ELB_REG_UPD_CNT_CTRLUPD_LSB) & 32'hFFFF;
    n_phy_reg  = (v >> elb_reg_pkg::ELB_REG_UPD_CNT_PHYUPD_LSB) & 32'hFFFF;
    note($sformatf(
         "%0d cycles: %0d controller-update windows (register %0d, request %0d..%0d cycles), %0d PHY updates (types %0d/%0d/%0d/%0d, %0d acknowledged, register %0d, response at most %0d cycles)",
         t_stop - t_start,
         env.mlog.n_ctrl,
         n_ctrl_reg,
         env.mlog.ctrl_len_min,
         env.mlog.ctrl_len_max,
         env.mlog.n_phy,
         env.mlog.n_phy_type[0],
         env.mlog.n_phy_type[1],
         env.mlog.n_phy_type[2],
         env.mlog.n_phy_type[3],
         env.mlog.n_phy_ack,
         n_phy_reg,
         env.mlog.phy_resp_max
         ));
    check(env.mlog.n_window_cmd == 0, $sformatf(
          "%0d cycles with a command or data enable inside an update window; first at %s",
          env.mlog.n_window_cmd,
          env.mlog.first_window_cmd
          ));
    check(env.mlog.n_phy == n_phy, $sformatf(
          "the PHY model raised %0d update requests, the test asked for %0d", env.mlog.n_phy, n_phy
          ));
    for (int t = 0; t < 4; t++)
      check(env.mlog.n_phy_type[t] != 0, $sformatf("no PHY update of type %0d was requested", t));
    check(env.mlog.n_phy_ack == env.mlog.n_phy, $sformatf(
          "%0d of %0d PHY update requests acknowledged", env.mlog.n_phy_ack, env.mlog.n_phy));
    check(env.mlog.phy_resp_max <= phy_resp, $sformatf(
          "PHY update acknowledged after %0d cycles, bound %0d", env.mlog.phy_resp_max, phy_resp));
    check(env.mlog.n_ctrl > 0, "no controller-update window");
    check(env.mlog.ctrl_len_min >= ctrl_min && env.mlog.ctrl_len_max <= ctrl_max + 1, $sformatf(
          "controller-update request held %0d..%0d cycles, bounds %0d..%0d",
          env.mlog.ctrl_len_min,
          env.mlog.ctrl_len_max,
          ctrl_min,
          ctrl_max
          ));
    // Windows restart their interval at their end and may wait for an urgent refresh or a PHY
    // update: at least one per interval plus that delay, at most one per interval.
    check(
        env.mlog.n_ctrl <= (t_stop - t_start) / ctrl_interval + 1 &&
          env.mlog.n_ctrl * (ctrl_interval + phy_resp + ctrl_max) + ctrl_interval >=
          (t_stop - t_start),
        $sformatf(
        "%0d controller-update windows in %0d cycles with an interval of %0d",
        env.mlog.n_ctrl,
        t_stop - t_start,
        ctrl_interval
        ));
    check(env.mlog.n_ctrl_drop == 0, $sformatf(
          "%0d controller-update requests fell while dfi_ctrlupd_ack was high", env.mlog.n_ctrl_drop
          ));
    check(env.mlog.ctrl_len_min >= ack_delay + ack_hold, $sformatf(
          "a controller-update request lasted %0d cycles, shorter than the acknowledge (%0d + %0d)",
          env.mlog.ctrl_len_min,
          ack_delay,
          ack_hold
          ));
    check(
        n_ctrl_reg == env.mlog.n_ctrl, $sformatf(
        "UPD_CNT counts %0d controller-update windows, the monitor %0d", n_ctrl_reg, env.mlog.n_ctrl
        ));
    check(n_phy_reg == env.mlog.n_phy_ack, $sformatf(
          "UPD_CNT counts %0d PHY updates, the monitor %0d", n_phy_reg, env.mlog.n_phy_ack));
    finish();
  endtask
endclass
