// elb_test_crc_no_bank_issue: no bank-machine command while the alert sequence of a write-CRC
// pulse drives the command mux (safety monitor specification, "Replay sequence", "Write-CRC
// retry" and "Contracts with other units"). Write CRC on (DFI_CTRL.WR_CRC_EN, MR2 A12, DM off),
// CA parity off; every port runs random row-missing traffic with 80 % writes over its 1 MB region
// (as replay_no_bank_issue); the devices report a CRC error on one write burst (an error in the
// CRC UI only, so the stored data stay right), ALERT_n low 8 nCK from 10 nCK after the burst;
// eight such alerts 500 to 900 cycles apart with CRC_CTRL.RETRY_EN 0, eight with RETRY_EN 1 (CRC
// window at the specification's bound). The DFI window of each sequence, from its PREA to the
// last poll of REPLAY_STATUS that read ACTIVE, is checked as in replay_no_bank_issue; the
// design's assertion a_no_issue_in_replay and the device model check the same run; every beat is
// checked against the reference model.
class elb_test_crc_no_bank_issue extends elb_test_replay_no_bank_issue;
  // Cycles between the sampling of REPLAY_STATUS and the start of the poll that read it, at most
  // (the window ends this much before the poll, so that it lies inside the sequence).
  localparam int unsigned POLL_MARGIN = 4;

  function new(elb_tb_env e);
    super.new(e, "crc_no_bank_issue");
  endfunction

  // One write burst with a CRC error; the DFI window of its sequence is checked.
  task crc_error(string what);
    bit ok;
    int unsigned n_alert;
    int unsigned n_rise;
    longint unsigned t_last;
    env.dfi_ev.delete();
    env.dfi_ev_lost = 0;
    env.dfi_log_on = 1;
    n_alert = env.alert_fall_q.size();
    n_rise = env.alert_rise_q.size();
    env.wr_err(0, 1, 1, 2);
    wait_grow(env.alert_fall_q, n_alert, 8000, ok);
    if (!ok) begin
      env.dfi_log_on = 0;
      env.error($sformatf("%s: no ALERT_n within 8000 cycles of the CRC error", what));
      return;
    end
    poll_active(2000, t_last, ok);
    env.dfi_log_on = 0;
    if (!ok) begin
      env.error($sformatf("%s: REPLAY_STATUS.ACTIVE still set after 2000 polls", what));
      return;
    end
    if (env.alert_rise_q.size() <= n_rise) begin
      env.error($sformatf("%s: ALERT_n did not rise", what));
      return;
    end
    if (t_last > POLL_MARGIN) check_window(what, env.alert_rise_q[n_rise], t_last - POLL_MARGIN);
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
      crc_error(what);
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
    check(n_windows == 16, $sformatf("%0d of 16 sequences checked on the DFI", n_windows));
    note($sformatf(
         "%0d sequences checked on the DFI, %0d commands in their windows", n_windows, n_win_cmds));
  endtask
endclass
