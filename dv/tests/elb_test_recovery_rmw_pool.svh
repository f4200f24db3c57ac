// elb_test_recovery_rmw_pool: recovery start from an uncorrectable stop that loses a
// read-modify-write read while port reads of its granule fill the read pool (transaction
// scheduler specification, "Read-pool insertion slot" and "Read-modify-write", "Lost RMW read";
// safety monitor specification, "Replay sequence", step 7; init unit specification, "Second
// start"). CA parity on, RD_HP_RESERVE 0 (no read entry held back for high-class reads).
// Four partial writes of distinct granules of one row wait in the write pool while their rank
// leaves self-refresh (SR_IDLE, then the writes' demand: tXS / tXSDLL hold their
// read-modify-write reads in the read pool): three first, then the fourth (the target), and
// after the target's insertion rd_pool + 8 one-granule port reads of the target granule from
// every port, which wait for the unmerged write (RAW) and take every read entry they can. The
// CA parity error goes on the next read of the target granule, its read-modify-write read
// (REPLAY_CTRL.EN = 0): the stop loses it and the write requests it again. Checks at the stop:
// CA_PAR_UE, fault_ue, one ALERT_n pulse, no CA_PAR_CE, REPLAY_STATUS.STOPPED; the errant read
// is the target's read-modify-write read; at least rd_pool - 1 port reads of the target granule
// wait in the pool (the case reaches its subject) and at most rd_pool - 1 (the last entry is
// kept while the write is unmerged); the lost read is requested again and waits in the pool
// (RMW_STATUS.WAIT); without the kept entry the port reads would hold every entry, the read
// could never enter and nothing would issue after the start. Then software disables the ports, writes INIT_CTRL.START, waits for the
// training-done interrupt and enables the ports again. After the start: the pools drain and
// every burst is answered within the bound of elb_test_recovery_rmw (one row cycle and one
// read-modify-write per queued granule), with the progress watchdog of that test (no column
// command, R beat or B for the longest maintenance pause with work left fails); every write
// queued at the start issues after the init, the target's among them; the target's
// read-modify-write read issues again after the init and before the target's write; every port
// read of the target granule with a column command issues after that write (one inserted after
// the merge may be forwarded from the merged slot). Data: the DRAM contents are lost at the
// start, so only the target write's strobed bytes are defined: every beat of those reads
// answers OKAY with the strobed bytes of the write, or SLVERR when a merge of an uncorrectable
// read (poison, RMW_UE_CNT) was counted; the other bytes are not checked. Then random traffic
// over a new window passes the scoreboard.
class elb_test_recovery_rmw_pool extends elb_test_recovery_rmw;
  localparam int unsigned NPART = 4;  // partial writes of the case (ELB_RMW_MAX)

  function new(elb_tb_env e);
    super.new(e);
    name = "recovery_rmw_pool";
  endfunction

  // Waits until the log of write-pool insertions holds n partial writes; ok = 0 after
  // max_cycles.
  task wait_partial_ins(int unsigned n, int unsigned max_cycles, output bit ok);
    int unsigned k, c;
    ok = 0;
    for (k = 0; k < max_cycles && !ok; k++) begin
      env.wait_core(1);
      c = 0;
      foreach (env.wins_full[i]) if (!env.wins_full[i]) c++;
      ok = (c >= n);
    end
  endtask

  task pool_case(string what, output bit ok);
    bit [63:0] ga[NPART];
    longint gk[NPART];
    elb_axi_txn wr[NPART];
    elb_axi_txn rds[$];
    bit [63:0] lo, hi;
    bit [31:0] st, sched, rmw, ue0, ue1;
    int unsigned np, gb, nrd, nsre0, n_alert, n_ue, n_ce, n_inj, n_q, n_part, k_t;
    int unsigned n_in, n_out, n_bad, n_chk, n_slv, n_rmw_pre, n_rmw_post;
    longint unsigned e, t_stop, t_start, t_wr, t0, t_rmw;
    longint kt;
    bit seen;
    np  = env.cfg.num_ports;
    gb  = env.cfg.gran_bytes;
    k_t = NPART - 1;
    ok  = 0;
    // Four granules of one row of rank 0, bank group 0, bank 1, columns 8 to 11.
    for (int unsigned i = 0; i < NPART; i++) begin
      ga[i] = env.cfg.sys_addr(0, 0, 1, 'h123, 8 + i);
      gk[i] = env.sys_gkey(ga[i]);
    end
    kt = gk[k_t];
    lo = ga[0];
    hi = ga[0] + 64'(gb);
    foreach (ga[i]) begin
      if (ga[i] < lo) lo = ga[i];
      if (ga[i] + 64'(gb) > hi) hi = ga[i] + 64'(gb);
    end
    // The granules are written first (a read-modify-write read of a never-written granule
    // would be uncorrectable), then declared lost to the reference model: the start loses them.
    foreach (ga[i]) env.axi[0].push(burst(0, 1, ga[i], gb, 8'h1));
    finish();
    env.model.lose_window(lo, hi - lo);
    clear_faults(32'hFFFF_FFFF);
    env.wait_core(8);
    check(!env.vif.fault_ue && !env.vif.fault_ce, $sformatf(
          "%s: fault outputs high before the case", what));
    wr_reg(REG_REPLAY_CTRL, 32'h0 | (32'(3) << 4));
    rd_reg(elb_reg_pkg::ELB_REG_RMW_UE_CNT_OFFSET, ue0);
    env.rmw_log_reset();
    env.rmw_log_on = 1;
    env.ins_cycle.delete();
    env.ins_port.delete();
    env.ins_id.delete();
    env.ins_key.delete();
    env.ins_log_on = 1;
    stop_txns.delete();
    // Rank 0 into self-refresh on the idle timer; the timer stays set until the stop (its clear
    // wakes a rank that entered on it).
    nsre0 = env.n_sre[0];
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 64);
    seen = 0;
    for (int unsigned k = 0; k < 3 * cyc(env.cfg.tm.refi) + 4000 && !seen; k++) begin
      env.wait_core(1);
      seen = env.n_sre[0] > nsre0;
    end
    env.wait_core(16);
    rd_reg(elb_reg_pkg::ELB_REG_PWR_STATUS_OFFSET, st);
    note($sformatf(
         "%s: rank 0 in self-refresh: %0d SRE, PWR_STATUS %08h, CKE %0d",
         what,
         env.n_sre[0] - nsre0,
         st,
         env.cke[0]
         ));
    if (!seen || st[elb_reg_pkg::ELB_REG_PWR_STATUS_RANK0_LSB+:3] != 3'd5) begin
      wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      env.error($sformatf(
                "%s: rank 0 not in self-refresh on SR_IDLE (%0d SRE, PWR_STATUS %08h)",
                what,
                env.n_sre[0] - nsre0,
                st
                ));
      return;
    end
    // The parity error goes on the next read of the target granule: its read-modify-write read
    // (port reads of the granule come after the write and wait for it).
    n_alert = env.alert_fall_q.size();
    n_ue = env.fault_ue_rise_q.size();
    n_ce = env.fault_ce_rise_q.size();
    n_inj = env.par_inj_q.size();
    env.inject_parity_rd(kt);
    // Three partial writes, then the target: its read-modify-write read is the youngest.
    for (int unsigned i = 0; i < NPART; i++) begin
      wr[i] = burst(0, 1, ga[i], gb, 8'(i));
      wr[i].strb[0][0] = 1'b0;
      if (i == k_t) wr[i].strb[wr[i].beats()-1][env.cfg.bus_bytes-1] = 1'b0;
    end
    for (int unsigned i = 0; i < k_t; i++) begin
      stop_txns.push_back(wr[i]);
      env.axi[0].push(wr[i]);
    end
    wait_partial_ins(k_t, 2000, seen);
    if (seen) begin
      env.wait_core(16);
      stop_txns.push_back(wr[k_t]);
      env.axi[0].push(wr[k_t]);
      wait_partial_ins(NPART, 2000, seen);
    end
    if (!seen) begin
      wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
      env.error($sformatf("%s: the partial writes were not inserted into the write pool", what));
      return;
    end
    t_wr = 0;
    foreach (env.wins_cycle[i])
      if (env.wins_key[i] == kt && !env.wins_full[i]) t_wr = env.wins_cycle[i];
    // Port reads of the target granule from every port, inserted after the target write.
    nrd = env.cfg.hw.rd_pool + 8;
    for (int unsigned p = 0; p < np; p++) env.axi[p].max_rd_out = nrd / np + 1;
    for (int unsigned i = 0; i < nrd; i++) begin
      elb_axi_txn r;
      r = burst(i % np, 0, ga[k_t], gb, 8'(i / np));
      rds.push_back(r);
      stop_txns.push_back(r);
      env.axi[i%np].push(r);
    end
    wait_ue_stop(what, n_alert, ok);
    if (!ok) return;
    wr_reg(elb_reg_pkg::ELB_REG_SR_IDLE_OFFSET, 0);
    check_ue_stop(what, n_alert, 1, n_ue, n_ce);
    t_stop = (env.fault_ue_rise_q.size() > n_ue) ? env.fault_ue_rise_q[n_ue] : env.vif.core_cycle;
    // The errant command: the target's read-modify-write read.
    e = 0;
    check(env.par_inj_q.size() > n_inj, $sformatf(
          "%s: the memory model reports no injected parity error", what));
    if (env.par_inj_q.size() > n_inj) e = env.par_inj_q[n_inj];
    n_rmw_pre = 0;
    t_rmw = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_write[i] || env.col_key[i] != kt || env.col_cycle[i] > t_stop) continue;
      if (env.col_src[i] == int'(elb_pkg::ELB_SRC_RMW)) begin
        n_rmw_pre++;
        t_rmw = env.col_cycle[i];
      end else
        env.error($sformatf(
                  "%s: a port read of the target granule %0h issued at %0d before the stop %s",
                  what,
                  kt,
                  env.col_cycle[i],
                  "(it waits for the unmerged write)"
                  ));
    end
    check(n_rmw_pre == 1, $sformatf(
          "%s: %0d read-modify-write reads of the target granule %0h issued before the stop, 1 %s",
          what,
          n_rmw_pre,
          kt,
          "expected"
          ));
    // The case's first column commands (all before the stop), for the log.
    foreach (env.col_cycle[i])
      if (i < 24)
        note($sformatf(
             "%s: column command %0d at %0d: %s key %0h src %0d port %0d",
             what,
             i,
             env.col_cycle[i],
             env.col_write[i] ? "WR" : "RD",
             env.col_key[i],
             env.col_src[i],
             env.col_port[i]
             ));
    // Port reads of the target granule in the pool at the stop: every one inserted after the
    // target write (none issues before its merge).
    n_in = 0;
    foreach (env.ins_cycle[i])
      if (env.ins_key[i] == kt && env.ins_cycle[i] > t_wr && env.ins_cycle[i] <= t_stop) n_in++;
    note($sformatf(
         {
           "%s: errant command at %0d (target read-modify-write read at %0d), stop at %0d; ",
           "%0d port reads of the target granule in the read pool of %0d entries"
         },
         what,
         e,
         t_rmw,
         t_stop,
         n_in,
         env.cfg.hw.rd_pool
         ));
    check(n_in + 1 >= env.cfg.hw.rd_pool, $sformatf(
          "%s: %0d port reads of the target granule in the pool at the stop, below %0d %s",
          what,
          n_in,
          env.cfg.hw.rd_pool - 1,
          "(the case does not fill the read pool)"
          ));
    check(n_in < env.cfg.hw.rd_pool, $sformatf(
          "%s: %0d port reads waiting for an unmerged partial write hold every read entry %s",
          what,
          n_in,
          "(the last entry is kept for a read-modify-write read)"
          ));
    // The lost read is requested again and waits in the read pool while issue is stopped.
    env.wait_core(500);
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    rd_reg(elb_reg_pkg::ELB_REG_RMW_STATUS_OFFSET, rmw);
    note($sformatf("%s: stopped with SCHED_STATUS %08h, RMW_STATUS %08h", what, sched, rmw));
    check(rmw[elb_reg_pkg::ELB_REG_RMW_STATUS_WAIT_LSB+:7] != 0, $sformatf(
          "%s: RMW_STATUS %08h, SCHED_STATUS %08h at the stop: %s",
          what,
          rmw,
          sched,
          "the lost read-modify-write read is not waiting in the read pool"
          ));
    recovery_init(what, 0, t_start, ok);
    if (!ok) return;
    rd_reg(elb_reg_pkg::ELB_REG_SCHED_STATUS_OFFSET, sched);
    t0 = drain_bound(open_granules(sched));
    drain_after_start(what, t0, ok);
    env.allow_unknown_beats += nrd * (gb / env.cfg.bus_bytes);
    check_queued_writes(what, t_start, kt, n_q, n_part);
    check(n_part > 0, $sformatf("%s: no read-modify-write queued at the start", what));
    if (!ok) return;
    // After the init: the target's read-modify-write read, then its write, then every port read
    // of the granule.
    n_rmw_post = 0;
    t_rmw = 0;
    t_wr = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_key[i] != kt || env.col_cycle[i] <= t_start) continue;
      if (env.col_write[i]) begin
        if (t_wr == 0) t_wr = env.col_cycle[i];
      end else if (env.col_src[i] == int'(elb_pkg::ELB_SRC_RMW)) begin
        n_rmw_post++;
        if (t_rmw == 0) t_rmw = env.col_cycle[i];
      end
    end
    check(n_rmw_post == 1 && t_wr != 0 && t_rmw < t_wr, $sformatf(
          "%s: after the init %0d read-modify-write reads of the target granule (first at %0d), %s",
          what,
          n_rmw_post,
          t_rmw,
          $sformatf(
              "its write at %0d", t_wr
          )
          ));
    n_out = 0;
    foreach (env.col_cycle[i]) begin
      if (env.col_write[i] || env.col_key[i] != kt || env.col_src[i] != int'(elb_pkg::ELB_SRC_PORT))
        continue;
      n_out++;
      if (env.col_cycle[i] <= t_wr)
        env.error($sformatf(
                  "%s: port read of the target granule issued at %0d, before its write at %0d",
                  what,
                  env.col_cycle[i],
                  t_wr
                  ));
    end
    // A read inserted after the merge may be forwarded from the merged slot (no column command).
    check(n_out <= nrd, $sformatf(
          "%s: %0d port read column commands of the target granule, %0d reads", what, n_out, nrd));
    // Data: the strobed bytes of the target write, or SLVERR after a poisoned merge.
    rd_reg(elb_reg_pkg::ELB_REG_RMW_UE_CNT_OFFSET, ue1);
    n_chk = 0;
    n_bad = 0;
    n_slv = 0;
    foreach (rds[j]) begin
      for (int unsigned n = 0; n < rds[j].beats(); n++) begin
        string m;
        m = "";
        if (n >= rds[j].rresp.size()) m = "no response";
        else if (rds[j].rresp[n] == RESP_SLVERR) begin
          n_slv++;
          if (ue1 == ue0) m = "SLVERR without a poisoned merge (RMW_UE_CNT unchanged)";
        end else if (rds[j].rresp[n] != RESP_OKAY) begin
          m = $sformatf("RRESP %0d", rds[j].rresp[n]);
        end else begin
          for (int unsigned b = 0; b < env.cfg.bus_bytes; b++) begin
            if (!wr[k_t].strb[n][b]) continue;
            n_chk++;
            if (rds[j].rdata[n][8*b+:8] != wr[k_t].data[n][8*b+:8] && m == "")
              m = $sformatf(
                  "byte %0d = %02h, the target write's strobed byte %02h",
                  b,
                  rds[j].rdata[n][8*b+:8],
                  wr[k_t].data[n][8*b+:8]
              );
          end
        end
        if (m != "") begin
          n_bad++;
          if (n_bad <= 8) env.error($sformatf("%s: %s beat %0d: %s", what, rds[j].sprint(), n, m));
        end else env.sb.n_pass++;
      end
    end
    note($sformatf(
         {
           "%s: %0d reads of the target granule answered (%0d with a column command), ",
           "%0d strobed bytes checked, %0d SLVERR beats (%0d poisoned merges), %0d beats wrong"
         },
         what,
         nrd,
         n_out,
         n_chk,
         n_slv,
         ue1 - ue0,
         n_bad
         ));
    // The channel carries checked traffic again.
    env.rmw_log_on = 0;
    env.ins_log_on = 0;
    env.model.lose_end();
    env.model.clear();
    clear_faults(32'hFFFF_FFFF);
    for (int unsigned p = 0; p < np; p++) env.axi[p].max_rd_out = 8;
    checked_traffic(64'h00C0_0000, 8 * 1024, 20, {what, ": after the recovery"});
    fault_status(st);
    check(
        st[elb_pkg::ELB_FLT_CA_PAR_UE] == 0 && st[elb_pkg::ELB_FLT_CA_PAR_CE] == 0 &&
              st[elb_pkg::ELB_FLT_ECC_UE] == 0,
        $sformatf("%s: FAULT_STATUS %08h after the checked traffic", what, st));
    wr_reg(REG_REPLAY_CTRL, 32'h1 | (32'(3) << 4));
    ok = 1;
  endtask

  virtual task run();
    bit ok;
    longint unsigned t0;
    parity_on();
    env.cfg.rd_hp_reserve = 0;
    t0 = env.vif.core_cycle;
    bring_up();
    init_cycles = env.vif.core_cycle - t0;
    wdog = 32'(2 * init_cycles + 4000);
    note($sformatf(
         "bring-up in %0d core cycles; recovery watchdog %0d; stall limit %0d",
         init_cycles,
         wdog,
         stall_limit()
         ));
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_CA_PAR_CE) | (1 << elb_pkg::ELB_FLT_CA_PAR_UE)));
    pool_case("pool full", ok);
  endtask
endclass
