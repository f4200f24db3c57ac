// elb_test_port_reset_async: aresetn of one port alone, under traffic on every port, with its
// falling and rising edges swept over the core cycle (doc/units/port.rst, "Reset"). The port's
// core side is core_clk logic: the testbench top checks (env.port_edge_chk_on) that none of its
// core-side handshake signals (the core sides of the five async FIFOs, the split outputs, the
// requests and readies into the arbiter, the write-slot pool and the return buffer) changes
// between two core_clk edges, wherever the aresetn edge falls. For each port in turn and each
// offset of the sweep (every other offset per port with more than two ports): every port runs
// random traffic, the port is reset for 1 to 40 core cycles with both edges at that offset after
// a core_clk edge, the other ports' bursts all complete and check, and once everything is idle
// every write-data slot of the pool and every return-buffer entry of every port is free again
// (test probes of the pool's busy bits and the buffers' reservation bits: "Slots and
// return-buffer entries are all returned"); then the reset port works again.
class elb_test_port_reset_async extends elb_test_base;
  // Offsets (ps) of the aresetn edges after a core_clk rising edge: odd picoseconds, off every
  // clock edge of the testbench, over the whole 2,500 ps core cycle.
  int unsigned offs[8] = '{101, 413, 727, 1041, 1249, 1563, 1877, 2391};

  function new(elb_tb_env e);
    super.new(e, "port_reset_async");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  task start_random(bit [63:0] base, longint unsigned span, int unsigned n);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      automatic int unsigned pp = p;
      automatic elb_traffic_random g = new(env.cfg, pp, "random", base, span);
      g.rd_pct = 50;
      g.limit = n;
      g.max_beats = 16;
      env.feed_stop[pp] = 0;
      env.axi[pp].set_backpressure(70, 70, 80);
      fork
        env.feed(pp, g, 4);
      join_none
    end
  endtask

  // aresetn[p] falls off_ps after a core_clk edge, stays low for hold core cycles and rises
  // off_ps after a later edge.
  task reset_port_at(int unsigned p, int unsigned off_ps, int unsigned hold);
    env.axi[p].enabled = 0;
    @(posedge env.vif.core_clk);
    #(off_ps * 1ps);
    env.vif.aresetn[p] = 1'b0;
    env.axi[p].reset_port();
    repeat (hold) @(posedge env.vif.core_clk);
    #(off_ps * 1ps);
    env.vif.aresetn[p] = 1'b1;
    repeat (4) @(posedge env.vif.core_clk);
    env.axi[p].enabled = 1;
  endtask

  // Every write-data slot free and every return-buffer entry free (test probes).
  function void check_returned(string what);
    int unsigned busy;
    int unsigned resv;
    busy = env.slot_busy_n;
    check(busy == 0, $sformatf(
          "%s: %0d write-data slots still busy with every port idle", what, busy));
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      resv = env.rob_resv_n[p];
      check(resv == 0, $sformatf(
            "%s: %0d return-buffer entries of port %0d still reserved", what, resv, p));
    end
  endfunction

  virtual task run();
    bit [63:0] base;
    longint unsigned span;
    int unsigned np;
    int unsigned seen0;
    np = env.cfg.num_ports;
    bring_up();
    base = 64'h0004_0000;
    span = 8 * 1024;
    env.fill(0, base, span);
    env.port_edge_chk_on = 1;
    for (int unsigned rp = 0; rp < np; rp++) begin
      foreach (offs[k]) begin
        string what;
        int unsigned hold;
        // With more than two ports each port takes every other offset (alternating), so that
        // the sweep is covered twice over the ports in half the time.
        if (np > 2 && (k % 2) != (rp % 2)) continue;
        hold  = (k == 0) ? 1 : ((k == 1) ? 40 : $urandom_range(40, 2));
        what  = $sformatf("port %0d reset at %0d ps for %0d cycles", rp, offs[k], hold);
        seen0 = env.port_edge_seen;
        start_random(base, span, 40);
        env.wait_core(150 + $urandom_range(150));
        env.feed_stop[rp] = 1;
        reset_port_at(rp, offs[k], hold);
        // Granules of the dropped writes that are already in the write pool are performed
        // later; by the time every other port has drained, the pool holds none of them.
        wait fork;
        finish();
        env.model.settle_lost(now_ps());
        env.wait_core(200);
        check_returned(what);
        // The reset port works again.
        begin
          elb_traffic_random g = new(env.cfg, rp, "after_reset", base, span);
          g.limit = 12;
          g.max_beats = 16;
          env.feed_stop[rp] = 0;
          env.feed(rp, g, 4);
        end
        finish();
        env.wait_core(100);
        check_returned({what, ", traffic after the release"});
        note($sformatf(
             "%s: %0d core-side changes at core_clk edges during the reset",
             what,
             env.port_edge_seen - seen0
             ));
      end
    end
    env.port_edge_chk_on = 0;
    check(env.port_edge_seen > 0, "no core-side signal changed while a port was in reset");
    check(env.port_edge_bad == 0, $sformatf(
          "%0d core-side changes between core_clk edges in all", env.port_edge_bad));
  endtask
endclass
