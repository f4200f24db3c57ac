// elb_test_display_latency: the display port at top QoS (AxQOS 15, class HIGH) reads a raster
// frame at its display rate while every other port saturates the channel without pacing: ISP
// raster writes, DSP raster reads, encoder 2D block reads and CPU 64-byte random reads, each with
// a deep queue and many bursts outstanding. Fails when the display port's worst read latency (AR
// handshake to the first R handshake, core cycles) is above the 250-cycle target of vision_main,
// with its percentiles and the channel's DQ utilization (which shows the load was there). The
// display port never backpressures R. Firmware settings as in cam_mix (camera_setup).
// Every beat of every port is checked. The window covers at least eight tREFI with refresh on and
// opens once the refresh of every rank is in steady state under the saturating load (with six
// ports: the first REF forced by the postponement limit issued).
// "One refresh excepted" (the requirement): the bound applies to the display reads that overlap
// no refresh of their rank, a read overlapping one when a REF of its rank was issued between its
// AR handshake and its first R beat or its AR handshake fell within tRFC after such a REF
// (elb_perf_mon); the worst latency over all reads and the number of reads excepted are printed
// beside it.
// With two ports (dashcam_lite) port 1 is the display and port 0 saturates with raster writes
// and reads; the 250-cycle target is vision_main's, the figure is printed as information.
class elb_test_display_latency extends elb_test_base;
  int unsigned window;  // core cycles: eight tREFI and a half
  real disp_gbps = 3.2;

  function new(elb_tb_env e);
    super.new(e, "display_latency");
  endfunction

  virtual task run();
    elb_traffic prof[DV_MAX_PORTS];
    bit [63:0] region[DV_MAX_PORTS];
    int unsigned np, frame, dp;
    int unsigned l50, l90, l99, lmax, lclean, n_exc;
    np = env.cfg.num_ports;
    frame = 64 * 1024;  // 16 lines of 4 KB: the encoder's 16-line blocks fit
    dp = (np >= 6) ? 2 : 1;
    camera_setup(np, region);
    bring_up();
    for (int unsigned p = 0; p < np; p++) prof[p] = null;
    if (np >= 6) begin
      elb_traffic_raster isp_a, isp_b, disp, dsp;
      elb_traffic_block enc;
      elb_traffic_cpu   cpu;
      isp_a = new(env.cfg, 0, "isp_a", 1, region[0], 4096, frame / 4096, 4096);
      isp_b = new(env.cfg, 1, "isp_b", 1, region[1], 4096, frame / 4096, 4096);
      disp = new(env.cfg, 2, "display", 0, region[2], 4096, frame / 4096, 4096);
      enc = new(env.cfg, 3, "encoder", region[3], 4096, frame / 4096, 4096);
      cpu = new(env.cfg, 4, "cpu", region[4], frame);
      dsp = new(env.cfg, 5, "dsp", 0, region[5], 4096, frame / 4096, 4096);
      prof[0] = isp_a;
      prof[1] = isp_b;
      prof[2] = disp;
      prof[3] = enc;
      prof[4] = cpu;
      prof[5] = dsp;
      fork
        env.fill(2, region[2], frame, 4096);
        env.fill(3, region[3], frame, 4096);
        env.fill(4, region[4], frame, 4096);
        env.fill(5, region[5], frame, 4096);
      join
    end else begin
      elb_traffic_random mix;
      elb_traffic_raster disp;
      disp = new(env.cfg, dp, "display", 0, region[dp], 4096, frame / 4096, 4096);
      prof[dp] = disp;
      env.fill(dp, region[dp], frame, 4096);
      env.fill(0, region[0], frame, 4096);
      mix = new(env.cfg, 0, "saturate", region[0], frame);
      mix.rd_pct = 50;
      mix.max_beats = 32;
      prof[0] = mix;
      disp_gbps = 1.6;
    end
    prof[dp].qos = 4'd15;
    note($sformatf(
         "display on port %0d at AxQOS 15, %0.1f GB/s; %0d ports saturating", dp, disp_gbps, np - 1
         ));
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      prof[pp].id_lo = 0;
      prof[pp].id_hi = 3;
      env.axi[pp].max_rd_out = 16;
      env.axi[pp].max_wr_out = 8;
      env.axi[pp].set_backpressure(100, 100, 100);
      fork
        if (pp == dp) env.feed_rate(pp, prof[pp], 8, disp_gbps);
        else env.feed(pp, prof[pp], 8);
      join_none
    end
    window = env.perf.min_window();
    // Five saturating ports push refresh to the postponement limit; the one saturating port of
    // two (dashcam_lite) leaves room for refreshes at their due time.
    start_steady_window(np >= 6);
    env.wait_core(window);
    env.perf.stop();
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(100000);
    env.perf.report();
    check_window();
    l50 = elb_perf_mon::pct(env.perf.lat_port[dp], 50);
    l90 = elb_perf_mon::pct(env.perf.lat_port[dp], 90);
    l99 = elb_perf_mon::pct(env.perf.lat_port[dp], 99);
    lmax = elb_perf_mon::pct(env.perf.lat_port[dp], 100);
    lclean = elb_perf_mon::pct(env.perf.lat_clean[dp], 100);
    n_exc = env.perf.lat_port[dp].size() - env.perf.lat_clean[dp].size();
    $display("[perf]   display port %0d: %0d reads, latency p50 %0d, p90 %0d, p99 %0d, max %0d %s",
             dp, env.perf.lat_port[dp].size(), l50, l90, l99, lmax, "core cycles");
    $display("[perf]   display port %0d: %0d reads overlap a refresh window (excepted); %s %0d",
             dp, n_exc, "worst of the others", lclean);
    if (env.perf.lat_port[dp].size() == 0) env.error("the display port completed no read");
    if (env.perf.lat_clean[dp].size() == 0) env.error("every display read overlapped a refresh");
    if (np >= 6)
      require_target("display worst read latency, five ports saturating, one refresh excepted",
                     real'(lclean), 250.0, 0, "core cycles", $sformatf(
                     "DQ utilization %0.1f %%; worst over all reads %0d (%0d reads excepted)",
                     env.perf.dq_util(),
                     lmax,
                     n_exc
                     ));
    else
      note($sformatf(
           "display worst read latency %0d core cycles, %0d over all reads (%s)",
           lclean,
           lmax,
           "the 250-cycle target is vision_main's"
           ));
  endtask
endclass
