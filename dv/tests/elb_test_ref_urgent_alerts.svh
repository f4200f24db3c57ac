// elb_test_ref_urgent_alerts: the refresh at the postponement limit under CA parity errors
// (DDR4 standard: at most 8 REFs postponed; a device ignores a command with a parity error and
// every command after it until ALERT_n rises; refresh unit specification, "Refresh per rank";
// safety monitor specification, "Replay sequence", "Refresh hand-back" and "Refresh window").
// CA parity on in persistent mode (MR5 A9: the device checks again once ALERT_n rises, so errors
// fall on the sequence's own commands), open page, tREFI / 8, REF_CTRL at reset (postpone 8),
// write-drain watermarks 1 and 0 and every port writing sequential bursts on every rank without
// a break, so that a drain run is always in progress and the refreshes wait until urgent. A case
// waits until rank r is at the postponement limit (the device model's debt rising to 8, or the
// REF_STATUS deadline flag of a rank whose device runs ahead after hand-backs of REFs it did
// execute; the first, second or third time from the case's start, by the seed, as are the
// ports' burst sizes and write depths), puts a parity error
// on the next REF to r (the one at the limit) or on the PREA before it (the REF inside the alert
// window), then one per restart, each armed once the previous alert has fallen: the first on
// the next REF to r the device checks (the REF issued again for the one it ignored), every other
// one on the next MR5 write to r (a command of the sequence only). So at most two alerts hit the
// refresh at the limit of a rank, within the refresh window's bound at tREFI / 8 (urgency on the
// device's count gives every rank's urgent refresh one interval). Cases: every rank, both
// targets, 1 and 3 restarts, 6 with REPLAY_CTRL.RETRY_MAX 6. Checked: the device never owes more
// than 8 refreshes (model rule refresh_interval and the test's watch of its debt, with the nCK);
// no REF_DEADLINE; per case an alert for every error, REPLAY_STATUS.ACTIVE after the first, and
// once ACTIVE has fallen STOPPED 0, ATTEMPTS 1 to the alerts, LAST_LEN at least 1, CA_PAR_CE
// without CA_PAR_UE, fault_ce high and low after the clear; the sequences by FAULT_CNT[CA_PAR_CE]:
// one, or with an error aimed at the REF that was not issued again before the first MR5 write
// (the refresh window of that sequence) one or two (the REF issued after the resume starts a
// sequence of its own); the REF ignored at the first alert issued again in the refresh window in
// at least one case; every burst against the reference model (regions filled first, read back
// last).
class elb_test_ref_urgent_alerts extends elb_test_ref_alert_base;
  int unsigned n_deep;  // device debt above 8 seen by the watch
  int unsigned n_aimed_before;  // cases with the REF inside the errant PREA's alert window
  int unsigned n_before;
  int unsigned n_in_window;  // cases with the ignored REF issued again before the first MR5 write
  string case_name;
  // REF_STATUS poller of wait_limit (shared with its thread)
  bit lim_flag;
  bit lim_stop;
  bit lim_polling;

  function new(elb_tb_env e);
    super.new(e, "ref_urgent_alerts");
    n_deep = 0;
    n_aimed_before = 0;
    n_before = 0;
    n_in_window = 0;
    case_name = "traffic start";
    lim_flag = 0;
    lim_stop = 0;
    lim_polling = 0;
  endfunction

  // Device debt of every rank, every core cycle: more than 8 refreshes owed breaks the DDR4
  // rule (reported once per debt level, with the case running then).
  task watch_debt();
    int top[2];
    top[0] = 8;
    top[1] = 8;
    forever begin
      env.wait_core(1);
      for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
        if (env.ref_debt[r] > top[r]) begin
          top[r] = env.ref_debt[r];
          n_deep++;
          env.error($sformatf(
                    "%s: rank %0d: the device owes %0d refreshes at core cycle %0d (nCK %0d): %s",
                    case_name,
                    r,
                    env.ref_debt[r],
                    env.vif.core_cycle,
                    env.vif.core_cycle * env.cfg.hw.dfi_ratio,
                    "more than 8 postponed"
                    ));
        end else if (env.ref_debt[r] <= 8) top[r] = 8;
      end
    end
  endtask

  // First ALERT_n rise at or after cycle t (T_INF: none yet).
  function longint unsigned rise_after(longint unsigned t);
    foreach (env.alert_rise_q[i]) if (env.alert_rise_q[i] >= t) return env.alert_rise_q[i];
    return T_INF;
  endfunction

  // First logged command of kind k to rank r at or after cycle t (index, -1: none).
  function int find_cmd(int unsigned k, int unsigned r, longint unsigned t);
    foreach (env.mlog.ev[i])
    if (env.mlog.ev[i].kind == k && env.mlog.ev[i].rank == r && env.mlog.ev[i].cycle >= t) return i;
    return -1;
  endfunction

  // Waits until rank r is at the postponement limit; ok = 0 when it is not within max_cycles.
  // The limit is the refresh unit's device count at P (refresh unit specification, "Refresh per
  // rank"): the device model's debt rising to 8, or, on a rank whose device is ahead of that
  // count, the REF_STATUS deadline flag of the rank (read back to back meanwhile). A device runs
  // ahead by each REF handed back that it executed (safety monitor specification, "Refresh
  // hand-back"): a REF of another rank within an alert's window, ALERT_n being shared; the
  // urgent refreshes of every rank come due at the same device expiry, so that a later rank's
  // REF follows the errant REF of an earlier rank's case within that window.
  task wait_limit(int unsigned r, int unsigned max_cycles, output bit ok);
    int unsigned k;
    int prev;
    k = 0;
    prev = env.ref_debt[r];
    ok = 0;
    lim_flag = 0;
    lim_stop = 0;
    lim_polling = 1;
    fork
      poll_deadline(r);
    join_none
    while (k < max_cycles && !ok) begin
      env.wait_core(1);
      k++;
      if ((prev < 8 && env.ref_debt[r] >= 8) || lim_flag) ok = 1;
      prev = env.ref_debt[r];
    end
    lim_stop = 1;
    k = 0;
    while (lim_polling && k < 1000) begin
      env.wait_core(1);
      k++;
    end
    if (lim_polling) env.error("REF_STATUS poller did not stop within 1000 cycles");
  endtask

  // Reads REF_STATUS back to back until lim_stop; lim_flag once the deadline flag of rank r was
  // set in a read.
  task poll_deadline(int unsigned r);
    bit [31:0] v;
    while (!lim_stop) begin
      rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, v);
      if (v[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+r]) lim_flag = 1;
    end
    lim_polling = 0;
  endtask

  // One case: rank r, the first error on the REF at the limit (on_prea = 0) or on the PREA
  // before it (on_prea = 1), then one error per restart: the first on the REF issued again, the
  // others on the sequence's MR5 write to the rank.
  task run_case(int unsigned r, bit on_prea, int unsigned restarts);
    bit ok;
    bit in_window;
    bit ref_hit;
    bit [31:0] st;
    bit [31:0] rs;
    bit [31:0] fs;
    int unsigned cnt0;
    int unsigned cnt;
    int unsigned n_alert0;
    int unsigned n_ce0;
    int unsigned n_alerts;
    int unsigned n_seq;
    int unsigned retry_max;
    int unsigned skip;
    longint unsigned t_arm;
    longint unsigned t_rise;
    int ie;
    int iref;
    int imrs;
    string target;
    string kind;
    target = on_prea ? "PREA" : "REF";
    case_name = $sformatf(
        "case rank %0d, error on the %s%s, %0d restarts",
        r,
        target,
        str_if(
            on_prea, " before the REF at the limit", " at the limit"
        ),
        restarts
    );
    retry_max = (restarts > 3) ? restarts : 3;
    wr_reg(REG_REPLAY_CTRL, (retry_max << 4) | 32'h1);
    fault_count(elb_pkg::ELB_FLT_CA_PAR_CE, cnt0);
    // The REF at the limit of the first, second or third interval from here (seeded).
    skip = $urandom_range(2);
    for (int unsigned k = 0; k <= skip; k++) begin
      wait_limit(r, 16 * env.perf.refi_cycles(), ok);
      if (!ok) break;
    end
    if (!ok) begin
      env.error($sformatf(
                "%s: the rank not at the postponement limit within 16 tREFI: no REF at the limit",
                case_name
                ));
      return;
    end
    n_alert0 = env.alert_fall_q.size();
    n_ce0 = env.fault_ce_rise_q.size();
    t_arm = env.vif.core_cycle;
    env.inject_parity_rank(target, 1, r, 1);
    rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, rs);
    wait_grow(env.alert_fall_q, n_alert0, 2 * env.perf.refi_cycles(), ok);
    if (!ok) begin
      env.error($sformatf(
                "%s: no alert for the error armed on the next %s of the rank", case_name, target));
      env.inject_parity_clear();
      return;
    end
    ie   = find_cmd(on_prea ? elb_dfi_ev::EV_PREA : elb_dfi_ev::EV_REF, r, t_arm);
    iref = find_cmd(elb_dfi_ev::EV_REF, r, t_arm);
    // The REF after an errant PREA can wait for the sequence (no refresh window while the
    // rank's count is below the limit): only the errant command must be logged by now.
    if (ie < 0) begin
      env.error($sformatf("%s: the errant %s is not in the log", case_name, target));
    end else begin
      note($sformatf(
           "%s: armed at cycle %0d (REF_STATUS %08h: deadline %0b, owed %0d), %s %s at %0d, %s%s",
           case_name,
           t_arm,
           rs,
           rs[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+r],
           owed_of(
               rs, r
           ),
           "errant",
           target,
           env.mlog.ev[ie].cycle,
           "REF of the rank ",
           (iref < 0) ? "not yet issued" : $sformatf(
               "at %0d", env.mlog.ev[iref].cycle
           )
           ));
    end
    // The restarts, each armed once the previous alert has fallen; in persistent mode the device
    // checks again once ALERT_n rises. The first goes on the re-issued REF: urgency is taken on
    // the device's count (refresh unit specification, "Interval start and stagger"), so the
    // refresh at the limit of every rank has a whole interval for two alerts on it ("Refresh
    // window", bound k * (W + 1 + B)).
    ref_hit = restarts >= 1;
    for (int unsigned i = 1; i <= restarts; i++) begin
      kind = (i == 1 && ref_hit) ? "REF" : "MRS";
      env.inject_parity_rank(kind, 1, r, 1);
      if (i == 1) begin
        rd_reg(REG_REPLAY_STATUS, st);
        check(st[0], $sformatf("%s: REPLAY_STATUS %08h: ACTIVE low after the alert", case_name, st
              ));
      end
      wait_grow(env.alert_fall_q, n_alert0 + i, 4000, ok);
      if (!ok) begin
        env.error($sformatf(
                  "%s: restart %0d: no alert for the error armed on the rank's next checked %s",
                  case_name,
                  i,
                  kind
                  ));
        env.inject_parity_clear();
        break;
      end
    end
    n_alerts = env.alert_fall_q.size() - n_alert0;
    check(n_alerts == restarts + 1, $sformatf(
          "%s: %0d alerts, expected %0d", case_name, n_alerts, restarts + 1));
    // The last alert's sequence is running (ACTIVE from the cycle after the alert): status and
    // faults are read once ACTIVE has fallen (the resume).
    env.wait_core(4);
    wait_replay_done(4000, ok, st);
    if (!ok) begin
      env.error($sformatf(
                "%s: REPLAY_STATUS %08h: ACTIVE still high after %0d alerts: the sequence did %s",
                case_name,
                st,
                n_alerts,
                "not end"
                ));
      return;
    end
    env.wait_core(8);
    // The REF ignored at the first alert, issued again in the refresh window of that sequence
    // (before its first MR5 write to the rank, which follows the hold and ALERT_n's rise).
    t_rise = rise_after(env.alert_fall_q[n_alert0]);
    iref = find_cmd(elb_dfi_ev::EV_REF, r, t_rise);
    imrs = find_cmd(elb_dfi_ev::EV_MRS, r, t_rise);
    in_window = t_rise != T_INF && iref >= 0 && imrs >= 0 &&
        env.mlog.ev[iref].cycle < env.mlog.ev[imrs].cycle;
    if (in_window) n_in_window++;
    // The REF ignored at the limit: the device's debt never above 8 (watch_debt, model rule).
    if (on_prea) begin
      iref = find_cmd(elb_dfi_ev::EV_REF, r, t_arm);
      n_before++;
      if (iref >= 0 && env.mlog.ev[iref].cycle < rise_after(env.alert_fall_q[n_alert0]))
        n_aimed_before++;
      else note($sformatf("%s: the REF did not follow inside the alert window", case_name));
    end
    check(!st[1] && st[7:4] >= 1 && st[7:4] <= n_alerts && st[15:8] >= 1, $sformatf(
          "%s: REPLAY_STATUS %08h after the sequence: STOPPED %0b, ATTEMPTS %0d (%s %0d), %s %0d",
          case_name,
          st,
          st[1],
          st[7:4],
          "alerts",
          n_alerts,
          "LAST_LEN",
          st[15:8]
          ));
    check(env.fault_ce_rise_q.size() == n_ce0 + 1 && env.vif.fault_ce, $sformatf(
          "%s: fault_ce rose %0d times in the case and is %0b after the sequence",
          case_name,
          env.fault_ce_rise_q.size() - n_ce0,
          env.vif.fault_ce
          ));
    fault_status(fs);
    check(
        fs[elb_pkg::ELB_FLT_CA_PAR_CE] && !fs[elb_pkg::ELB_FLT_CA_PAR_UE] &&
              !fs[elb_pkg::ELB_FLT_REF_DEADLINE],
        $sformatf(
        "%s: FAULT_STATUS %08h: CA_PAR_CE %0b, CA_PAR_UE %0b, REF_DEADLINE %0b",
        case_name,
        fs,
        fs[elb_pkg::ELB_FLT_CA_PAR_CE],
        fs[elb_pkg::ELB_FLT_CA_PAR_UE],
        fs[elb_pkg::ELB_FLT_REF_DEADLINE]
        ));
    // Sequences: an error on an MR5 write falls inside a sequence; the one on the REF falls
    // inside the first sequence when its REF issued in the refresh window, otherwise on the REF
    // issued after the resume, a sequence of its own.
    fault_count(elb_pkg::ELB_FLT_CA_PAR_CE, cnt);
    n_seq = cnt - cnt0;
    check(n_seq >= 1 && n_seq <= ((ref_hit && !in_window) ? 2 : 1), $sformatf(
          "%s: FAULT_CNT[CA_PAR_CE] %0d, was %0d: %0d sequences for %0d alerts (%s %0s)",
          case_name,
          cnt,
          cnt0,
          n_seq,
          n_alerts,
          "the ignored REF issued again",
          str_if(
              in_window, "before the first MR5 write", "after the first sequence's MR5 write"
          )
          ));
    note($sformatf(
         "%s: %0d alerts, %0d sequences, ATTEMPTS %0d, LAST_LEN %0d, %s %0s",
         case_name,
         n_alerts,
         n_seq,
         st[7:4],
         st[15:8],
         "REF issued again",
         str_if(
             in_window, "in the refresh window", "not before the first MR5 write"
         )
         ));
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
    env.wait_core(8);
    check(!env.vif.fault_ce, $sformatf("%s: fault_ce high after CA_PAR_CE was cleared", case_name));
    if (retry_max != 3) wr_reg(REG_REPLAY_CTRL, (32'd3 << 4) | 32'h1);
  endtask

  virtual task run();
    elb_traffic_raster g[DV_MAX_PORTS];
    int unsigned np;
    int unsigned nr;
    int unsigned span;
    int unsigned line;
    int unsigned n;
    int unsigned gb;
    bit [31:0] st;
    np = env.cfg.num_ports;
    nr = env.cfg.hw.num_ranks;
    gb = env.cfg.gran_bytes;
    env.cfg.tm.refi = env.cfg.tm.refi / 8;
    env.cfg.page_policy = 0;
    env.cfg.wr_hi_wm = 1;
    env.cfg.wr_lo_wm = 0;
    parity_on();
    env.cfg.ca_par_persist = 1;
    note($sformatf(
         "tREFI %0d nCK (%0d core cycles), REF_CTRL postpone %0d, write drain %0d/%0d, %s",
         env.cfg.tm.refi,
         env.perf.refi_cycles(),
         env.cfg.ref_postpone,
         env.cfg.wr_hi_wm,
         env.cfg.wr_lo_wm,
         "MR5 A9 (persistent parity mode)"
         ));
    bring_up();
    enable_fault_irq(
        16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE) |
                         (1 << elb_pkg::ELB_FLT_REF_DEADLINE)));
    // The maintenance log takes the MR5 writes too (the re-issued REF before the first one).
    env.mlog.kinds |= 32'(1) << elb_dfi_ev::EV_MRS;
    env.mlog.on = 1;
    fork
      watch_debt();
    join_none
    line = 32 * gb;
    span = 16 * line;
    for (int unsigned p = 0; p < np; p++) env.fill(p, region(p), span);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "wr_stream", 1'b1, region(p), line, 16, line);
      g[p].burst_bytes = (2 << $urandom_range(2)) * gb;
      env.axi[p].max_wr_out = 4 + $urandom_range(4);
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    for (int unsigned r = 0; r < nr; r++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        run_case(r, b[0], 1);
        run_case(r, b[0], 3);
      end
      run_case(r, 1'b0, 6);
    end
    case_name = "read-back";
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    env.wait_core(20);
    finish();
    // Every region was filled before the streams; read it back.
    for (int unsigned p = 0; p < np; p++)
      for (int unsigned a = 0; a < span; a += 8 * gb)
        env.axi[p].push(burst(p, 0, region(p) + 64'(a), 8 * gb));
    finish();
    note($sformatf(
         "%0d cases with the error on the PREA, %0d of them with the REF %s",
         n_before,
         n_aimed_before,
         "inside its alert window"
         ));
    check(n_before == 0 || n_aimed_before != 0,
          "no case had the REF inside the alert window of the errant PREA before it");
    note($sformatf(
         "%0d cases with the ignored REF issued again in the refresh window before the %s",
         n_in_window,
         "first MR5 write"
         ));
    check(n_in_window != 0, {
          "no case had the REF that the device ignored issued again in the refresh window ",
          "before the sequence's first MR5 write"
          });
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE], $sformatf(
          "FAULT_STATUS %08h: REF_DEADLINE reported under CA parity alerts", st));
    fault_count(elb_pkg::ELB_FLT_REF_DEADLINE, n);
    check(n == 0, $sformatf("FAULT_CNT[REF_DEADLINE] = %0d", n));
    check(env.fault_ue_rise_q.size() == 0, $sformatf(
          "fault_ue rose %0d times", env.fault_ue_rise_q.size()));
    check(n_deep == 0, $sformatf("the device owed more than 8 refreshes %0d times", n_deep));
  endtask
endclass
