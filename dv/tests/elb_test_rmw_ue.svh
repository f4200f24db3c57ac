// elb_test_rmw_ue: the requirements' race of an uncorrectable read inside a read-modify-write,
// which must never write back clean ECC. A window is filled with full writes (stored words
// clean by the testbench's SECDED), then:
// A. a double-bit error (random beat, data or check bits) is planted in four granules, which
//    then take partial writes from several ports: the stored code word of each is uncorrectable
//    on every beat and carries the poison pattern (decoded with the testbench's code, never
//    clean), B is OKAY (posted before the read), ECC_UE is set and the error log holds the first
//    granule's address, beat and syndrome;
// B. the double-bit error is planted in the cycles right after the partial write entered the
//    write pool, before its read-modify-write read reaches DRAM (checked on the issued read
//    command): the same outcome;
// C. a poisoned granule taking another partial write stays poisoned;
// D. a single-bit error under a partial write: the merged word is clean, with the corrected old
//    bytes and the new ones.
// Every granule is read back: SLVERR on every beat of A, B and C, the merged data of D.
class elb_test_rmw_ue extends elb_test_ecc_base;
  function new(elb_tb_env e);
    super.new(e, "rmw_ue");
  endfunction

  // Two different bits of a beat, data or check, and the syndrome they give together.
  function void two_bits(output int unsigned b1, output int unsigned b2, output bit [7:0] syn);
    b1 = rand_bit($urandom_range(3) == 0);
    do b2 = rand_bit($urandom_range(3) == 0); while (b2 == b1);
    syn = single_syndrome(b1) ^ single_syndrome(b2);
  endfunction

  // Core cycle of the first read column command of granule key k at or after cycle t0, or 0.
  function longint unsigned first_read(longint k, longint unsigned t0);
    foreach (env.col_key[i]) begin
      if (env.col_key[i] == k && !env.col_write[i] && env.col_cycle[i] >= t0)
        return env.col_cycle[i];
    end
    return 0;
  endfunction

  virtual task run();
    bit [63:0] base;
    int unsigned gb, np, n;
    int unsigned b1, b2, beat0;
    bit [7:0] syn, syn0;
    bit ue_at[int unsigned];
    elb_axi_txn rd[$];
    bit [31:0] c_rmw, c_rmw_ue, c_wb, c_drop;
    gb = env.cfg.gran_bytes;
    np = env.cfg.num_ports;
    n  = 12;
    bring_up();
    base = 64'h0007_0000;
    env.fill(0, base, n * gb);
    settle();
    for (int unsigned i = 0; i < n; i++) check_stored_clean(gaddr(base, i), "after the fill");
    clear_log();
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 0, "after the fill");

    // A: planted well before the partial write.
    beat0 = 0;
    syn0  = 0;
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned beat;
      beat = $urandom_range(7);
      two_bits(b1, b2, syn);
      if (i == 0) begin
        beat0 = beat;
        syn0  = syn;
      end
      plant(gaddr(base, i), beat, '{b1, b2});
      ue_at[i] = 1;
    end
    env.axi[0].push(partial_write(0, gaddr(base, 0), 8'h1));
    settle();
    check_log(gaddr(base, 0), 1, 8'd1 << beat0, syn0, "A, first read-modify-write read");
    for (int unsigned i = 1; i < 4; i++)
      env.axi[i%np].push(partial_write(i % np, gaddr(base, i), 8'(i)));
    settle();
    for (int unsigned i = 0; i < 4; i++) check_stored_poison(gaddr(base, i), "A");
    check_fault(elb_pkg::ELB_FLT_ECC_UE, 1, "A");

    // B: planted after the write entered the pool, before its read reached DRAM.
    env.rmw_log_on = 1;
    for (int unsigned i = 4; i < 8; i++) begin
      bit [63:0] ga;
      longint k;
      longint unsigned t_plant, t_rd;
      int unsigned w;
      bit seen;
      ga = gaddr(base, i);
      k  = env.sys_gkey(ga);
      env.rmw_log_reset();
      env.axi[i%np].push(partial_write(i % np, ga, 8'(i)));
      seen = 0;
      for (w = 0; w < 5000 && !seen; w++) begin
        env.wait_core(1);
        foreach (env.wins_key[j]) if (env.wins_key[j] == k && !env.wins_full[j]) seen = 1;
      end
      check(seen, $sformatf("B: partial write of granule %0h not seen entering the pool", ga));
      two_bits(b1, b2, syn);
      plant(ga, $urandom_range(7), '{b1, b2});
      t_plant = env.vif.core_cycle;
      settle();
      t_rd = first_read(k, 0);
      check(t_rd != 0, $sformatf("B: no read command of granule %0h (read-modify-write read)", ga));
      if (t_rd != 0 && t_rd <= t_plant) begin
        note($sformatf(
             "B: granule %0h: its read issued at cycle %0d, before the error was planted (%0d)",
             ga,
             t_rd,
             t_plant
             ));
        check_stored_clean(ga, "B, read before the plant");
      end else begin
        ue_at[i] = 1;
        check_stored_poison(ga, "B");
      end
    end
    env.rmw_log_on = 0;

    // C: a poisoned granule takes another partial write.
    for (int unsigned i = 0; i < 2; i++)
      env.axi[i%np].push(partial_write(i % np, gaddr(base, i), 8'(i)));
    settle();
    for (int unsigned i = 0; i < 2; i++) check_stored_poison(gaddr(base, i), "C");

    // D: a corrected read inside a read-modify-write: clean merged word.
    for (int unsigned i = 8; i < n; i++) begin
      plant(gaddr(base, i), $urandom_range(7), '{rand_bit($urandom_range(1))});
      env.axi[i%np].push(partial_write(i % np, gaddr(base, i), 8'(i)));
    end
    settle();
    for (int unsigned i = 8; i < n; i++) check_stored_clean(gaddr(base, i), "D");

    // Read back through the ports (data and responses by the scoreboard, SLVERR checked here).
    for (int unsigned i = 0; i < n; i++) begin
      elb_axi_txn r;
      r = burst(i % np, 0, gaddr(base, i), gb, 8'(i));
      rd.push_back(r);
      env.axi[i%np].push(r);
    end
    finish();
    foreach (rd[i]) begin
      bit all_err;
      all_err = 1;
      foreach (rd[i].rresp[j]) if (rd[i].rresp[j] != RESP_SLVERR) all_err = 0;
      if (ue_at.exists(i))
        check(all_err, $sformatf(
              "read-back of poisoned granule %0h: not SLVERR on every beat", gaddr(base, i)));
    end
    rmw_counts(c_rmw, c_rmw_ue, c_wb, c_drop);
    note($sformatf(
         "%0d granules poisoned by read-modify-write, %0d merged clean",
         ue_at.size(),
         n - ue_at.size()
         ));
    note($sformatf("RMW_CNT %0d, RMW_UE_CNT %0d", c_rmw, c_rmw_ue));
    // Merges: A 4, B 4, C 2, D 4; poisoned: A, the B ones planted before their read, C.
    check(c_rmw == 14, $sformatf("RMW_CNT %0d, expected 14 partial writes merged", c_rmw));
    check(c_rmw_ue == ue_at.size() + 2, $sformatf(
          "RMW_UE_CNT %0d, expected %0d poisoned merges", c_rmw_ue, ue_at.size() + 2));
  endtask
endclass
