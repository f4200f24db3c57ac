// elb_test_crc_no_bank_issue: no bank-machine command while the alert sequence of a write-CRC
// pulse drives the command mux (safety monitor specification, "Replay sequence", "Write-CRC
// retry" and "Contracts with other units"). Write CRC on (DFI_CTRL.WR_CRC_EN, MR2 A12, DM off),
// CA parity off; every port runs random row-missing traffic with 80 % writes over its 1 MB region
// (as replay_no_bank_issue); the devices report a CRC error on one write burst (an error in the
// CRC UI only, so the stored data stay right), ALERT_n low 8 nCK from 10 nCK after the burst;
// eight such alerts 500 to 900 cycles apart with CRC_CTRL.RETRY_EN 0, eight with RETRY_EN 1 (CRC
// window at the specification's bound). The DFI window of each sequence, from its PREA to the
// resume (retry on: the correctable WRITE_CRC; off: the last REPLAY_STATUS poll that read
// ACTIVE, when one bracketed the sequence's MR5 write), is checked as in replay_no_bank_issue; the
// design's assertion a_no_issue_in_replay and the device model check the same run; every beat is
// checked against the reference model.
class elb_test_crc_no_bank_issue extends elb_test_replay_no_bank_issue;
  // Cycles between the sampling of REPLAY_STATUS and the start of the poll that read it, at most
  // (the window ends this much before the poll, so that it lies inside the sequence).
  localparam int unsigned POLL_MARGIN = 4;
  int unsigned n_short;  // sequences with the retry off that no poll bracketed

  function new(elb_tb_env e);
    super.new(e, "crc_no_bank_issue");
  endfunction

  // An MRS in the DFI log within [t0, t1] (the sequence's MR5 write).
  function bit has_mrs(longint unsigned t0, longint unsigned t1);
    foreach (env.dfi_ev[i]) begin
      if (env.dfi_ev[i].kind == elb_dfi_ev::EV_MRS && env.dfi_ev[i].cycle >= t0 &&
          env.dfi_ev[i].cycle <= t1)
        return 1;
    end
    return 0;
  endfunction

  // One write burst with a CRC error; the DFI window of its sequence is checked. With the retry
  // on, WRITE_CRC is correctable and reported at the resume (fault_ce marks it as CA_PAR_CE does);
  // with it off the resume is bracketed by REPLAY_STATUS polls, and a sequence shorter than a
  // poll is left to a_no_issue_in_replay (counted in n_short).
  task crc_error(string what, bit retry);
    bit ok;
    int unsigned n_alert;
    int unsigned n_rise;
    int unsigned n_ce;
    longint unsigned t_last;
    longint unsigned t_end;
    env.dfi_ev.delete();
    env.dfi_ev_lost = 0;
    env.dfi_log_on = 1;
    n_alert = env.alert_fall_q.size();
    n_rise = env.alert_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    env.wr_err(0, 1, 1, 2);
    wait_grow(env.alert_fall_q, n_alert, 8000, ok);
    if (!ok) begin
      env.dfi_log_on = 0;
      env.error($sformatf("%s: no ALERT_n within 8000 cycles of the CRC error", what));
      return;
    end
    t_end = 0;
    if (retry) begin
      wait_grow(env.fault_ce_rise_q, n_ce, 20000, ok);
      if (ok) t_end = env.fault_ce_rise_q[n_ce] - FAULT_OUT_LAT - 1;
    end else begin
      poll_active(2000, t_last, ok);
      if (t_last > POLL_MARGIN) t_end = t_last - POLL_MARGIN;
    end
    env.dfi_log_on = 0;
    if (!ok) begin
      env.error($sformatf(
                "%s: the sequence did not end (%s)",
                what,
                str_if(
                    retry, "no correctable WRITE_CRC", "REPLAY_STATUS.ACTIVE after 2000 polls"
                )
                ));
      return;
    end
    if (env.alert_rise_q.size() <= n_rise) begin
      env.error($sformatf("%s: ALERT_n did not rise", what));
      return;
    end
    if (!retry && !has_mrs(env.alert_rise_q[n_rise], t_end)) n_short++;
    else check_window(what, env.alert_rise_q[n_rise], t_end);
    clear_faults((32'(1) << elb_pkg::ELB_FLT_WRITE_CRC) | (32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE));
    env.wait_core(8);
  endtask

  task crc_round(bit retry);
    int crc_alert_nck;
    int unsigned win;
    bit [31:0] st;
    crc_alert_nck = (13000 + env.cfg.tm.tck_ps - 1) / env.cfg.tm.tck_ps;
    win = cyc(
        env.cfg.tm.al + env.cfg.tm.cwl + env.cfg.tm.pl + 5 + crc_alert_nck + int'(ratio) - 1) + 2;
    wr_reg(elb_reg_pkg::ELB_REG_CRC_WINDOW_OFFSET, win);
    wr_reg(elb_reg_pkg::ELB_REG_CRC_CTRL_OFFSET, 32'(retry) | (32'(3) << 4));
    start_traffic(20);
    for (int unsigned k = 0; k < 8; k++) begin
      string what;
      what = $sformatf("RETRY_EN %0d, CRC error %0d", retry, k);
      env.wait_core(500 + $urandom_range(400));
      crc_error(what, retry);
    end
    stop_traffic();
    fault_status(st);
    check(!st[elb_pkg::ELB_FLT_CA_PAR_UE], $sformatf("FAULT_STATUS %08h: CA_PAR_UE", st));
    clear_faults(32'hFFFF_FFFF);
  endtask

  virtual task run();
    env.cfg.tm.refi = env.cfg.tm.refi / 4;
    env.cfg.zqcs_interval = 900;
    env.cfg.set_wr_crc(1);
    env.reload_timing();
    bring_up();
    // ALERT_n low 8 nCK, 10 nCK after the burst (within tCRC_ALERT and tCRC_ALERT_PW).
    env.set_crc_alert(10, 10, 8, 8);
    fill_chunks();
    crc_round(0);
    crc_round(1);
    check(n_windows + n_short == 16 && n_windows >= 8, $sformatf(
          "%0d of 16 sequences checked on the DFI, %0d shorter than a poll", n_windows, n_short));
    note($sformatf(
         "%0d sequences checked on the DFI (%0d commands in them), %0d shorter than a poll",
         n_windows,
         n_win_cmds,
         n_short
         ));
  endtask
endclass
