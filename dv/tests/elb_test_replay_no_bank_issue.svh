// elb_test_replay_no_bank_issue: no bank-machine command while the alert sequence drives the
// command mux (safety monitor specification, "Replay sequence" and "Contracts with other units":
// the replayed commands bypass the command scheduler, a_no_issue_in_replay). CA parity on,
// tREFI a quarter of the speed bin's and ZQCS_INTERVAL 900 cycles so that refresh commands come
// often; every port runs random row-missing traffic over its own 1 MB region (16 chunks of 4 KB
// spread over banks, rows and both ranks); device parity errors on ACT, PRE, PREA, REF, ZQCS, RD
// and WR in turn, one 300 to 600 cycles after the previous sequence ended; a round with the
// open page policy and one with the adaptive one. From the DFI command log (this test's own
// monitor, independent of the design), between the sequence's PREA (the last PREA after ALERT_n
// rose before the sequence's MR5 write) and the resume (CA_PAR_CE, FAULT_OUT_LAT cycles before
// fault_ce): no PRE, RD or WR (the sequence issues none of them), and every ACT followed by a
// column command with auto-precharge to its bank before the next ACT (a replay step); PREA, MRS,
// REF and ZQ are the sequence's or a foreign maintenance command the specification allows. The
// design's assertion a_no_issue_in_replay and the device model check the same run; every beat
// is checked against the reference model.
class elb_test_replay_no_bank_issue extends elb_test_safety_base;
  int unsigned n_chunks = 16;
  int unsigned n_windows;  // sequences whose DFI window was checked
  int unsigned n_win_cmds;  // commands of the checked windows

  function new(elb_tb_env e, string n = "replay_no_bank_issue");
    super.new(e, n);
  endfunction

  // Command kind k of the rotation ACT, PRE, PREA, REF, ZQCS, RD, WR (as the device model
  // names them).
  static function string kind_name(int unsigned k);
    case (k % 7)
      0: return "ACT";
      1: return "PRE";
      2: return "PREA";
      3: return "REF";
      4: return "ZQCS";
      5: return "RD";
      default: return "WR";
    endcase
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Chunk c (4 KB) of port p's 1 MB region at p MB: chunks 64 KB apart, so that they differ in
  // bank, rank and row bits.
  function bit [63:0] chunk(int unsigned p, int unsigned c);
    return (64'(p) << 20) + 64'(c) * 64'h1_0000;
  endfunction

  // Port p: random bursts over its chunks, rd_pct reads, until feed_stop[p].
  task feed_chunks(int unsigned p, int unsigned rd_pct);
    elb_traffic_random g[$];
    for (int unsigned c = 0; c < n_chunks; c++) begin
      elb_traffic_random t;
      t = new(env.cfg, p, "rowmiss", chunk(p, c), 4096);
      t.rd_pct = rd_pct;
      t.max_beats = 16;
      g.push_back(t);
    end
    env.feed_stop[p] = 0;
    while (!env.feed_stop[p]) begin
      while (env.axi[p].pending() < 4) env.axi[p].push(g[$urandom_range(n_chunks-1)].next());
      env.wait_core(1);
    end
  endtask

  task start_traffic(int unsigned rd_pct);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      env.axi[p].max_wr_out = 1 + $urandom_range(5);
      env.axi[p].max_rd_out = 1 + $urandom_range(9);
      env.axi[p].set_backpressure(60 + $urandom_range(40), 60 + $urandom_range(40),
                                  70 + $urandom_range(30));
    end
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      automatic int unsigned pp = p;
      fork
        feed_chunks(pp, rd_pct);
      join_none
    end
  endtask

  task stop_traffic();
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
  endtask

  task fill_chunks();
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
      for (int unsigned c = 0; c < n_chunks; c++) env.fill(p, chunk(p, c), 4096);
  endtask

  static function bit is_col_ap(int unsigned k);
    return k == elb_dfi_ev::EV_RDA || k == elb_dfi_ev::EV_WRA;
  endfunction

  // The DFI log of one sequence: t_rise the cycle ALERT_n rose, t_end the last cycle before the
  // resume. The sequence's PREA (step 3) is the last PREA from t_rise on before the first MRS
  // (its MR5 write, step 4): a refresh PREA shown before the alert may still issue after the
  // rise, before it, and a bank-machine PRE is allowed until the drive starts.
  function void check_window(string what, longint unsigned t_rise, longint unsigned t_end);
    longint unsigned t_prea;
    bit pend;
    elb_dfi_ev act;
    int unsigned n_bad;
    int unsigned n_cmd;
    int i_mrs;
    int i_prea;
    bit [7:0] ranks;
    pend = 0;
    n_bad = 0;
    n_cmd = 0;
    t_prea = 0;
    act = null;
    i_mrs = -1;
    i_prea = -1;
    foreach (env.dfi_ev[i]) begin
      if (env.dfi_ev[i].cycle > t_end) break;
      if (env.dfi_ev[i].cycle < t_rise) continue;
      if (env.dfi_ev[i].kind == elb_dfi_ev::EV_PREA) i_prea = i;
      if (env.dfi_ev[i].kind == elb_dfi_ev::EV_MRS) begin
        i_mrs = i;
        break;
      end
    end
    if (i_mrs < 0 || i_prea < 0) begin
      env.error(
          $sformatf(
          "%s: no PREA and MRS of the sequence in the DFI log (ALERT_n rose at %0d)", what, t_rise
          ));
      return;
    end
    // The PREA of every populated rank (one command or one per rank, logged per rank): the
    // window opens at the first of the run of PREAs to distinct ranks that ends at i_prea.
    ranks = 1 << env.dfi_ev[i_prea].rank;
    while (i_prea > 0 && env.dfi_ev[i_prea-1].kind == elb_dfi_ev::EV_PREA &&
           env.dfi_ev[i_prea-1].cycle >= t_rise && !ranks[env.dfi_ev[i_prea-1].rank]) begin
      i_prea--;
      ranks[env.dfi_ev[i_prea].rank] = 1'b1;
    end
    t_prea = env.dfi_ev[i_prea].cycle;
    for (int i = i_prea + 1; i < env.dfi_ev.size(); i++) begin
      elb_dfi_ev e = env.dfi_ev[i];
      if (e.cycle > t_end) break;
      if (e.kind == elb_dfi_ev::EV_RESET_N || e.kind == elb_dfi_ev::EV_CKE) continue;
      n_cmd++;
      case (e.kind)
        elb_dfi_ev::EV_PRE, elb_dfi_ev::EV_RD, elb_dfi_ev::EV_WR: begin
          n_bad++;
          if (n_bad <= 4)
            env.error($sformatf(
                      "%s: bank-machine command in the sequence (PREA at cycle %0d, %s %0d): %s",
                      what,
                      t_prea,
                      "resume after",
                      t_end,
                      e.sprint()
                      ));
        end
        elb_dfi_ev::EV_ACT: begin
          if (pend) begin
            n_bad++;
            if (n_bad <= 4)
              env.error($sformatf(
                        "%s: ACT during the sequence not followed by its replayed column: %s",
                        what,
                        act.sprint()
                        ));
          end
          pend = 1;
          act  = e;
        end
        elb_dfi_ev::EV_RDA, elb_dfi_ev::EV_WRA: begin
          if (!pend || act.rank != e.rank || act.bg != e.bg || act.ba != e.ba) begin
            n_bad++;
            if (n_bad <= 4)
              env.error($sformatf(
                        "%s: column command during the sequence without the ACT of its bank: %s",
                        what,
                        e.sprint()
                        ));
          end
          pend = 0;
        end
        // A restart begins with a PREA: a replay step cut by the alert is not completed.
        elb_dfi_ev::EV_PREA: pend = 0;
        default: ;
      endcase
    end
    if (env.dfi_ev_lost != 0) env.error($sformatf("%s: DFI log overflow", what));
    if (n_bad == 0) env.sb.n_pass++;
    n_windows++;
    n_win_cmds += n_cmd;
  endfunction

  // Waits for the sequence of an alert to end, polling REPLAY_STATUS.ACTIVE; t_last is the
  // start cycle of the last poll that read it high (the sequence ran then), ok = 0 on a time-out.
  task poll_active(int unsigned max_polls, output longint unsigned t_last, output bit ok);
    bit [31:0] st;
    longint unsigned t;
    ok = 0;
    t_last = 0;
    for (int unsigned k = 0; k < max_polls; k++) begin
      t = env.vif.core_cycle;
      rd_reg(REG_REPLAY_STATUS, st);
      if (!st[elb_reg_pkg::ELB_REG_REPLAY_STATUS_ACTIVE_LSB]) begin
        ok = 1;
        return;
      end
      t_last = t;
    end
  endtask

  // One parity error on the next command of kind; the DFI window of its sequence is checked.
  task one_error(string what, string kind);
    bit ok;
    int unsigned n_alert;
    int unsigned n_ce;
    int unsigned n_rise;
    longint unsigned t_end;
    env.dfi_ev.delete();
    env.dfi_ev_lost = 0;
    env.dfi_log_on = 1;
    n_alert = env.alert_fall_q.size();
    n_rise = env.alert_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    env.inject_parity_cmd(kind, 1);
    wait_grow(env.alert_fall_q, n_alert, 8000, ok);
    if (!ok) begin
      env.dfi_log_on = 0;
      env.error($sformatf(
                "%s: no ALERT_n within 8000 cycles of the error on the next %s", what, kind));
      return;
    end
    wait_grow(env.alert_rise_q, n_rise, 2000, ok);
    if (ok) wait_grow(env.fault_ce_rise_q, n_ce, 20000, ok);
    env.dfi_log_on = 0;
    if (!ok) begin
      env.error($sformatf("%s: the sequence did not end with CA_PAR_CE", what));
      return;
    end
    t_end = env.fault_ce_rise_q[n_ce] - FAULT_OUT_LAT - 1;
    check_window(what, env.alert_rise_q[n_rise], t_end);
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
    env.wait_core(8);
  endtask

  task round(string pol, int unsigned policy);
    env.cfg.page_policy = policy;
    env.fw.program_sched();
    start_traffic(55);
    for (int unsigned k = 0; k < 7; k++) begin
      // Strings go to the task through variables (no temporaries across a time-consuming call).
      string what;
      string kind;
      kind = kind_name(k);
      what = $sformatf("%s page, error %0d on %s", pol, k, kind);
      env.wait_core(300 + $urandom_range(300));
      one_error(what, kind);
    end
    stop_traffic();
  endtask

  virtual task run();
    bit [31:0] st;
    env.cfg.tm.refi = env.cfg.tm.refi / 4;
    env.cfg.zqcs_interval = 900;
    parity_on();
    bring_up();
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    fill_chunks();
    round("open", 0);
    round("adaptive", 2);
    check(n_windows == 14, $sformatf("%0d of 14 sequences checked on the DFI", n_windows));
    note($sformatf(
         "%0d sequences checked on the DFI, %0d commands in their windows", n_windows, n_win_cmds));
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_CA_PAR_UE], $sformatf("FAULT_STATUS %08h: CA_PAR_UE", st));
  endtask
endclass
