// elb_test_cam_mix: camera-SoC traffic on every port at once, each source paced to its own
// rate. vision_main: ports 0 and 1 ISP raster write streams (4.0 GB/s each), port 2 display
// raster reads at top QoS (3.2 GB/s), port 3 encoder 2D block reads (64 B x 16 lines with the
// frame's line stride, 4.0 GB/s), port 4 CPU 64-byte random reads (2.4 GB/s), port 5 vision DSP
// raster reads (4.0 GB/s): 21.6 GB/s offered, 84 % of the DQ peak. Read regions are filled
// first; firmware settings from camera_setup of the base test: frame regions spread over rank
// and BA1, the ISP ports hold 12 write-data slots each with the drain watermarks at 16 and 4,
// reads waiting 1024 core cycles are promoted.
// Fails when DQ utilization is below 70 % (six ports); prints it, per-port bandwidth, row-hit
// rate and latency percentiles over the measurement window of at least eight tREFI (refresh on,
// opened once the refresh of every rank is in steady state under the mix), with its REF and ACT
// counts; every beat is checked.
// With fewer ports (dashcam_lite) the first profiles in the order ISP write, display read run,
// at rates scaled to its peak. +DV_WR_CRC=1 runs the mix with write CRC on (figure of the data
// UIs, against the same target).
// +DV_RH=<0|1> turns activation counting on after bring-up at the register reset threshold and
// window, in victim-refresh (0) or extra-REF (1) mode, and prints the mitigation's row-slot
// cycles in the window (two per victim ACT/PRE pair, one per extra REF) beside DQ utilization.
class elb_test_cam_mix extends elb_test_base;
  int unsigned window;  // core cycles: eight tREFI and a half
  int rh_mode = -1;  // +DV_RH: activation counting mode, -1 off
  bit [31:0] rh_vic0, rh_xref0[2], rh_alarm0;

  task rh_counts(output bit [31:0] vic, output bit [31:0] xref[2], output bit [31:0] alarm);
    env.fw.rd(elb_reg_pkg::ELB_REG_RHM_VIC_CNT_OFFSET, vic);
    env.fw.rd(elb_reg_pkg::ELB_REG_RHM_ALARM_CNT_OFFSET, alarm);
    for (int unsigned r = 0; r < 2; r++) begin
      xref[r] = 0;
      if (r < env.cfg.hw.num_ranks)
        env.fw.rd(elb_reg_pkg::ELB_REG_RHM_XREF_CNT_OFFSET + 12'(4 * r), xref[r]);
    end
  endtask

  function new(elb_tb_env e);
    super.new(e, "cam_mix");
  endfunction

  virtual task run();
    elb_traffic prof[DV_MAX_PORTS];
    bit [63:0] region[DV_MAX_PORTS];
    int unsigned np, frame;
    real rate[DV_MAX_PORTS];
    int unsigned max_rd_out;
    np = env.cfg.num_ports;
    // +DV_MAX_RD_OUT: read bursts outstanding per port (experiments)
    if (!$value$plusargs("DV_MAX_RD_OUT=%d", max_rd_out)) max_rd_out = 16;
    frame = 64 * 1024;
    camera_setup(np, region);
    bring_up();
    if ($value$plusargs("DV_RH=%d", rh_mode)) begin
      env.fw.wr(elb_reg_pkg::ELB_REG_RHM_CTRL_OFFSET,
                (32'(1) << elb_reg_pkg::ELB_REG_RHM_CTRL_EN_LSB) |
                (32'(rh_mode != 0) << elb_reg_pkg::ELB_REG_RHM_CTRL_MODE_LSB) |
                (32'(1) << elb_reg_pkg::ELB_REG_RHM_CTRL_BLAST_LSB));
      note($sformatf(
           "activation counting on: %s, threshold and window at their reset values",
           (rh_mode != 0) ? "extra REF" : "victim refresh"
           ));
    end
    rate[0] = 4.0;
    rate[1] = 4.0;
    rate[2] = 3.2;
    rate[3] = 4.0;
    rate[4] = 2.4;
    rate[5] = 4.0;
    if (np < 6) begin
      rate[0] = 2.4;
      rate[1] = 2.4;
    end
    if (np >= 6) begin
      elb_traffic_raster isp_a, isp_b, disp, dsp;
      elb_traffic_block enc;
      elb_traffic_cpu   cpu;
      isp_a = new(env.cfg, 0, "isp_a", 1, region[0], 4096, 16, 4096);
      isp_b = new(env.cfg, 1, "isp_b", 1, region[1], 4096, 16, 4096);
      disp = new(env.cfg, 2, "display", 0, region[2], 4096, 16, 4096);
      disp.qos = 4'd15;
      enc = new(env.cfg, 3, "encoder", region[3], 4096, 16, 4096);
      cpu = new(env.cfg, 4, "cpu", region[4], frame);
      dsp = new(env.cfg, 5, "dsp", 0, region[5], 4096, 16, 4096);
      prof[0] = isp_a;
      prof[1] = isp_b;
      prof[2] = disp;
      prof[3] = enc;
      prof[4] = cpu;
      prof[5] = dsp;
      for (int unsigned p = 6; p < np; p++) prof[p] = null;
      // fill the read regions (display, encoder, CPU, DSP) through four ports in parallel
      fork
        env.fill(2, region[2], frame, 4096);
        env.fill(3, region[3], frame, 4096);
        env.fill(4, region[4], frame, 4096);
        env.fill(5, region[5], frame, 4096);
      join
    end else begin
      elb_traffic_raster isp_a, disp;
      isp_a   = new(env.cfg, 0, "isp_a", 1, region[0], 4096, 16, 4096);
      prof[0] = isp_a;
      if (np > 1) begin
        disp = new(env.cfg, 1, "display", 0, region[1], 4096, 16, 4096);
        disp.qos = 4'd15;
        prof[1] = disp;
        env.fill(1, region[1], frame, 4096);
      end
    end
    note("read regions filled; starting the mix");
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      if (prof[pp] == null) continue;
      prof[pp].id_lo = 0;
      prof[pp].id_hi = 3;
      env.axi[pp].max_rd_out = max_rd_out;
      env.axi[pp].max_wr_out = 8;
      env.axi[pp].set_backpressure(100, 100, 100);
      fork
        env.feed_rate(pp, prof[pp], 8, rate[pp]);
      join_none
    end
    window = env.perf.min_window();
    start_steady_window(0);
    if (rh_mode >= 0) rh_counts(rh_vic0, rh_xref0, rh_alarm0);
    env.wait_core(window);
    env.perf.stop();
    if (rh_mode >= 0) begin
      bit [31:0] vic, xref[2], alarm;
      longint unsigned slots;
      rh_counts(vic, xref, alarm);
      slots = 2 * longint'(vic - rh_vic0) + longint'(xref[0] - rh_xref0[0]) +
          longint'(xref[1] - rh_xref0[1]);
      note($sformatf(
           {
             "activation counting: %0d triggers, %0d victim pairs, %0d extra REF in the window; ",
             "%s %0d of %0d core cycles (%0.3f %%)"
           },
           alarm - rh_alarm0,
           vic - rh_vic0,
           (xref[0] - rh_xref0[0]) + (xref[1] - rh_xref0[1]),
           "mitigation row-slot cycles",
           slots,
           env.perf.cycles,
           100.0 * real'(slots) / real'(env.perf.cycles)
           ));
    end
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish();
    env.perf.report();
    check_window();
    for (int unsigned p = 0; p < np; p++) begin
      int unsigned l50, l90, l99, lmax;
      if (prof[p] == null) continue;
      l50  = elb_perf_mon::pct(env.perf.lat_port[p], 50);
      l90  = elb_perf_mon::pct(env.perf.lat_port[p], 90);
      l99  = elb_perf_mon::pct(env.perf.lat_port[p], 99);
      lmax = elb_perf_mon::pct(env.perf.lat_port[p], 100);
      $display("[perf]   port %0d %-8s offered %4.1f GB/s; read latency %s", p, prof[p].tag,
               rate[p], $sformatf("p50 %0d, p90 %0d, p99 %0d, max %0d core cycles", l50, l90, l99,
                                  lmax));
    end
    // With write CRC on (+DV_WR_CRC=1) the figure counts the data UIs only (the memory model's
    // DQ busy bit marks the 8 data UIs of a burst, not UI 8 and 9).
    if (np >= 6)
      require_target(str_if(
                     env.cfg.wr_crc,
                     "DQ utilization (data UIs), camera mix, write CRC on",
                     "DQ utilization, camera mix"
                     ), env.perf.dq_util(), 70.0, 1, "%");
    else
      note($sformatf(
           "DQ utilization %0.2f %% (reduced two-port mix; the 70 %% target is vision_main's)",
           env.perf.dq_util()
           ));
  endtask
endclass
