// elb_test_display_latency_pw: the display latency requirement ("Display port at top QoS, with
// the other five ports saturating: worst read latency within 250 core cycles, one refresh
// excepted") under a background with partial and narrow writes. Port 0 is the display: 256-byte
// INCR raster reads at AxQOS 15 (class HIGH at the reset QOS_CLASS), four outstanding, R never
// backpressured. Ports 1 to 5 saturate without pacing: random reads and writes (half each) in
// one shared 4 MiB window at AxQOS 0, of the writes 10 % partial and 20 % narrow
// (elb_traffic_mixw), the window written before. Firmware: RD_HP_RESERVE 16, SCHED_DRAIN 16
// writes per run and a read wait of 64 cycles, SCHED_PROMOTE 512. The latency is the display
// read's from the AR handshake to the first R handshake (core cycles) over a window of at least
// eight tREFI opened once the refresh of every rank is in steady state, the reads that overlap
// a refresh of their rank excepted (elb_perf_mon); the test fails when the worst of the others
// is above 250 (six ports).
// With two ports (dashcam_lite) port 1 saturates with the same mix in 1 MiB and the figure is
// printed.
// Every beat of every port is checked.
class elb_test_display_latency_pw extends elb_test_base;
  function new(elb_tb_env e);
    super.new(e, "display_latency_pw");
  endfunction

  virtual task run();
    elb_traffic_raster disp;
    elb_traffic_mixw mix[DV_MAX_PORTS];
    bit [63:0] disp_base;
    bit [63:0] mix_base;
    longint unsigned mix_span;
    int unsigned np, frame, dp;
    np = env.cfg.num_ports;
    dp = 0;
    frame = 64 * 1024;
    disp_base = 64'h0010_0000;
    mix_base = 64'h0040_0000;
    // dashcam_lite's one saturating port would take most of the watchdog to write 4 MiB.
    mix_span = (np >= 6) ? 4 * 1024 * 1024 : 1024 * 1024;
    bring_up_display_qos();
    env.fill(dp, disp_base, frame, 4096);
    // The shared window is written first, split over the saturating ports, so that every read
    // beat is checked and every partial write merges into known data.
    begin
      longint unsigned part;
      part = ((mix_span / (np - 1)) / 4096) * 4096;
      for (int unsigned p = 1; p < np; p++) begin
        automatic int unsigned pp = p;
        automatic bit [63:0] a = mix_base + 64'((p - 1) * part);
        automatic longint unsigned n = (p == np - 1) ? mix_span - (np - 2) * part : part;
        fork
          env.fill(pp, a, n, 4096);
        join_none
      end
      wait fork;
    end
    disp = new(env.cfg, dp, "display", 0, disp_base, 4096, frame / 4096, 4096);
    disp.burst_bytes = 256;
    disp.qos = 4'd15;
    disp.id_lo = 0;
    disp.id_hi = 3;
    env.axi[dp].max_rd_out = 4;
    env.axi[dp].set_backpressure(100, 100, 100);
    note($sformatf(
         "display on port %0d at AxQOS 15, four reads outstanding; %0d ports %s",
         dp,
         np - 1,
         "saturating with 10 % partial and 20 % narrow writes"
         ));
    fork
      env.feed(dp, disp, 4);
    join_none
    for (int unsigned p = 1; p < np; p++) begin
      automatic int unsigned pp = p;
      mix[pp] = new(env.cfg, pp, "saturate", mix_base, mix_span);
      mix[pp].rd_pct = 50;
      mix[pp].qos = 4'd0;
      mix[pp].id_lo = 0;
      mix[pp].id_hi = 3;
      env.axi[pp].max_rd_out = 16;
      env.axi[pp].max_wr_out = 8;
      env.axi[pp].set_backpressure(100, 100, 100);
      fork
        env.feed(pp, mix[pp], 8);
      join_none
    end
    // Random row-miss traffic with read-modify-writes leaves the channel at about 70 % DQ: a
    // rank's refresh need not reach the postponement limit under it (seen at vision_main: one
    // rank without a forced REF in 32 tREFI), so the steady-state rule of a non-saturating load
    // opens the window.
    start_steady_window(0);
    env.wait_core(env.perf.min_window());
    env.perf.stop();
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    finish(100000);
    env.perf.report();
    check_window();
    check_display_latency(dp,
                          "display worst read latency, five ports saturating with partial writes");
  endtask
endclass
