// elb_test_wr_crc_persist: a write that fails its CRC every time (safety monitor specification,
// "Write-CRC retry", "Retry sequence": a sequence with more than CRC_CTRL.RETRY_MAX + 1 write-CRC
// pulses is uncorrectable, WRITE_CRC uncorrectable, issue stopped until INIT_CTRL.START). Write
// CRC and the retry on, CRC_CTRL.RETRY_MAX = 2; the PHY model inverts three data bits of every
// write burst to one granule. One write to it. Checks: the write is sent RETRY_MAX + 2 times
// (the first issue, then one replay per pulse up to the limit), each answered by one CRC pulse;
// then fault_ue within the bound of "Detection bounds" from the last pulse, WRITE_CRC set,
// CRC_STATUS.UE + 1, REPLAY_STATUS.STOPPED, and no ACT or column command on the DFI for 2,000
// cycles with reads queued; the device model holds the data it last received (corrupted) and
// recorded every failed burst at the granule's address. Then software clears the fault and
// starts init again: issue resumes and new writes and reads are checked against the model.
class elb_test_wr_crc_persist extends elb_test_wr_crc_base;
  int unsigned retry_max = 2;

  function new(elb_tb_env e);
    super.new(e, "wr_crc_persist");
    crc_retry_max = retry_max;
  endfunction

  virtual task run();
    bit [63:0] base, a;
    int unsigned gb, n_alert0, n_ue0, n_sends, n_col, runs0, n_crc, n_par, n_gl, n_all;
    int unsigned rank, bg, ba, row, gcol;
    int unsigned fails[$];
    int st[7];
    int sto[3];
    int unsigned len[$];
    bit [31:0] v;
    bit ok;
    elb_axi_txn t;
    longint unsigned t_last;
    int unsigned bound, rt, ue0, ue, kept;
    crc_on();
    bring_up();
    crc_setup();
    gb = env.cfg.gran_bytes;
    base = 64'h0020_0000;
    a = base + 64'(3 * gb);
    env.cfg.dram_addr(a, rank, bg, ba, row, gcol);
    // A clean region first: these writes must survive.
    for (int unsigned i = 0; i < 8; i++)
      env.axi[i%env.cfg.num_ports].push(
          burst(i % env.cfg.num_ports, 1, base + 64'h1000 + 64'(i * gb), gb, 8'(i % 4)));
    finish();
    n_alert0 = env.alert_fall_q.size();
    n_ue0 = env.fault_ue_rise_q.size();
    dfi_runs(0, n_crc, n_par, n_gl, runs0);
    crc_status(rt, ue0, kept);
    env.wr_err(0, 0, 3, 1, 0);
    env.wr_err_addr(a, 1);
    t = burst(0, 1, a, gb, 8'h1);
    env.axi[0].push(t);
    wait_grow(env.fault_ue_rise_q, n_ue0, 40000, ok);
    if (!ok) begin
      env.error("fault_ue did not rise with a write that fails its CRC on every retry");
      check_tracker("persist", 1);
      return;
    end
    env.wait_core(50);
    env.wr_err_addr(a, 0);
    // One pulse per send: the first issue and RETRY_MAX + 1 retries.
    dfi_runs(runs0, n_crc, n_par, n_gl, n_all);
    n_sends = retry_max + 2;
    if (n_crc != n_sends || n_par != 0)
      env.error($sformatf(
                "%0d CRC pulses (%0d parity) before WRITE_CRC uncorrectable, expected %0d %s",
                n_crc,
                n_par,
                n_sends,
                $sformatf(
                    "(RETRY_MAX = %0d)", retry_max
                )
                ));
    else begin
      env.sb.n_pass++;
      env.cov_crc.sample_limit();
    end
    // fault_ue from the fall of the last pulse ("Detection bounds"): the pulse (10 nCK at
    // most), max(3, D + 2) with D the drain of "Replay duration", the releases of both buffers
    // (one entry per cycle), the fault pipeline, one cycle of the testbench's sampling.
    t_last = env.alert_fall_q[env.alert_fall_q.size()-1];
    bound  = cyc(env.cfg.tm.al + env.cfg.tm.cl + env.cfg.tm.pl) + env.cfg.phy_rdlat + 4;
    bound  = cyc(10) + max2(3, bound + 2) + 2 * env.cfg.hw.replay_depth + FAULT_OUT_LAT + 1;
    if (env.fault_ue_rise_q[n_ue0] < t_last || env.fault_ue_rise_q[n_ue0] > t_last + bound)
      env.error($sformatf(
                "fault_ue %0d cycles after the last CRC pulse fell, bound %0d",
                int'(env.fault_ue_rise_q[n_ue0]) - int'(t_last),
                bound
                ));
    else env.sb.n_pass++;
    fault_status(v);
    if (!v[elb_pkg::ELB_FLT_WRITE_CRC])
      env.error($sformatf("FAULT_STATUS %08h after the retry limit: WRITE_CRC not set", v));
    crc_status(rt, ue, kept);
    if (ue != ue0 + 1) env.error($sformatf("CRC_STATUS.UE %0d -> %0d, expected + 1", ue0, ue));
    else env.sb.n_pass++;
    rd_reg(REG_REPLAY_STATUS, v);
    if (!v[1]) env.error($sformatf("REPLAY_STATUS %08h: issue not stopped at the retry limit", v));
    else env.sb.n_pass++;
    // The device model: every send of the write failed at its address, and the granule holds
    // the last data received.
    env.crc_fails(fails);
    n_sends = 0;
    for (int unsigned i = 0; i + 5 < fails.size(); i += 6)
      if (fails[i] == rank && fails[i+1] == bg && fails[i+2] == ba && fails[i+3] == row &&
          fails[i+4] / 8 == gcol)
        n_sends++;
    if (n_sends != retry_max + 2 || fails.size() / 6 != n_sends)
      env.error($sformatf(
                "device model recorded %0d failed bursts, %0d at the granule, expected %0d",
                fails.size() / 6,
                n_sends,
                retry_max + 2
                ));
    else env.sb.n_pass++;
    env.crc_stored(sto);
    if (sto[0] != 1 || sto[1] != 1 || sto[2] != 1)
      env.error($sformatf(
                "device model: %0d open failures, %0d stored as received, %0d corrupted: %s",
                sto[0],
                sto[1],
                sto[2],
                "expected the granule's one failure, stored corrupted"
                ));
    else env.sb.n_pass++;
    // Issue stays stopped: reads of the clean region wait.
    env.model.clear();
    env.allow_unknown_beats += 8 * (gb / env.cfg.bus_bytes);
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    for (int unsigned i = 0; i < 8; i++)
      env.axi[0].push(burst(0, 0, base + 64'h1000 + 64'(i * gb), gb, 8'h2));
    env.wait_core(2000);
    env.dfi_log_on = 0;
    n_col = 0;
    foreach (env.dfi_ev[i])
      if (env.dfi_ev[i].kind inside {elb_dfi_ev::EV_RD, elb_dfi_ev::EV_RDA, elb_dfi_ev::EV_WR,
          elb_dfi_ev::EV_WRA, elb_dfi_ev::EV_ACT})
        n_col++;
    if (n_col != 0)
      env.error($sformatf("%0d ACT or column commands after the uncorrectable stop", n_col));
    else env.sb.n_pass++;
    // Software recovers: clear the fault, init again; issue resumes.
    clear_faults(32'(1) << elb_pkg::ELB_FLT_WRITE_CRC);
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    env.fw.wait_train_done(ok);
    if (!ok) env.error("init after the WRITE_CRC stop did not finish");
    finish();
    for (int unsigned i = 0; i < 8; i++)
      env.axi[0].push(burst(0, 1, base + 64'h8000 + 64'(i * gb), gb, 8'h1));
    finish();
    for (int unsigned i = 0; i < 8; i++)
      env.axi[0].push(burst(0, 0, base + 64'h8000 + 64'(i * gb), gb, 8'h2));
    finish();
    env.crc_retry(st, len);
    note($sformatf(
         "retry limit: %0d sends of the write, %0d retries re-sending %p", retry_max + 2, st[6], len
         ));
  endtask
endclass
