// elb_test_wr_crc: write CRC with retry under random traffic (safety monitor specification,
// "Write-CRC retry"; architecture, "Write CRC with retry"). Write CRC and its retry on; every
// port issues random full-strobe read and write bursts into one shared window with random R and
// B backpressure, and the PHY model inverts three bits in the data UIs of 1 % of the write
// bursts (the device stores corrupted data until the write is sent again; three bits are always
// caught by the CRC, and a third of such bursts has two in one beat, beyond the ECC). Checks:
// every read beat against the reference model (which knows nothing of the retry); ECC errors
// only on reads of failed bursts before their repair; issue never stopped and no
// fault_ue; every failed burst sent again with its data or overwritten (the device model's
// retry tracker); the counts: device-model mismatches = bursts the PHY corrupted minus those the
// CRC missed, ALERT_CNT.CRC = CRC pulses on the DFI, 0 < FAULT_CNT[WRITE_CRC] (one per sequence)
// <= CRC_STATUS.RETRIES <= ALERT_CNT.CRC, no uncorrectable count, nothing retained at the end.
// Then a dense write stream of every port with one corrupted burst (a retry of a full window).
class elb_test_wr_crc extends elb_test_wr_crc_base;
  int unsigned n_bursts = 400;
  int unsigned rate = 100;  // PHY bit errors per 10,000 write bursts

  function new(elb_tb_env e);
    super.new(e, "wr_crc");
  endfunction

  virtual task run();
    elb_traffic_random g[DV_MAX_PORTS];
    bit [63:0] base;
    longint unsigned span;
    int unsigned np;
    int unsigned n_ue0, runs0, c0, p0, c1, p1, n_crc, n_par, n_gl, n_all, fc, rt0, rt, ue, kept;
    int st[7];
    np = env.cfg.num_ports;
    crc_on();
    bring_up();
    crc_setup();
    n_ue0 = env.fault_ue_rise_q.size();
    alert_counts(c0, p0);
    crc_status(rt0, ue, kept);
    dfi_runs(0, n_crc, n_par, n_gl, runs0);
    base = 64'h0010_0000;
    span = 16 * 1024;
    env.wr_err(0, 0, 3, 1, int'(rate));
    env.fill(0, base, span);
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "random", base, span);
      g[p].rd_pct = 50;
      g[p].limit = n_bursts;
      g[p].max_beats = 32;
      env.axi[p].max_wr_out = 1 + $urandom_range(7);
      env.axi[p].max_rd_out = 1 + $urandom_range(15);
      env.axi[p].set_backpressure(30 + $urandom_range(60), 30 + $urandom_range(60),
                                  50 + $urandom_range(50));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    wait fork;
    finish();
    env.wr_err(0, 0, 3, 1, 0);
    // Read the whole window back once more (each granule after every retry).
    begin
      elb_traffic_raster rg;
      rg = new(env.cfg, 0, "read_back", 0, base, span, 1, span);
      rg.burst_bytes = 256;
      rg.limit = int'(span / 256);
      env.feed(0, rg, 4);
      finish();
    end
    // A dense write stream (every port 256-byte bursts to its own region) with one corrupted
    // burst: the retry re-sends the writes of a full CRC window (cover point).
    begin
      elb_traffic_raster wg[DV_MAX_PORTS];
      elb_traffic_raster rg2;
      bit [63:0] dbase;
      int unsigned len[$];
      int st2[7];
      dbase = 64'h0060_0000;
      env.wr_err(40, 1, 3, 1);
      for (int unsigned p = 0; p < np; p++) begin
        env.axi[p].set_backpressure(100, 100, 100);
        env.axi[p].max_wr_out = 8;
        wg[p] = new(env.cfg, p, "dense", 1, dbase + 64'(p) * 64'h4000, 16 * 1024, 1, 16 * 1024);
        wg[p].burst_bytes = 256;
        wg[p].limit = 64;
      end
      for (int unsigned p = 0; p < np; p++) begin
        automatic int unsigned pp = p;
        fork
          env.feed(pp, wg[pp], 8);
        join_none
      end
      wait fork;
      finish();
      rg2 = new(env.cfg, 0, "dense_back", 0, dbase, np * 16 * 1024, 1, np * 16 * 1024);
      rg2.burst_bytes = 256;
      rg2.limit = int'(np * 64);
      env.feed(0, rg2, 4);
      finish();
      env.crc_retry(st2, len);
      note($sformatf(
           "dense stream: last retry re-sent %0d writes (one stream's CRC window: %0d)",
           (len.size() > 0) ? len[$] : 0,
           window_writes()
           ));
    end
    env.wait_core(200);
    model_counts(st);
    alert_counts(c1, p1);
    dfi_runs(runs0, n_crc, n_par, n_gl, n_all);
    fault_count(elb_pkg::ELB_FLT_WRITE_CRC, fc);
    crc_status(rt, ue, kept);
    rt -= rt0;
    note($sformatf(
         "%0d bursts CRC-checked, %0d corrupted by the PHY (%0d undetected), %0d mismatches; %s",
         st[0],
         st[3],
         st[5],
         st[1],
         $sformatf(
             "DFI: %0d CRC pulses, %0d parity, %0d glitches; ALERT_CNT.CRC %0d, WRITE_CRC %0d",
             n_crc,
             n_par,
             n_gl,
             c1 - c0,
             fc
         )
         ));
    if (st[3] == 0) env.error("the PHY model corrupted no write burst: nothing was tested");
    if (st[1] != st[3] - st[4] - st[5])
      env.error($sformatf(
                "device model: %0d CRC mismatches, %0d bursts corrupted with CRC on and detected",
                st[1],
                st[3] - st[4] - st[5]
                ));
    else env.sb.n_pass++;
    if (n_par != 0 || n_gl != 0)
      env.error($sformatf("%0d parity and %0d glitch runs on the DFI: none caused", n_par, n_gl));
    if (n_crc == 0 || c1 - c0 != n_crc)
      env.error($sformatf(
                "ALERT_CNT.CRC counted %0d pulses, the DFI carried %0d CRC pulses", c1 - c0, n_crc
                ));
    else env.sb.n_pass++;
    // One WRITE_CRC per sequence with a CRC pulse; every CRC pulse starts or restarts a replay
    // but one that comes before the replay of its sequence has started.
    if (fc == 0 || fc > rt || rt > c1 - c0)
      env.error($sformatf(
                "FAULT_CNT[WRITE_CRC] %0d, CRC_STATUS.RETRIES %0d, ALERT_CNT.CRC %0d: %s",
                fc,
                rt,
                c1 - c0,
                "expected 0 < WRITE_CRC <= RETRIES <= CRC pulses"
                ));
    else env.sb.n_pass++;
    if (ue != 0 || kept != 0)
      env.error($sformatf("CRC_STATUS: %0d uncorrectable, %0d retained when idle", ue, kept));
    else env.sb.n_pass++;
    note($sformatf("%0d retries in %0d sequences for %0d CRC pulses", rt, fc, c1 - c0));
    check_crc_ce("wr_crc", n_ue0);
    check_running("wr_crc");
    check_ecc("wr_crc");
    check_tracker("wr_crc");
  endtask
endclass
