// elb_test_wb_newer_write: a write-back of corrected data never overwrites a newer write
// (doc/units/ecc.rst, "Write-back of corrected data", "Newer write after the capture"; the
// architecture's ordering: a read whose AR follows a write's B returns that write's data).
// A. Port reads against port writes: for every spacing d of 0 to 40 core cycles and for three
//    port pairings (another port, the same port, a random pair), a fresh granule X of a filled
//    window gets one flipped data bit in DRAM; a 64-byte-granule read of X is pushed on port pr,
//    d core cycles later a whole-granule write of new data to X on port pw; after that write's B
//    a third port reads X (the scoreboard takes the expected data from the reference model: the
//    new write's), and once DRAM writes have stopped the stored word of X must be clean and hold
//    the new data. The measured AR-to-AW handshake distance of each trial is printed.
// B. The patrol scrubber against host writes: a row of 64 granules, one flipped data bit in each,
//    is scrubbed one read every 64 core cycles; granule k gets a whole-granule host write pushed
//    on a random port delta_k core cycles after the scrub read of granule k is offered, with
//    delta_k running over 0 to 63 in the first pass and over a random permutation of 0 to 63 in
//    the second (fresh flips before each). Every granule must then hold its host data: stored
//    clean (testbench SECDED) with the reference model's data, and read back by the ports.
class elb_test_wb_newer_write extends elb_test_ecc_base;
  int unsigned d_max = 40;
  int unsigned scrub_ivl = 64;
  int unsigned n_fail_a;
  int unsigned n_fail_b;

  function new(elb_tb_env e);
    super.new(e, "wb_newer_write");
  endfunction

  // Stored word of ga clean with the model's data; returns 0 (and fails) otherwise.
  task stored_ok(bit [63:0] ga, string what, output bit ok);
    elb_ref_secded::gran_dec_t r;
    bit [7:0] bytes[];
    bit [7:0] wr;
    string d;
    env.stored_class(ga, r, bytes, wr);
    d  = data_diff(ga, bytes);
    ok = (wr == 8'hFF) && (r.nz == 0) && (d == "");
    check(ok, $sformatf("%s: granule %0h stored %s %s", what, ga, env.secded().dec_str(r), d));
  endtask

  // One trial of part A on granule x: read on pr, write on pw d core cycles later, read on pc
  // after the write's B.
  task trial(bit [63:0] x, int unsigned pr, int unsigned pw, int unsigned pc, int unsigned d,
             int unsigned k, output int hs_dist);
    elb_axi_txn r, w, c;
    bit ok;
    int unsigned gb, n;
    gb = env.cfg.gran_bytes;
    plant(x, $urandom_range(7), '{rand_bit(0)});
    r = burst(pr, 0, x, gb, 8'(2 * k));
    w = burst(pw, 1, x, gb, 8'(2 * k + 1));
    env.axi[pr].push(r);
    env.wait_core(d);
    env.axi[pw].push(w);
    n = 0;
    while (w.t_done == 0 && n < 5000) begin
      env.wait_core(1);
      n++;
    end
    check(w.t_done != 0, $sformatf("A: trial %0d: no B for the write of granule %0h", k, x));
    c = burst(pc, 0, x, gb, 8'(2 * k + 2));
    env.axi[pc].push(c);
    settle(300, 20000);
    hs_dist = int'((longint'(w.t_addr) - longint'(r.t_addr)) / longint'(env.cfg.core_ps));
    stored_ok(x, $sformatf(
              "A: spacing %0d (AR to AW %0d core cycles), ports %0d/%0d", d, hs_dist, pr, pw), ok);
    if (!ok) n_fail_a++;
  endtask

  task port_part(bit [63:0] base);
    int unsigned np, gb, k, n_pair;
    string fails;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    n_pair = 3;
    env.fill(0, base, 64'((d_max + 1) * n_pair) * 64'(gb));
    settle();
    k = 0;
    fails = "";
    n_fail_a = 0;
    for (int unsigned d = 0; d <= d_max; d++) begin
      for (int unsigned m = 0; m < n_pair; m++) begin
        int unsigned pr, pw, pc;
        int hs;
        int unsigned f0;
        pr = $urandom_range(np - 1);
        case (m)
          0: pw = (pr + 1 + $urandom_range(np - 2)) % np;
          1: pw = pr;
          default: pw = $urandom_range(np - 1);
        endcase
        pc = (pw + 1) % np;
        f0 = n_fail_a;
        trial(gaddr(base, k), pr, pw, pc, d, k, hs);
        if (n_fail_a != f0) fails = {fails, $sformatf(" %0d(%0d)", d, hs)};
        k++;
      end
    end
    note($sformatf(
         "A: %0d trials, %0d with the newer write lost; spacings (AR to AW):%s", k, n_fail_a, fails
         ));
  endtask

  // One scrub pass of part B over g[] with host write delays dl[k] after the offer of read k.
  task scrub_pass(bit [63:0] g[$], int unsigned dl[$], string what);
    int unsigned np, gb, n;
    elb_axi_txn w[$];
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    foreach (g[i]) plant(g[i], $urandom_range(7), '{rand_bit(0)});
    foreach (g[i]) begin
      int unsigned p;
      p = $urandom_range(np - 1);
      w.push_back(burst(p, 1, g[i], gb, 8'(i)));
    end
    env.scrub_off_c.delete();
    env.scrub_take_c.delete();
    env.scrub_done_c.delete();
    env.scrub_free.delete();
    env.scrub_log_on = 1;
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_START_OFFSET, 32'(env.pack_addr(g[0])));
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_END_OFFSET, 32'(env.pack_addr(g[g.size()-1])));
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, scrub_ivl);
    foreach (g[i]) begin
      automatic int unsigned k = i;
      fork
        begin
          int unsigned t;
          t = 0;
          while (env.scrub_off_c.size() <= k && t < 64 * scrub_ivl + 20000) begin
            env.wait_core(1);
            t++;
          end
          env.wait_core(dl[k]);
          env.axi[w[k].port].push(w[k]);
        end
      join_none
    end
    wait fork;
    // Stop before the walk wraps (the last offer plus the longest delay has passed).
    env.fw.wr(elb_reg_pkg::ELB_REG_SCRUB_INTERVAL_OFFSET, 0);
    settle();
    env.scrub_log_on = 0;
    check(env.scrub_off_c.size() >= g.size(), $sformatf(
          "%s: %0d scrub reads offered for %0d granules", what, env.scrub_off_c.size(), g.size()));
    n = 0;
    foreach (g[i]) begin
      bit ok;
      stored_ok(g[i], $sformatf(
                "%s: granule %0d, host write %0d cycles after the scrub offer", what, i, dl[i]),
                ok);
      if (!ok) n++;
    end
    n_fail_b += n;
    note($sformatf("%s: %0d of %0d host writes overwritten by a scrub write-back", what, n, g.size()
         ));
  endtask

  virtual task run();
    bit [63:0] base;
    bit [63:0] g[$];
    int unsigned dl[$];
    int unsigned np, gb;
    bit [31:0] c_rmw, c_rmw_ue, c_wb, c_drop;
    np = env.cfg.num_ports;
    gb = env.cfg.gran_bytes;
    bring_up();
    // A: port reads racing port writes.
    base = 64'h0006_0000;
    port_part(base);
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    note($sformatf("A: WB_CNT %0d, WB_DROP_CNT %0d", c_wb, c_drop));
    // B: scrub reads racing host writes.
    for (int unsigned c = 0; c < 64; c++) g.push_back(sys_addr(0, 1, 1, 9, c));
    foreach (g[i]) env.axi[i%np].push(burst(i % np, 1, g[i], gb, 8'(i)));
    settle();
    n_fail_b = 0;
    for (int unsigned i = 0; i < 64; i++) dl.push_back(i);
    scrub_pass(g, dl, "B, first pass");
    dl.shuffle();
    scrub_pass(g, dl, "B, second pass");
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    note($sformatf("B: WB_CNT %0d, WB_DROP_CNT %0d", c_wb, c_drop));
    // Everything read back through the ports: the scoreboard checks the data.
    for (int unsigned i = 0; i < 64; i++) env.axi[i%np].push(burst(i % np, 0, g[i], gb));
    for (int unsigned i = 0; i < (d_max + 1) * 3; i++)
      env.axi[i%np].push(burst(i % np, 0, gaddr(base, i), gb));
    finish();
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 0, "end");
  endtask
endclass
