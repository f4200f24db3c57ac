// elb_test_wr_crc_base: helpers of the write-CRC retry tests, from the safety monitor
// specification ("Write-CRC retry": CRC window, retention, read hold, retry sequence, registers)
// and the DDR4 standard's write CRC rules (tCRC_ALERT 3 to 13 ns after the burst, tCRC_ALERT_PW
// 6 to 10 nCK, the CRC error status in MR5 A3 cleared by an MRS with A3 = 0). Write CRC on as
// firmware sets it up (DFI_CTRL.WR_CRC_EN, MR2 A12, DM off), the retry on (CRC_CTRL.RETRY_EN)
// and CRC_WINDOW at the specification's bound for the testbench's PHY. Expected data comes from
// the reference model, which knows nothing of the retry; the device model's retry tracker
// (dv/models/README.rst, "Write CRC retry tracker") tells from the devices' side whether every
// failed burst was sent again with its data.
class elb_test_wr_crc_base extends elb_test_safety_base;
  localparam bit [11:0] REG_CRC_CTRL = elb_reg_pkg::ELB_REG_CRC_CTRL_OFFSET;
  localparam bit [11:0] REG_CRC_WINDOW = elb_reg_pkg::ELB_REG_CRC_WINDOW_OFFSET;
  localparam bit [11:0] REG_CRC_STATUS = elb_reg_pkg::ELB_REG_CRC_STATUS_OFFSET;
  localparam bit [11:0] REG_CRC_WIN_FIRST = elb_reg_pkg::ELB_REG_CRC_WIN_FIRST_OFFSET;
  localparam bit [11:0] REG_CRC_WIN_LAST = elb_reg_pkg::ELB_REG_CRC_WIN_LAST_OFFSET;
  int crc_alert_nck;  // tCRC_ALERT maximum (13 ns) in nCK, rounded up
  int unsigned crc_win;  // the CRC window programmed, core cycles
  int unsigned crc_retry_max;  // CRC_CTRL.RETRY_MAX programmed

  function new(elb_tb_env e, string n);
    super.new(e, n);
    crc_retry_max = 3;
  endfunction

  // The specification's bound ("CRC window"): ceil((cmd_delay + AL + CWL + PL + 5 +
  // tCRC_ALERT_max + (R - 1)) / R) + alert_delay + 2, with the PHY model's command delay of 0 and
  // an ALERT_n path of no cycle beyond its output register (the + 2).
  function int unsigned crc_window_cycles();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = env.cfg.tm;
    return cyc(t.al + t.cwl + t.pl + 5 + crc_alert_nck + int'(ratio) - 1) + 2;
  endfunction

  // Writes of one stream that fit in the CRC window: one 10-UI burst per 5 nCK.
  function int unsigned window_writes();
    return (crc_win * ratio + 4) / 5;
  endfunction

  // Granule address {rank, bg, ba, row, gcol}, right-aligned (the format of INJ_ADDR).
  function bit [31:0] gran_addr(bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    bit [63:0] v;
    env.cfg.dram_addr(a, rank, bg, ba, row, gcol);
    v = 64'(rank);
    v = (v << elb_pkg::bg_w(env.cfg.hw)) | 64'(bg);
    v = (v << elb_pkg::ba_w(env.cfg.hw)) | 64'(ba);
    v = (v << env.cfg.hw.row_w) | 64'(row);
    v = (v << elb_pkg::gcol_w(env.cfg.hw)) | 64'(gcol);
    return v[31:0];
  endfunction

  // Before bring_up(): write CRC on.
  function void crc_on();
    env.cfg.set_wr_crc(1);
  endfunction

  // After bring_up(): CRC_WINDOW, the alert window covering it, the retry on with its limit,
  // the WRITE_CRC and CA_PAR_CE interrupts.
  task crc_setup();
    crc_alert_nck = (13000 + env.cfg.tm.tck_ps - 1) / env.cfg.tm.tck_ps;
    crc_win = crc_window_cycles();
    wr_reg(REG_CRC_WINDOW, crc_win);
    wr_reg(REG_CRC_CTRL, 32'h1 | (32'(crc_retry_max) << 4));
    env.cov_crc.win_max = window_writes();
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_WRITE_CRC) | (1 << elb_pkg::ELB_FLT_CA_PAR_CE)));
    note($sformatf(
         "write CRC and its retry on; CRC window %0d core cycles (%0d writes of one stream), %s",
         crc_win,
         window_writes(),
         $sformatf(
             "RETRY_MAX %0d, alert window %0d", crc_retry_max, alert_window
         )
         ));
  endtask

  // CRC_STATUS: retries, uncorrectable write-CRC faults, retained entries.
  task crc_status(output int unsigned retries, output int unsigned ue, output int unsigned kept);
    bit [31:0] v;
    rd_reg(REG_CRC_STATUS, v);
    retries = v[15:0];
    ue = v[23:16];
    kept = v[31:24];
  endtask

  task alert_counts(output int unsigned crc, output int unsigned par);
    bit [31:0] v;
    rd_reg(elb_reg_pkg::ELB_REG_ALERT_CNT_OFFSET, v);
    crc = v[15:0];
    par = v[31:16];
  endtask

  // ALERT_n low runs on the DFI (PHY model) since run index n0: CRC pulses alone, runs with a
  // parity pulse (overlapped ones included), glitches.
  task dfi_runs(int unsigned n0, output int unsigned n_crc, output int unsigned n_par,
                output int unsigned n_glitch, output int unsigned n_all);
    int st[7];
    int unsigned rw[$];
    int unsigned ry[$];
    env.crc_stats(st, rw, ry);
    n_crc = 0;
    n_par = 0;
    n_glitch = 0;
    n_all = ry.size();
    for (int unsigned i = n0; i < ry.size(); i++) begin
      if (ry[i][1]) n_par++;
      else if (ry[i][0]) n_crc++;
      else n_glitch++;
    end
  endtask

  // The device model's counts: st[0] bursts checked, [1] mismatches, [3] bursts the PHY
  // corrupted, [5] corrupted but undetected (CRC aliasing).
  task model_counts(output int st[7]);
    int unsigned rw[$];
    int unsigned ry[$];
    env.crc_stats(st, rw, ry);
  endtask

  // Every failed burst was sent again with its data (repaired) or overwritten by a newer write
  // (superseded), and the model stored what it received; want_open: failures expected open.
  task check_tracker(string what, int unsigned want_open = 0);
    int st[7];
    int sto[3];
    int unsigned len[$];
    env.crc_retry(st, len);
    env.crc_stored(sto);
    note($sformatf(
         "%s: %0d failed bursts: %0d repaired, %0d superseded, %0d open; %0d held-read %s",
         what,
         st[0],
         st[1],
         st[2],
         st[3],
         st[4],
         $sformatf(
             "candidates, %0d re-issued reads, %0d retries re-sending %p", st[5], st[6], len
         )
         ));
    if (st[3] != int'(want_open))
      env.error($sformatf(
                "%s: %0d failed write bursts never sent again with their data (expected %0d)",
                what,
                st[3],
                want_open
                ));
    else env.sb.n_pass++;
    if (sto[1] != sto[0])
      env.error(
          $sformatf(
          "%s: device model stored %0d of %0d open failed bursts as received", what, sto[1], sto[0]
          ));
  endtask

  // ECC errors only where a read met a failed burst before its repair (the device returned the
  // corrupted data, which the controller must hold and re-issue, never deliver): no ECC_UE, and
  // no more ECC_CE than such reads. A retry that left corrupted data in the DRAM shows here, as a
  // scoreboard mismatch, or as an open failure of the tracker.
  task check_ecc(string what);
    int unsigned ce, ue;
    int st[7];
    int unsigned len[$];
    fault_count(elb_pkg::ELB_FLT_ECC_CE, ce);
    fault_count(elb_pkg::ELB_FLT_ECC_UE, ue);
    env.crc_retry(st, len);
    if (ue != 0 || ce > st[4])
      env.error($sformatf(
                "%s: FAULT_CNT ECC_CE %0d, ECC_UE %0d with %0d reads of failed bursts: %s",
                what,
                ce,
                ue,
                st[4],
                "corrupted data reached the decoder"
                ));
    else env.sb.n_pass++;
    if (ce != 0) note($sformatf("%s: %0d ECC_CE reported for reads of failed bursts", what, ce));
  endtask

  // Issue is running: REPLAY_STATUS shows no stop, fault_ue is low.
  task check_running(string what);
    bit [31:0] st;
    rd_reg(REG_REPLAY_STATUS, st);
    if (st[1] || env.vif.fault_ue)
      env.error($sformatf(
                "%s: REPLAY_STATUS %08h, fault_ue %0d: the retry must not stop issue",
                what,
                st,
                env.vif.fault_ue
                ));
    else env.sb.n_pass++;
  endtask

  // WRITE_CRC after successful retries is correctable: status set, fault_ce, no fault_ue.
  task check_crc_ce(string what, int unsigned n_ue0);
    bit [31:0] st;
    fault_status(st);
    if (!st[elb_pkg::ELB_FLT_WRITE_CRC]) env.error($sformatf("%s: WRITE_CRC not set", what));
    else if (env.fault_ue_rise_q.size() != n_ue0 || !env.vif.fault_ce)
      env.error($sformatf(
                "%s: fault_ue rose %0d times, fault_ce %0d: a successful retry is correctable",
                what,
                env.fault_ue_rise_q.size() - n_ue0,
                env.vif.fault_ce
                ));
    else env.sb.n_pass++;
  endtask
endclass
