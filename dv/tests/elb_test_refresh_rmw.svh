// elb_test_refresh_rmw: the race of a refresh deadline landing in the middle of a
// read-modify-write on the same bank. Every port keeps one bank of rank 0 busy with partial
// writes (read-modify-writes: the internal read of the granule, the merge, the merged write)
// and full writes of one row, back to back, with no port reads during the phase, so that every
// read command of that bank is a read-modify-write read. The postponement limit is P = 1: every
// refresh is urgent the moment it falls due, so it lands at its deadline in the middle of the
// bank's traffic and must stop it, precharge and refresh between the read and the write of a
// read-modify-write (the lock is on the address, not the bank). Checks: the owed count of rank 0
// reaches P at some REF and never exceeds it (own model of the debt rule, as in test refresh), at
// least one REF falls between a read-modify-write read of the busy bank and the merged write of
// its granule, every stored code word of the row is clean by the testbench's SECDED and holds the
// model's data at the end, every beat of the read-back is checked by the scoreboard and every
// timing parameter by the device model (refresh_interval on).
class elb_test_refresh_rmw extends elb_test_ecc_base;
  int unsigned post_lim  = 1;
  int unsigned intervals = 8;

  function new(elb_tb_env e);
    super.new(e, "refresh_rmw");
  endfunction

  // Granule addresses of one bank and row of rank 0, from the programmed address map.
  function void bank_addrs(int unsigned want_bank, int unsigned want_row, int unsigned n,
                           ref bit [63:0] a[$]);
    a.delete();
    for (longint unsigned i = 0; i < 64'd1 << 22 && a.size() < n; i++) begin
      bit [63:0] x;
      int unsigned rk, bg, ba, row, col;
      x = 64'(i) * 64'(env.cfg.gran_bytes);
      env.cfg.dram_addr(x, rk, bg, ba, row, col);
      if (rk == 0 && env.cfg.flat_bank(x) == want_bank && row == want_row) a.push_back(x);
    end
  endfunction

  virtual task run();
    bit [63:0] hot[$];
    longint unsigned refi, t_init, t_start, t_stop;
    longint unsigned refs[$];
    int unsigned np;
    int o, o_max, o_at_ref_max, k;
    longint unsigned te;
    int unsigned n_between;
    np = env.cfg.num_ports;
    refi = longint'(env.cfg.tm.refi) >> $clog2(env.cfg.hw.dfi_ratio);
    env.refresh_check = 1;
    env.mlog.on = 1;
    env.mlog.kinds |= (32'(1) << elb_dfi_ev::EV_WR) | (32'(1) << elb_dfi_ev::EV_WRA);
    env.cfg.ref_postpone = post_lim;
    env.cfg.ref_pullin_idle = 0;
    bring_up();
    // The DRAM owes refreshes from the ZQCL of init, training or not.
    t_init = env.mlog.last(elb_dfi_ev::EV_ZQCL);
    check(t_init != 0, "no ZQCL of init in the DFI log");
    bank_addrs(5, 3, 32, hot);
    check(hot.size() == 32, "the address map gives too few granules of bank 5, row 3");
    foreach (hot[i]) env.axi[0].push(burst(0, 1, hot[i], env.cfg.gran_bytes, 8'(i)));
    finish(100000);
    settle();
    foreach (hot[i]) check_stored_clean(hot[i], "after the fill");
    // Every port: back-to-back partial writes (three in four) and full writes of the hot row,
    // full writes in bursts of one to four granules that are consecutive in the system address,
    // so that the bank never falls quiet.
    env.rmw_log_on = 1;
    env.rmw_log_reset();
    t_start = env.vif.core_cycle;
    for (int unsigned p = 0; p < np; p++) begin
      env.axi[p].max_wr_out = 8;
      env.axi[p].max_rd_out = 16;
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        while (env.vif.core_cycle < t_start + refi * intervals) begin
          while (env.axi[pp].pending() < 8) begin
            int unsigned i, n;
            i = $urandom_range(hot.size() - 1);
            if ($urandom_range(3) != 0) begin
              env.axi[pp].push(partial_write(pp, hot[i], 8'($urandom_range(3))));
              continue;
            end
            n = 1;
            while (n < 4 && i + n < hot.size() && hot[i+n] == hot[i] + 64'(n * env.cfg.gran_bytes))
            n++;
            n = $urandom_range(n, 1);
            env.axi[pp].push(burst(pp, 1, hot[i], n * env.cfg.gran_bytes, 8'($urandom_range(3))));
          end
          env.wait_core(1);
        end
      join_none
    end
    wait fork;
    settle(300, 200000);
    t_stop = env.vif.core_cycle;
    env.mlog.on = 0;
    env.rmw_log_on = 0;

    // Debt rule of rank 0 (first expiry one tREFI after init-done; expiries counted before a
    // REF of the same cycle, the late side for the upper bound).
    env.mlog.times(0, elb_dfi_ev::EV_REF, t_init, t_stop, refs);
    o = 0;
    o_max = 0;
    o_at_ref_max = 0;
    te = t_init + refi + 4;
    k = 0;
    while (k < refs.size() || te < t_stop) begin
      if (k >= refs.size() || (te < t_stop && te <= refs[k])) begin
        o++;
        te += refi;
      end else begin
        if (o > o_at_ref_max) o_at_ref_max = o;
        o--;
        k++;
      end
      if (o > o_max) o_max = o;
    end
    note($sformatf(
         "rank 0: %0d REF, owed count at most %0d, at a REF at most %0d (P %0d)",
         refs.size(),
         o_max,
         o_at_ref_max,
         post_lim
         ));
    check(refs.size() > 0, "no REF to rank 0");
    check(o_max <= int'(post_lim), $sformatf(
          "rank 0: owed count reached %0d, above the postponement limit %0d", o_max, post_lim));
    check(
        o_at_ref_max >= int'(post_lim), $sformatf(
        "rank 0: no refresh was pushed to its limit (owed count at a REF at most %0d)", o_at_ref_max
        ));
    // REFs landing inside a read-modify-write of the hot bank: between a read of a hot granule
    // (every read of the phase is a read-modify-write read) and the next write column command
    // of that granule (its merged write).
    n_between = 0;
    foreach (env.col_key[i]) begin
      longint unsigned t_rd, t_wr;
      if (env.col_write[i]) continue;
      t_rd = env.col_cycle[i];
      t_wr = 0;
      for (int j = i + 1; j < env.col_key.size(); j++) begin
        if (env.col_write[j] && env.col_key[j] == env.col_key[i]) begin
          t_wr = env.col_cycle[j];
          break;
        end
      end
      if (t_wr == 0) continue;
      foreach (refs[r]) if (refs[r] > t_rd && refs[r] < t_wr) n_between++;
    end
    note($sformatf(
         "%0d REF inside a read-modify-write of the busy bank (%0d column commands)",
         n_between,
         env.col_key.size()
         ));
    check(n_between > 0, "no REF fell between a read-modify-write read and its merged write");
    foreach (hot[i]) check_stored_clean(hot[i], "after the traffic");
    foreach (hot[i]) env.axi[i%np].push(burst(i % np, 0, hot[i], env.cfg.gran_bytes, 8'(i)));
    finish();
  endtask
endclass
