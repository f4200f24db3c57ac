// elb_test_ref_limit_rank1: the margin of the refresh at the postponement limit on the staggered
// rank (refresh unit specification, "Refresh per rank", "Interval start and stagger", "Operation
// sequencer"; safety monitor specification, REF_DEADLINE, "Refresh hand-back" and "Refresh
// window"; DDR4 standard: at most 8 REFs postponed). The target is the last rank (rank 1 in
// vision_main, stagger s = tREFI / 2; the one rank of dashcam_lite, s = 0): its own intervals
// end s cycles after the device's, while urgency, the deadline flag and REF_DEADLINE are taken
// on the device's count d, whose expiries lie tREFI apart from the cycle after the grant of the
// last ZQCL of init. tREFI / 8 (1560 nCK in vision_main, 780 in dashcam_lite), REF_CTRL
// postpone 8 and pull-in 0, open page, CA parity on, write-drain watermarks 1 and 0 and every
// port writing sequential bursts to the target rank without a break, so that a drain run is
// always in progress and the rank's refreshes wait until urgent: the device owes 8 at every
// device expiry. Each case starts 40 cycles (A: 80) before a device expiry t_e at which the
// device model owes the target rank 7 refreshes (so d reaches P = 8 at t_e). A: a PHY update
// requested then (it goes before an urgent refresh) keeps the REF back; REF_STATUS read back to
// back: the rank's deadline flag clear in every read that ended before t_e - 4, set in every
// read that started at t_e + 4 or later and ended before the update's end; the urgent REF after
// the update reaches the rank before the next device expiry (one interval of margin). B: with no
// update the urgent REF reaches the rank within the sequencer's bound of t_e (the other rank's
// urgent operation first, then the rank's: STOP, the wait for commands before it, PREA, tRP,
// REF, each grant 2 cycles, and the 2 cycles to the pins), not a stagger later. C: a CA parity
// error on that REF at the limit: an alert, the REF handed back and issued again less than one
// interval after t_e, the sequence ends with CA_PAR_CE. A case whose rank took a REF between its
// start and t_e (a normal refresh the drain let through) is run again at a later expiry.
// Throughout: the device model's refresh debt of every rank never above 8 (a watch every core
// cycle and the model's refresh_interval rule), no REF_DEADLINE (FAULT_STATUS, FAULT_CNT), no
// uncorrectable fault; every region read back against the reference model at the end.
class elb_test_ref_limit_rank1 extends elb_test_safety_base;
  localparam int unsigned SLACK = 4;  // expiry cycle uncertainty (grant to DFI, init edge)
  localparam int unsigned LEAD = 40;  // cases B and C start this many cycles before the expiry
  localparam int unsigned LEAD_A = 80;  // case A: two REF_STATUS reads before the expiry
  localparam int unsigned P = 8;  // REF_CTRL.POSTPONE of the test
  localparam int unsigned TRIES = 6;  // expiries a case may try

  int unsigned rt;  // target rank
  int unsigned nr;
  longint unsigned t_zq;  // DFI cycle of the last ZQCL of init
  longint unsigned refi;  // csr.tm.refi: tREFI rounded down to core cycles
  int unsigned n_deep;  // debt above P seen by the watch
  int unsigned rd_cyc;  // core cycles of one REF_STATUS read over APB (measured)
  string case_name;

  function new(elb_tb_env e);
    super.new(e, "ref_limit_rank1");
    n_deep = 0;
    case_name = "traffic start";
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  function longint unsigned now();
    return env.vif.core_cycle;
  endfunction

  // Region of port p: p MB (other rows), on the target rank.
  function bit [63:0] region(int unsigned p);
    bit [63:0] a;
    a = 64'(p) << 20;
    if (nr > 1 && env.cfg.map_rank < 63) a[env.cfg.map_rank] = rt[0];
    return a;
  endfunction

  // First device expiry after cycle t: the counters start in the cycle after the ZQCL grant,
  // which is 2 cycles before the ZQCL on the DFI, and the device's intervals are refi long.
  function longint unsigned expiry_after(longint unsigned t);
    longint unsigned t0, k;
    t0 = t_zq - 1;
    if (t < t0) return t0 + refi;
    k = (t - t0) / refi + 1;
    return t0 + k * refi;
  endfunction

  // First REF to rank r at or after cycle t (T_INF: none yet).
  function longint unsigned ref_after(int unsigned r, longint unsigned t);
    longint unsigned ts[$];
    env.mlog.times(r, elb_dfi_ev::EV_REF, t, T_INF, ts);
    return (ts.size() != 0) ? ts[0] : T_INF;
  endfunction

  // One operation of the refresh sequencer from the choice to the REF's grant: IDLE and STOP,
  // the wait for commands granted before the stop (tRAS, write recovery before the PREA), the
  // PREA's grant, tRP, the REF's grant (2 cycles per grant).
  function int unsigned op_bound();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = env.cfg.tm;
    return 2 + max2(cyc(t.ras), cyc(t.al + t.cwl + t.pl + 4 + t.wr)) + 2 + cyc(t.rp) + 2;
  endfunction

  // Device debt of every rank, every core cycle: at most P (the controller takes urgency on the
  // device's count, so an urgent refresh has one interval before a ninth would be due).
  task watch_debt();
    int top[2];
    top[0] = P;
    top[1] = P;
    forever begin
      env.wait_core(1);
      for (int unsigned r = 0; r < nr; r++) begin
        if (env.ref_debt[r] > top[r]) begin
          top[r] = env.ref_debt[r];
          n_deep++;
          env.error($sformatf(
                    "%s: rank %0d: the device owes %0d refreshes at core cycle %0d: %s",
                    case_name,
                    r,
                    env.ref_debt[r],
                    now(),
                    "more than 8 postponed"
                    ));
        end else if (env.ref_debt[r] <= int'(P)) top[r] = P;
      end
    end
  endtask

  // Waits until lead cycles before a device expiry at which the device model owes the target
  // rank P - 1 refreshes; t_e is that expiry; ok = 0 after max_cycles.
  task wait_case(int unsigned lead, int unsigned max_cycles, output longint unsigned t_e,
                 output bit ok);
    ok = 0;
    for (int unsigned k = 0; k < max_cycles; k++) begin
      env.wait_core(1);
      t_e = expiry_after(now());
      if (t_e - now() == lead && env.ref_debt[rt] == int'(P) - 1) begin
        ok = 1;
        return;
      end
    end
  endtask

  // The case's expiry is at the limit when the rank took no REF in the lead cycles before it
  // (a normal refresh that the drain let through lowers the count).
  function bit at_limit(longint unsigned t_e, int unsigned lead);
    return ref_after(rt, t_e - lead) >= t_e;
  endfunction

  // A: the deadline flag rises at the device expiry.
  task case_flag(output bit done);
    longint unsigned t_e, t_s, t_f, t_ack, t_hi, t_ref;
    longint unsigned s_start[$], s_end[$];
    bit s_flag[$];
    bit [31:0] v;
    bit ok;
    int unsigned hold, n_ack0, n_lo, n_hi, n_bad_lo, n_bad_hi;
    done = 0;
    case_name = "case A (deadline flag)";
    wait_case(LEAD_A, 32 * int'(refi), t_e, ok);
    if (!ok) return;
    hold   = 4 * rd_cyc + 32;
    n_ack0 = env.phyupd_ack_q.size();
    env.mlog.phy_req_q.push_back((32'(3) << 16) | hold);
    while (now() < t_e + SLACK + 3 * rd_cyc) begin
      t_s = now();
      rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, v);
      t_f = now();
      s_start.push_back(t_s);
      s_end.push_back(t_f);
      s_flag.push_back(v[elb_reg_pkg::ELB_REG_REF_STATUS_DEADLINE_LSB+rt]);
    end
    if (!at_limit(t_e, LEAD_A)) begin
      note($sformatf("%s: rank %0d took a REF before the expiry at %0d: again", case_name, rt, t_e
           ));
      env.wait_core(int'(refi));
      return;
    end
    done  = 1;
    t_ack = (env.phyupd_ack_q.size() > n_ack0) ? env.phyupd_ack_q[n_ack0] : 0;
    check(t_ack != 0, $sformatf("%s: the PHY update was not acknowledged", case_name));
    // The request falls hold cycles after the acknowledge; no REF before.
    t_hi = t_ack + hold;
    n_lo = 0;
    n_hi = 0;
    n_bad_lo = 0;
    n_bad_hi = 0;
    foreach (s_flag[i]) begin
      if (s_end[i] + SLACK < t_e) begin
        n_lo++;
        if (s_flag[i]) n_bad_lo++;
      end else if (s_start[i] >= t_e + SLACK && s_end[i] < t_hi) begin
        n_hi++;
        if (!s_flag[i]) n_bad_hi++;
      end
    end
    note($sformatf(
         "%s: device expiry at cycle %0d, PHY update acknowledged at %0d, request held to %0d; %s",
         case_name,
         t_e,
         t_ack,
         t_hi,
         $sformatf(
             "%0d reads of REF_STATUS before the expiry, %0d after it", n_lo, n_hi
         )
         ));
    check(n_lo >= 1, $sformatf("%s: no REF_STATUS read ended before the expiry", case_name));
    check(n_hi >= 2, $sformatf(
          "%s: only %0d REF_STATUS reads between the expiry and the update's end", case_name, n_hi
          ));
    check(n_bad_lo == 0, $sformatf(
          "%s: REF_STATUS.DEADLINE of rank %0d set in %0d of %0d reads before the expiry at %0d",
          case_name,
          rt,
          n_bad_lo,
          n_lo,
          t_e
          ));
    check(n_bad_hi == 0, $sformatf(
          "%s: REF_STATUS.DEADLINE of rank %0d clear in %0d of %0d reads from %0d cycles %s %0d",
          case_name,
          rt,
          n_bad_hi,
          n_hi,
          SLACK,
          "after the device expiry at",
          t_e
          ));
    // The urgent REF after the update, before the next device expiry.
    env.wait_core(int'(t_e + refi + 8 - now()));
    t_ref = ref_after(rt, t_e);
    check(t_ref + 2 < t_e + refi, $sformatf(
          "%s: the REF at the limit of rank %0d at cycle %0d, device expiry %0d, tREFI %0d: %s",
          case_name,
          rt,
          t_ref,
          t_e,
          refi,
          "not within one interval"
          ));
    note($sformatf(
         "%s: REF at the limit of rank %0d at cycle %0d, %0d cycles after the device expiry",
         case_name,
         rt,
         t_ref,
         t_ref - t_e
         ));
  endtask

  // B: the urgent REF at the device expiry, within the sequencer's bound.
  task case_ref(output bit done);
    longint unsigned t_e, t_ref;
    int unsigned b;
    bit ok;
    done = 0;
    case_name = "case B (REF at the limit)";
    wait_case(LEAD, 32 * int'(refi), t_e, ok);
    if (!ok) return;
    // The other rank's urgent refresh may come first (lowest rank first), then this rank's.
    b = ((nr > 1) ? 2 : 1) * op_bound() + 2 + SLACK;
    env.wait_core(int'(t_e + refi / 2 + 8 - now()));
    if (!at_limit(t_e, LEAD)) begin
      note($sformatf("%s: rank %0d took a REF before the expiry at %0d: again", case_name, rt, t_e
           ));
      return;
    end
    done  = 1;
    t_ref = ref_after(rt, t_e);
    note($sformatf(
         "%s: device expiry at cycle %0d, REF of rank %0d at %0d (%0d cycles, bound %0d)",
         case_name,
         t_e,
         rt,
         t_ref,
         (t_ref == T_INF) ? -1 : int'(t_ref - t_e),
         b
         ));
    check(t_ref <= t_e + b, $sformatf(
          "%s: the urgent REF of rank %0d %s %0d cycles after the device expiry at %0d",
          case_name,
          rt,
          "not within",
          b,
          t_e
          ));
  endtask

  // C: a CA parity error on the REF at the limit; the REF issued again within the interval.
  task case_parity(output bit done);
    longint unsigned t_e, t_err, t_again;
    int unsigned n_alert0, n_ce0;
    bit [31:0] st;
    bit ok;
    done = 0;
    case_name = "case C (parity error on the REF at the limit)";
    wait_case(LEAD, 32 * int'(refi), t_e, ok);
    if (!ok) return;
    env.wait_core(LEAD - 2);
    if (!at_limit(t_e, LEAD)) begin
      note($sformatf("%s: rank %0d took a REF before the expiry at %0d: again", case_name, rt, t_e
           ));
      return;
    end
    done = 1;
    n_alert0 = env.alert_fall_q.size();
    n_ce0 = env.fault_ce_rise_q.size();
    env.inject_parity_rank("REF", 1, rt, 1);
    wait_grow(env.alert_fall_q, n_alert0, 2 * int'(refi), ok);
    if (!ok) begin
      env.error($sformatf("%s: no alert for the error armed on the next REF of the rank", case_name
                ));
      env.inject_parity_clear();
      return;
    end
    t_err = ref_after(rt, t_e - 2);
    check(t_err >= t_e && t_err != T_INF, $sformatf(
          "%s: the errant REF of rank %0d at cycle %0d, before the device expiry at %0d",
          case_name,
          rt,
          t_err,
          t_e
          ));
    env.wait_core(4);
    wait_replay_done(4000, ok, st);
    check(ok, $sformatf("%s: REPLAY_STATUS %08h: the sequence did not end", case_name, st));
    if (now() < t_e + refi + 8) env.wait_core(int'(t_e + refi + 8 - now()));
    t_again = (t_err == T_INF) ? T_INF : ref_after(rt, t_err + 1);
    note($sformatf(
         "%s: device expiry at %0d, errant REF at %0d, alert at %0d, REF issued again at %0d",
         case_name,
         t_e,
         t_err,
         env.alert_fall_q[n_alert0],
         t_again
         ));
    check(t_again != T_INF && t_again + 2 < t_e + refi, $sformatf(
          "%s: the REF of rank %0d issued again at cycle %0d: %s %0d (tREFI %0d)",
          case_name,
          rt,
          t_again,
          "not within one interval of the device expiry at",
          t_e,
          refi
          ));
    check(env.fault_ce_rise_q.size() > n_ce0, $sformatf(
          "%s: no CA_PAR_CE after the sequence", case_name));
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE] && !st[elb_pkg::ELB_FLT_CA_PAR_UE], $sformatf(
          "%s: FAULT_STATUS %08h: REF_DEADLINE %0b, CA_PAR_UE %0b",
          case_name,
          st,
          st[elb_pkg::ELB_FLT_REF_DEADLINE],
          st[elb_pkg::ELB_FLT_CA_PAR_UE]
          ));
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
    env.wait_core(8);
  endtask

  virtual task run();
    elb_traffic_raster g[DV_MAX_PORTS];
    int unsigned np;
    int unsigned span;
    int unsigned line;
    int unsigned gb;
    int unsigned n;
    bit [31:0] st;
    bit done;
    longint unsigned t0;
    np = env.cfg.num_ports;
    nr = env.cfg.hw.num_ranks;
    rt = nr - 1;
    gb = env.cfg.gran_bytes;
    env.cfg.tm.refi = env.cfg.tm.refi / 8;
    env.cfg.ref_postpone = P;
    env.cfg.ref_pullin = 0;
    env.cfg.page_policy = 0;
    env.cfg.wr_hi_wm = 1;
    env.cfg.wr_lo_wm = 0;
    parity_on();
    refi = longint'(env.cfg.tm.refi) >> $clog2(env.cfg.hw.dfi_ratio);
    note($sformatf(
         "tREFI %0d nCK (%0d core cycles), REF_CTRL postpone %0d pull-in %0d, %s %0d, stagger %0d",
         env.cfg.tm.refi,
         refi,
         env.cfg.ref_postpone,
         env.cfg.ref_pullin,
         "target rank",
         rt,
         longint'(rt) * (refi >> $clog2(
             nr
         ))
         ));
    env.mlog.on = 1;
    bring_up();
    enable_fault_irq(
        16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE) |
                         (1 << elb_pkg::ELB_FLT_REF_DEADLINE)));
    t_zq = env.mlog.last(elb_dfi_ev::EV_ZQCL);
    check(t_zq != 0, "no ZQCL of init in the DFI log");
    t0 = now();
    rd_reg(elb_reg_pkg::ELB_REG_REF_STATUS_OFFSET, st);
    rd_cyc = int'(now() - t0);
    note($sformatf(
         "last ZQCL of init at cycle %0d; a REF_STATUS read takes %0d cycles", t_zq, rd_cyc));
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
    done = 0;
    for (int unsigned k = 0; k < TRIES && !done; k++) case_flag(done);
    check(done, "case A (deadline flag): no device expiry at the limit");
    done = 0;
    for (int unsigned k = 0; k < TRIES && !done; k++) case_ref(done);
    check(done, "case B (REF at the limit): no device expiry at the limit");
    done = 0;
    for (int unsigned k = 0; k < TRIES && !done; k++) case_parity(done);
    check(done, "case C (parity error on the REF at the limit): no device expiry at the limit");
    case_name = "read-back";
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    env.wait_core(20);
    finish();
    for (int unsigned p = 0; p < np; p++)
      for (int unsigned a = 0; a < span; a += 8 * gb)
        env.axi[p].push(burst(p, 0, region(p) + 64'(a), 8 * gb));
    finish();
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_REF_DEADLINE], $sformatf(
          "FAULT_STATUS %08h: REF_DEADLINE reported", st));
    fault_count(elb_pkg::ELB_FLT_REF_DEADLINE, n);
    check(n == 0, $sformatf("FAULT_CNT[REF_DEADLINE] = %0d", n));
    check(env.fault_ue_rise_q.size() == 0, $sformatf(
          "fault_ue rose %0d times", env.fault_ue_rise_q.size()));
    check(n_deep == 0, $sformatf("the device owed more than 8 refreshes %0d times", n_deep));
  endtask
endclass
