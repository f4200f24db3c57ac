// elb_test_ref_deadline_restarts: the urgent refresh under CA parity errors with up to
// REPLAY_CTRL.RETRY_MAX restarts per sequence (DDR4 standard: at most 8 REF commands postponed;
// refresh unit specification, "Refresh per rank" and "Interval start and stagger"; safety
// monitor specification, "Refresh hand-back", "Refresh window", "Replay sequence" and "Replay
// duration"). A REF that meets a parity error is ignored by its device, handed back and issued
// again by the refresh unit; the urgent refresh must still reach the device before its ninth
// postponed refresh is due, whatever REF of another rank or ZQCS lies in the same alert window,
// and the controller, being the cause, may report no REF_DEADLINE. Setup and error loop of
// elb_test_ref_alert_base (CA parity on at the speed bin's lowest PL in MR5 and T_PL, open page,
// tREFI / 8, ZQCS_INTERVAL 900, REF_CTRL, REPLAY_CTRL and ALERT_WINDOW at reset, random reads
// and writes of every port on both ranks, an error 150 to 400 cycles after ALERT_n rose), with
// the device model's ALERT_n width drawn per error from 30 to 100 nCK and up to four alerts
// (three restarts) per sequence. In each gap REF_STATUS is read back to back; while a rank is
// at the postponement limit (deadline flag) or one interval short of it (P - 1 owed: the rank's
// count lags its device's by the stagger), the error is aimed, in turn:
// - at the rank's next REF the device checks (the REF at the limit; when both ranks are urgent
//   the other rank's REF follows it inside the alert window, executed and handed back), armed
//   at the gap's end;
// - at the REF, or the ZQCS, of the other rank that follows a REF of either rank within the
//   alert window W: armed at the first REF of either rank from 150 - W to 400 - W cycles after
//   the gap's start (so that the error stays in the loop's 150 to 400 cycles), dropped when no
//   such command comes within W of that REF.
// Otherwise, or when an aim finds no target, the error goes on the rotating command kind.
// Checked: no refresh rule of the device model flags (at most 8 postponed per rank; the
// controller's periodic schedule, see watch_backs), no REF_DEADLINE (FAULT_STATUS, FAULT_CNT),
// no CA_PAR_UE, fault_ue never rises after the reset, at least half of the errors gave an alert,
// CA_PAR_CE counted, every beat against the reference model; and, when the loop ran to its end,
// an aimed error of each kind gave an alert (the aims reached their targets).
class elb_test_ref_deadline_restarts extends elb_test_ref_alert_base;
  localparam int unsigned PW_MIN = 30;  // ALERT_n width drawn per error, nCK
  localparam int unsigned PW_MAX = 100;
  localparam int unsigned GAP_MIN = 150;  // the error loop's gap after ALERT_n rose, cycles
  localparam int unsigned GAP_MAX = 400;

  bit [1:0] lim;  // ranks at or one interval short of the limit in the last REF_STATUS read
  longint unsigned t_gap0;  // start of the current gap
  int unsigned n_aim;  // aimed errors chosen (rotation of the three aims)
  int unsigned n_aim_lim;  // armed on the REF of a rank at the limit
  int unsigned n_aim_lim_ok;  // ... that gave an alert
  int unsigned n_aim_fol;  // armed on a command following another rank's REF
  int unsigned n_aim_fol_took;  // ... that fell within the alert window
  int unsigned n_aim_fol_ok;  // ... and gave an alert
  int unsigned aim_last;  // 0: the error now armed is not aimed, 1: at the limit, 2: follower
  int unsigned rd_cyc;  // core cycles of one REF_STATUS read (measured)
  int unsigned n_back[2];  // REFs of each rank inside an alert's hand-back window
  bit backs_stop;
  bit periodic_off;  // rule refresh_periodic turned off (a rank at P + I - 1 hand-backs)

  function new(elb_tb_env e);
    super.new(e, "ref_deadline_restarts");
    n_inject = 120;
    max_seq_alerts = 4;
    clear_lost = 1;
    lim = 0;
    t_gap0 = 0;
    n_aim = 0;
    n_aim_lim = 0;
    n_aim_lim_ok = 0;
    n_aim_fol = 0;
    n_aim_fol_took = 0;
    n_aim_fol_ok = 0;
    aim_last = 0;
    rd_cyc = 0;
    n_back[0] = 0;
    n_back[1] = 0;
    backs_stop = 0;
    periodic_off = 0;
  endfunction

  function longint unsigned now();
    return env.vif.core_cycle;
  endfunction

  // A REF at cycle t is kept, and handed back to the refresh unit, when the qualified alert is
  // high at some cycle of [t, t + W + 2] (safety monitor specification, "Refresh hand-back");
  // the qualified alert follows ALERT_n on the DFI (low from a fall up to the rise) by the
  // input register. Taken with two cycles of margin on each side.
  function bit ref_kept(longint unsigned t);
    for (int i = env.alert_fall_q.size() - 1; i >= 0; i--) begin
      longint unsigned f;
      longint unsigned e;
      f = env.alert_fall_q[i];
      if (f + 4096 < t) break;
      if (f > t + alert_window + 3) continue;
      e = T_INF;
      foreach (env.alert_rise_q[j]) begin
        if (env.alert_rise_q[j] > f) begin
          e = env.alert_rise_q[j];
          break;
        end
      end
      if (e >= t || t - e <= 2) return 1;
    end
    return 0;
  endfunction

  // Counts the REFs of each rank kept by an alert (n_back), the refresh unit's uncertain count
  // u, which only a hold clears (none in this test). The refresh unit keeps a rank within the
  // pull-in limit for up to P + I - 1 hand-backs ("Refresh per rank"); past that the limit no
  // longer holds, so once a rank has P + I - 1 by this count (the controller may hand a REF
  // back once more than the rule: "handed back once too often, never missed") the device
  // model's rule on the controller's periodic schedule (refresh_periodic: at most 8 pulled in)
  // is turned off for the rest of the run. The DDR4 rule of at most 8 postponed
  // (refresh_interval) stays on.
  task watch_backs();
    int unsigned i;
    int unsigned lim_u;
    i = 0;
    lim_u = env.cfg.ref_postpone + env.cfg.ref_pullin - 1;
    while (!backs_stop) begin
      env.wait_core(1);
      while (i < env.mlog.ev.size() && env.mlog.ev[i].cycle + alert_window + 4 <= now()) begin
        if (env.mlog.ev[i].kind == elb_dfi_ev::EV_REF && env.mlog.ev[i].rank < 2 && ref_kept(
                env.mlog.ev[i].cycle
            ))
          n_back[env.mlog.ev[i].rank]++;
        i++;
      end
      if (!periodic_off && (n_back[0] >= lim_u || n_back[1] >= lim_u)) begin
        periodic_off = 1;
        env.set_check("refresh_periodic", 0);
        note($sformatf(
             "cycle %0d: %0d / %0d REFs handed back, %s %0d: rule refresh_periodic off",
             now(),
             n_back[0],
             n_back[1],
             "P + I - 1 =",
             lim_u
             ));
      end
    end
  endtask

  // Ranks at the postponement limit (deadline flag) or with P - 1 owed in REF_STATUS rs.
  function bit [1:0] limit_ranks(bit [31:0] rs);
    bit [1:0] m;
    m = 0;
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks && r < 2; r++)
    m[r] = rs[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+r] ||
        (owed_of(rs, r) >= int'(env.cfg.ref_postpone) - 1);
    return m;
  endfunction

  // The gap: REF_STATUS read back to back, lim from the last read. A follower aim ends it as
  // soon as a rank is at the limit once GAP_MIN - W cycles have passed (its own wait for the
  // leading REF is the rest of the gap).
  virtual task gap_wait(int unsigned n);
    longint unsigned t_end;
    longint unsigned t0;
    bit [31:0] rs;
    t_end  = now() + n;
    t_gap0 = now();
    lim    = 0;
    while (now() + rd_cyc < t_end) begin
      t0 = now();
      rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, rs);
      lim = limit_ranks(rs);
      if (now() - t0 > rd_cyc) rd_cyc = int'(now() - t0);
      if (lim != 0 && (n_aim % 3) != 0 && now() >= t_gap0 + GAP_MIN - alert_window) return;
    end
    if (now() < t_end) env.wait_core(int'(t_end - now()));
  endtask

  // Error on the next REF of rank r that its device checks: the REF at the limit.
  task aim_limit(int unsigned r, output string kind);
    bit [31:0] rs;
    env.inject_parity_rank("REF", 1, r, 1);
    rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, rs);
    kind = $sformatf(
        "REF of rank %0d at the limit (REF_STATUS %08h at arming: deadline %02b, owed %0d / %0d)",
        r,
        rs,
        rs[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+:2],
        owed_of(
            rs, 0
        ),
        owed_of(
            rs, 1
        )
    );
    n_aim_lim++;
    aim_last = 1;
  endtask

  // Error on the next checked command of kind tk to the other rank after the first REF of
  // either rank before GAP_MAX - W cycles from the gap's start, if that command comes within
  // the alert window of the REF; kind = "" when none did (the error is dropped).
  task aim_follow(string tk, output string kind);
    int unsigned n0;
    int unsigned ni;
    int lead;
    longint unsigned t_lead;
    int unsigned r_lead;
    kind = "";
    n0   = env.mlog.ev.size();
    lead = -1;
    while (lead < 0 && now() < t_gap0 + GAP_MAX - alert_window) begin
      env.wait_core(1);
      for (int unsigned i = n0; i < env.mlog.ev.size(); i++) begin
        if (env.mlog.ev[i].kind == elb_dfi_ev::EV_REF) begin
          lead = i;
          break;
        end
      end
      n0 = env.mlog.ev.size();
    end
    if (lead < 0) return;
    t_lead = env.mlog.ev[lead].cycle;
    r_lead = env.mlog.ev[lead].rank;
    ni = env.par_inj_q.size();
    env.inject_parity_rank(tk, 1, 1 - r_lead, 1);
    n_aim_fol++;
    while (env.par_inj_q.size() == ni && now() <= t_lead + alert_window) env.wait_core(1);
    if (env.par_inj_q.size() == ni) begin
      env.inject_parity_clear();
      env.wait_core(2);
    end
    if (env.par_inj_q.size() == ni) return;
    n_aim_fol_took++;
    aim_last = 2;
    kind = $sformatf(
        "%s of rank %0d, %0d cycles after the REF of rank %0d (cycle %0d)",
        tk,
        1 - r_lead,
        int'(env.par_inj_q[ni]) - int'(t_lead),
        r_lead,
        t_lead
    );
  endtask

  virtual task inject_error(int unsigned k, output string kind);
    int unsigned r;
    aim_last = 0;
    kind = "";
    if (lim != 0 && env.cfg.hw.num_ranks >= 2) begin
      // Both ranks at the limit: the ranks in turn.
      r = (lim == 2'b11) ? ((n_aim / 3) % 2) : (lim[0] ? 0 : 1);
      case (n_aim % 3)
        0: aim_limit(r, kind);
        1: aim_follow("REF", kind);
        default: aim_follow("ZQCS", kind);
      endcase
      n_aim++;
      if (kind != "") note($sformatf("error %0d aimed: %s", k, kind));
    end
    if (kind == "") super.inject_error(k, kind);
  endtask

  virtual function void error_result(bit alerted);
    if (!alerted) return;
    if (aim_last == 1) n_aim_lim_ok++;
    if (aim_last == 2) n_aim_fol_ok++;
  endfunction

  virtual task run();
    if (env.cfg.hw.num_ranks < 2) env.error("the test needs two ranks (vision_main)");
    env.set_par_alert_pw(PW_MIN, PW_MAX);
    setup_alerts();
    note($sformatf(
         "ALERT_n width drawn per error from %0d to %0d nCK, up to %0d alerts per sequence",
         PW_MIN,
         PW_MAX,
         max_seq_alerts
         ));
    env.mlog.on = 1;
    fork
      watch_backs();
    join_none
    start_random_traffic();
    run_errors();
    backs_stop = 1;
    stop_traffic();
    end_checks();
    note($sformatf(
         "aimed errors: %0d on a REF at the limit (%0d alerts), %0d on a REF or ZQCS %s %s",
         n_aim_lim,
         n_aim_lim_ok,
         n_aim_fol,
         "following another rank's REF,",
         $sformatf(
             "%0d within its window (%0d alerts)", n_aim_fol_took, n_aim_fol_ok
         )
         ));
    note($sformatf(
         "REFs handed back: rank 0 %0d, rank 1 %0d by the rule, %0d, %0d %s; %s %s",
         n_back[0],
         n_back[1],
         env.ref_back_q[0].size(),
         env.ref_back_q[1].size(),
         "by the controller (RTL probe)",
         "refresh_periodic",
         periodic_off ? "turned off" : "on throughout"
         ));
    if (n_done < n_inject) begin
      note($sformatf("the loop stopped after %0d errors: aims not checked", n_done));
    end else begin
      check(n_aim_lim_ok != 0, "no error aimed at a REF at the postponement limit gave an alert");
      check(n_aim_fol_ok != 0, {
            "no error aimed at a REF or ZQCS following another rank's REF within the alert ",
            "window gave an alert"
            });
    end
  endtask
endclass
