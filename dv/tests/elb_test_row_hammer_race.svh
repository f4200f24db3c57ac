// elb_test_row_hammer_race: the races of a victim refresh (doc/units/rhm.rst, "Latency",
// "Victim refresh", "Power states, self-refresh, replay, init"), one phase each, port 0 hammering
// two rows of one bank at a low threshold (8) in victim mode, blast radius 2:
// 1. refresh due: postponement limit 1 and no idle pull-in, so that a refresh of the rank falls
//    due while victim requests run; counted: stretches in which a victim request is up while
//    ref_due of its rank is high, whichever rose first (at least one; the pending refresh holds
//    the victim ACT), with every REF in time (refresh_interval) and tRFC kept; when the hammer
//    leaves none, a trigger is aimed at the rank's next interval expiry (aim_ref_due);
// 2. read-modify-write lock: ports 0 and 1 write partial granules of the aggressor rows (locked
//    read-modify-writes: the internal read, the merge, the merged write) while port 0 hammers;
//    counted: victim ACTs of the bank between the read of a read-modify-write and its merged write
//    (at least one), with every stored code word clean and holding the model's data at the end;
// 3. ALERT_n during a victim refresh: CA parity on; when a victim request is running, the next
//    DFI command is made a parity error; counted: alerts whose ALERT_n falls while a victim
//    request is up (at least one), each followed by a successful replay (CA_PAR_CE), after which
//    the victim rows are refreshed again (the device model's guarantee check still holds).
// In every phase the device model checks the guarantee at every ACT and every timing parameter,
// the scoreboard every beat; phase_check of elb_test_rh_base runs its checks (with RHM_VIC_CNT
// allowed to exceed the device's victim activations by the victim rows an alert closed).
class elb_test_row_hammer_race extends elb_test_rh_base;
  int unsigned n_reads = 400;
  int unsigned win = 4;

  function new(elb_tb_env e);
    super.new(e, "row_hammer_race");
  endfunction

  task run_hammer(int unsigned rank, int unsigned bg, int unsigned ba, int unsigned rows[$],
                  bit partial);
    bit [63:0] base;
    base = 64'h0040_0000;
    note_rows(base, 32 * 1024);
    rt_stop = 0;
    random_traffic(partial ? 2 : 1, base, 32 * 1024);
    if (partial) begin
      fork
        begin
          for (int unsigned i = 0; i < n_reads / 4; i++) begin
            while (env.axi[1].pending() >= 2) env.wait_core(1);
            env.axi[1].push(partial_write(
                            1, row_addr(rank, bg, ba, rows[i%2], $urandom_range(3)), 8'(i % 4)));
          end
        end
      join_none
    end
    hammer(0, rank, bg, ba, rows, 4, n_reads);
    rt_stop = 1;
    finish(100000);
  endtask

  virtual task run();
    int unsigned rows[$];
    int unsigned n_ref_race, n_rmw_race, n_alert_race, n_alert;
    bit [31:0] st;
    // CA parity on from bring-up (all phases; the alerts of phase 3), at the speed bin's lowest
    // parity latency
    env.cfg.tm.pl = (env.cfg.tm.tck_ps >= 938) ? 4 : 6;
    env.reload_timing();
    env.cfg.ref_postpone = 1;
    env.cfg.ref_pullin_idle = 0;
    bring_up();
    env.fill(2 % env.cfg.num_ports, 64'h0040_0000, 32 * 1024);
    env.rh_race_log = 1;
    // ---- 1. refresh due ----
    rows = '{16'h0300, 16'h0305};
    rows_used.delete();
    rh_program(1, 0, 2, 8, win);
    phase_start();
    fill_rows(0, 0, 0, 2, rows, 4);
    env.rh_vic_ref_due = 0;
    run_hammer(0, 0, 2, rows, 0);
    aim_ref_due(0, 2);
    n_ref_race = env.rh_vic_ref_due;
    wait_window_end(0, win + 2);
    phase_check("victim refresh against a due refresh", flat(0, 0, 2));
    note($sformatf(
         "%0d times a victim request was up while a refresh of its rank was due", n_ref_race));
    check(n_ref_race > 0, "no victim request up while a refresh of its rank was due");
    // ---- 2. read-modify-write lock ----
    rows = '{16'h0350, 16'h0354};
    rows_used.delete();
    rh_program(1, 0, 2, 8, win);
    phase_start();
    fill_rows(0, 0, 1, 3, rows, 4);
    env.rmw_log_on = 1;
    env.rmw_log_reset();
    run_hammer(0, 1, 3, rows, 1);
    settle();
    env.rmw_log_on = 0;
    count_vic_in_rmw(flat(0, 1, 3), n_rmw_race);
    repeat (n_rmw_race) env.cov_rhm.race_hit(elb_cov_rhm::RACE_RMW);
    foreach (rows[i])
      for (int unsigned c = 0; c < 4; c++)
        check_stored_clean(row_addr(0, 1, 3, rows[i], c), "after the read-modify-writes");
    wait_window_end(0, win + 2);
    phase_check("victim refresh against read-modify-writes", flat(0, 1, 3));
    note($sformatf("%0d victim ACTs fell inside a read-modify-write of their bank", n_rmw_race));
    check(n_rmw_race > 0, "no victim ACT between a read-modify-write read and its merged write");
    // ---- 3. ALERT_n during a victim refresh ----
    rows = '{16'h0380, 16'h0386};
    rows_used.delete();
    rh_program(1, 0, 2, 8, win);
    phase_start();
    fill_rows(0, 0, 0, 1, rows, 4);
    n_alert = env.alert_fall_q.size();
    fork
      run_hammer(0, 0, 1, rows, 0);
      begin
        for (int unsigned i = 0; i < 3; i++) begin
          int unsigned w;
          w = 0;
          while (!env.rh_vic_busy && w < 20000) begin
            env.wait_core(1);
            w++;
          end
          if (env.rh_vic_busy) env.inject_parity_cmd("any", 1);
          env.wait_core(600);
        end
      end
    join
    settle();
    n_alert = env.alert_fall_q.size() - n_alert;
    n_alert_race = 0;
    for (int unsigned i = env.alert_fall_q.size() - n_alert; i < env.alert_fall_q.size(); i++)
      if (env.vic_busy_at(env.alert_fall_q[i])) begin
        n_alert_race++;
        env.cov_rhm.race_hit(elb_cov_rhm::RACE_ALERT);
      end
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    check(n_alert > 0 && st[elb_pkg::ELB_FLT_CA_PAR_CE] && !st[elb_pkg::ELB_FLT_CA_PAR_UE],
          $sformatf("%0d alerts, FAULT_STATUS %08h: expected CA_PAR_CE only", n_alert, st));
    env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, 32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
    wait_window_end(0, win + 2);
    vic_slack = 4 * n_alert * env.cfg.hw.num_bg * env.cfg.hw.banks_per_bg;
    phase_check("victim refresh against ALERT_n", flat(0, 0, 1));
    vic_slack = 0;
    note($sformatf("%0d of %0d alerts fell while a victim request was up", n_alert_race, n_alert));
    check(n_alert_race > 0, "no ALERT_n during a victim refresh");
    env.rh_race_log = 0;
    rh_program(0, 0, 1, 8, win);
    finish();
  endtask

  // Phase 1 aimed, when the hammer left no victim request up while a refresh was due, on rank
  // 0 (its device's intervals are its own, refresh unit specification, "Interval start and
  // stagger"): two fresh rows of the bank are written (their data for the reads below), a window
  // end clears their counts and is an interval expiry plus one cycle (doc/units/rhm.rst,
  // "Window"), so the next expiry comes one interval later; with postponement 1 the refresh is
  // urgent, and due, from that expiry ("Refresh per rank"). The two rows get 7 ACTs each (reads of
  // the two in turn, each a row conflict), then one more read of the first, pushed AIM cycles
  // before the expiry, is its eighth ACT: the trigger's victim request (4 pairs, blast radius 2)
  // is up when the refresh falls due, and the pending refresh holds its victim ACT
  // (doc/units/rhm.rst, "Latency"). AIM 60 to 120 in turn, up to 4 tries, fresh rows each.
  task aim_ref_due(int unsigned bg, int unsigned ba);
    longint unsigned refi;
    refi = longint'(env.perf.refi_cycles());
    for (int unsigned k = 0; k < 4 && env.rh_vic_ref_due == 0; k++) begin
      longint unsigned t_exp, tgt;
      int unsigned aim;
      int unsigned rw  [$];
      rw  = '{16'h0310 + 16'(16 * k), 16'h0315 + 16'(16 * k)};
      aim = 60 + 20 * k;
      fill_rows(0, 0, bg, ba, rw, 2);
      wait_window_end(0, win + 2);
      t_exp = env.rh_win_q[0][env.rh_win_q[0].size()-1] - 1 + refi;
      // The 7 ACTs of each row, well inside the interval.
      env.wait_core(int'(refi / 8));
      for (int unsigned i = 0; i < 14; i++) begin
        env.axi[0].push(burst(
                        0, 0, row_addr(0, bg, ba, rw[i%2], i % 2), env.cfg.gran_bytes, 8'(i % 2)));
        while (env.axi[0].pending() != 0) env.wait_core(1);
      end
      tgt = t_exp - longint'(aim);
      note($sformatf(
           "phase 1 aimed, try %0d: expiry expected at %0d, eighth ACT pushed at %0d", k, t_exp, tgt
           ));
      if (env.vif.core_cycle >= tgt) begin
        env.error($sformatf("phase 1 aimed: the 7 ACTs of each row ended after cycle %0d", tgt));
        continue;
      end
      env.wait_core(int'(tgt - env.vif.core_cycle));
      env.axi[0].push(burst(0, 0, row_addr(0, bg, ba, rw[0], 1), env.cfg.gran_bytes, 8'(0)));
      while (env.axi[0].pending() != 0) env.wait_core(1);
      env.wait_core(400);
    end
  endtask

  // Victim ACTs of flat bank hb (device log) between a read column command of a granule of that
  // bank and the next write column command of the same granule (its merged write).
  task count_vic_in_rmw(int unsigned hb, output int unsigned n);
    int res[7];
    longint unsigned keys[$];
    longint kt[$], kl[$];
    int lw[$];
    longint unsigned vt[$];
    int unsigned r;
    r = hb / bpr;
    env.hammer_get(r, res, keys, kt, kl, lw);
    for (int unsigned i = e0[r]; i < keys.size(); i++)
      if (int'(keys[i] >> 32) == int'(hb % bpr)) vt.push_back(kt[i] / env.cfg.hw.dfi_ratio);
    n = 0;
    foreach (env.col_key[i]) begin
      longint key;
      longint unsigned t_rd, t_wr;
      key = env.col_key[i];
      if (env.col_write[i]) continue;
      if (flat(int'(key >> 40), int'((key >> 36) & 15), int'((key >> 32) & 15)) != hb) continue;
      t_rd = env.col_cycle[i];
      t_wr = 0;
      for (int j = i + 1; j < env.col_key.size(); j++) begin
        if (env.col_write[j] && env.col_key[j] == key) begin
          t_wr = env.col_cycle[j];
          break;
        end
      end
      if (t_wr == 0) continue;
      foreach (vt[v]) if (vt[v] > t_rd && vt[v] < t_wr) n++;
    end
  endtask
endclass
