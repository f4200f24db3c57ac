// elb_test_rmw_mix: read-modify-write under a mix. Every port sends random partial writes (a
// part of a granule, random strobes), full writes and reads to a small set of granules (16, in
// four banks of two bank groups) with random R and B backpressure and W valid gaps, so that
// read-modify-writes of one granule queue behind each other and behind full writes and reads
// of other ports; every R beat is checked against the reference model's merge, and at the end
// every stored code word is clean by the testbench's SECDED and holds the model's data. Before
// the mix, two measurements with idle queues and open rows (other granules of the same rows):
// - latency of one read-modify-write: write-pool insertion of the partial write to its merged
//   write's column grant (one cycle before its issue), against the specification's estimate of
//   26 core cycles;
// - rate: 32 partial writes to distinct granules of four open rows from every port, cycles
//   from the first insertion to the last merged grant per read-modify-write, against the
//   specification's bound of one read-modify-write per 6.5 core cycles with four in flight.
// Both bounds are the specification's for vision_main (checked there; dashcam_lite prints them).
class elb_test_rmw_mix extends elb_test_ecc_base;
  int unsigned n_bursts = 120;

  function new(elb_tb_env e);
    super.new(e, "rmw_mix");
  endfunction

  // Granules of four banks (BG 0 and 1, BA 0 and 1), one row each: `per_bank` granule columns
  // per bank from column `c0` on (the mix uses 4, the rate measurement 8 others).
  function void granule_set(int unsigned c0, int unsigned per_bank, ref bit [63:0] g[$]);
    g.delete();
    for (int unsigned c = 0; c < per_bank; c++) begin
      for (int unsigned bg = 0; bg < 2; bg++) begin
        for (int unsigned ba = 0; ba < 2; ba++) g.push_back(sys_addr(0, bg, ba, 9 + ba, c0 + c));
      end
    end
  endfunction

  // Merged-write grant cycles of the partial writes logged since the last reset: for each
  // partial insertion of key k, the first write column issue of k after it, minus one.
  function void rmw_latencies(ref longint unsigned lat[$], output longint unsigned t_first,
                              output longint unsigned t_last);
    lat.delete();
    t_first = 0;
    t_last  = 0;
    foreach (env.wins_key[i]) begin
      if (env.wins_full[i]) continue;
      if (t_first == 0) t_first = env.wins_cycle[i];
      foreach (env.col_key[j]) begin
        if (env.col_write[j] && env.col_key[j] == env.wins_key[i] &&
            env.col_cycle[j] > env.wins_cycle[i]) begin
          lat.push_back(env.col_cycle[j] - 1 - env.wins_cycle[i]);
          if (env.col_cycle[j] - 1 > t_last) t_last = env.col_cycle[j] - 1;
          break;
        end
      end
    end
  endfunction

  virtual task run();
    bit [63:0] g [$];
    bit [63:0] g2[$];
    int unsigned np, gb, n_part, n_full, n_rmw;
    bit [31:0] c_rmw, c_rmw_ue, c_wb, c_drop;
    longint unsigned lat[$];
    longint unsigned t_first, t_last;
    real per_rmw;
    bit  main_cfg;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    main_cfg = (env.cfg.name == "vision_main");
    bring_up();
    granule_set(0, 4, g);
    granule_set(16, 8, g2);
    foreach (g[i]) env.axi[0].push(burst(0, 1, g[i], gb, 8'(i)));
    foreach (g2[i]) env.axi[0].push(burst(0, 1, g2[i], gb, 8'(i)));
    settle();
    foreach (g[i]) check_stored_clean(g[i], "after the fill");

    // Latency of one read-modify-write to an open row with idle queues.
    env.rmw_log_on = 1;
    n_rmw = 0;
    env.axi[0].push(burst(0, 0, g[1], gb));
    finish();
    env.rmw_log_reset();
    env.axi[0].push(partial_write(0, g[2], 8'h1));
    settle();
    rmw_latencies(lat, t_first, t_last);
    n_rmw++;
    check(lat.size() == 1, $sformatf(
          "latency: %0d merged writes found for 1 partial write", lat.size()));
    if (lat.size() == 1) begin
      note($sformatf(
           {
             "read-modify-write latency (insertion to merged write grant): %0d core ",
             "cycles (specification: about 26 in vision_main) %s"
           },
           lat[0],
           str_if(
               lat[0] > 26, "MISS", ""
           )
           ));
      if (main_cfg)
        check(lat[0] <= 26, $sformatf("read-modify-write latency %0d above 26 core cycles", lat[0]
              ));
    end

    // Rate: 32 partial writes to distinct granules of the four open rows.
    foreach (g[i]) if (i < 4) env.axi[0].push(burst(0, 0, g[i], gb));
    finish();
    env.rmw_log_reset();
    foreach (g2[i]) env.axi[i%np].push(partial_write(i % np, g2[i], 8'(i)));
    settle();
    rmw_latencies(lat, t_first, t_last);
    n_rmw += g2.size();
    check(lat.size() == 32, $sformatf(
          "rate: %0d merged writes found for 32 partial writes", lat.size()));
    per_rmw = real'(t_last - t_first) / 32.0;
    note($sformatf(
         {
           "read-modify-write rate: 32 in %0d core cycles, %0.2f cycles each ",
           "(specification: one per 6.5 cycles with four in flight) %s"
         },
         t_last - t_first,
         per_rmw,
         str_if(
             per_rmw > 6.5, "MISS", ""
         )
         ));
    if (main_cfg)
      check(per_rmw <= 6.5, $sformatf("read-modify-write rate %0.2f cycles each, above 6.5", per_rmw
            ));
    // Mix under backpressure.
    env.rmw_log_reset();
    for (int unsigned p = 0; p < np; p++) begin
      env.axi[p].max_wr_out = 1 + $urandom_range(7);
      env.axi[p].max_rd_out = 1 + $urandom_range(7);
      env.axi[p].set_backpressure(30 + $urandom_range(60), 30 + $urandom_range(60),
                                  50 + $urandom_range(50));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        for (int unsigned k = 0; k < n_bursts; k++) begin
          bit [63:0] a;
          int unsigned r;
          a = g[$urandom_range(g.size()-1)];
          r = $urandom_range(99);
          while (env.axi[pp].pending() >= 4) env.wait_core(1);
          if (r < 45) env.axi[pp].push(partial_write(pp, a, 8'($urandom_range(3))));
          else if (r < 65) env.axi[pp].push(burst(pp, 1, a, gb, 8'($urandom_range(3))));
          else env.axi[pp].push(burst(pp, 0, a, gb, 8'($urandom_range(3))));
        end
      join_none
    end
    wait fork;
    settle();
    n_part = 0;
    n_full = 0;
    foreach (env.wins_full[i]) begin
      if (env.wins_full[i]) n_full++;
      else n_part++;
    end
    note($sformatf(
         "mix: %0d partial (read-modify-write) and %0d full write granules in %0d ports",
         n_part,
         n_full,
         np
         ));
    check(n_part > 0, "mix: no partial write granule entered the write pool");
    n_rmw += n_part;
    for (int unsigned p = 0; p < np; p++) env.axi[p].set_backpressure(100, 100, 100);
    foreach (g[i]) check_stored_clean(g[i], "after the mix");

    env.rmw_log_on = 0;
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    note($sformatf(
         "RMW_CNT %0d (partial write granules %0d), RMW_UE_CNT %0d", c_rmw, n_rmw, c_rmw_ue));
    check(c_rmw == n_rmw && c_rmw_ue == 0, $sformatf(
          "RMW_CNT %0d, RMW_UE_CNT %0d for %0d partial write granules and no error",
          c_rmw,
          c_rmw_ue,
          n_rmw
          ));
    foreach (g2[i]) check_stored_clean(g2[i], "after the rate measurement");
    // Read everything back.
    foreach (g[i]) env.axi[i%np].push(burst(i % np, 0, g[i], gb));
    foreach (g2[i]) env.axi[i%np].push(burst(i % np, 0, g2[i], gb));
    finish();
  endtask
endclass
