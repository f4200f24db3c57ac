// elb_tb_env: the top-level test environment: configuration, reference model, scoreboard,
// performance monitor, coverage, one AXI agent per port, the APB agent and the firmware model,
// and the services tests use: waiting, filling memory, feeding traffic profiles, draining,
// resetting one clock domain under traffic, and requests to the memory model.
class elb_tb_env;
  elb_dv_cfg cfg;
  virtual elb_tb_clk_if vif;
  elb_ref_model model;
  elb_scoreboard sb;
  elb_perf_mon perf;
  elb_cov_axi cov_axi;
  // Coverage of controller events (sampled by the testbench top)
  elb_cov_ctl cov_ctl;
  elb_cov_dfi cov_dfi;
  elb_cov_fault cov_fault;  // fault classes at the fault outputs (sampled by the testbench top)
  elb_cov_race cov_race;  // the races of the requirements (sampled by the top and the DFI monitor)
  elb_cov_crc cov_crc;  // write CRC bursts and ALERT_n runs (sampled by the top from the PHY model)
  elb_cov_rhm cov_rhm;  // activation counting (sampled by the testbench top and the tests)
  elb_axi_agent axi[DV_MAX_PORTS];
  elb_apb_agent apb;
  elb_fw fw;
  // Address firewall: the model's region table mirror (reset state: region 0 allows every
  // access), deciding every granule the scoreboard sees, and its coverage
  elb_ref_firewall fwall;
  elb_mem_cmd mem_q[$];
  string test_name;
  int unsigned seed;
  bit feed_stop[DV_MAX_PORTS];
  bit refresh_check;  // the memory model's tREFI rule (on; a test may turn it off and says so)
  int unsigned n_err;  // environment-level failures (time-outs, bring-up)
  // R beats of never-written granules a test tolerates: their response and data cannot be
  // checked, so a test that reads outside its filled window would pass unchecked.
  int unsigned allow_unknown_beats;
  // DFI event log (RESET_n, CKE, commands), filled by the testbench top while dfi_log_on is set;
  // at most dfi_ev_max events are kept, dfi_ev_lost counts the ones dropped beyond that.
  bit dfi_log_on;
  elb_dfi_ev dfi_ev[$];
  int unsigned dfi_ev_max;
  int unsigned dfi_ev_lost;
  // Scheduler datapath: read-pool insertion log (core cycle, port, ID and granule key of each
  // read transferred into the transaction scheduler), filled by the testbench top while
  // ins_log_on is set.
  bit ins_log_on;
  longint unsigned ins_cycle[$];
  int unsigned ins_port[$];
  int unsigned ins_id[$];
  longint ins_key[$];
  // ---- refresh, ZQ and DFI update tests: maintenance commands and update handshakes ----
  elb_maint_log mlog;
  // ---- power states and quiesce tests: Q-channel and CKE, set and sampled by the top ----
  bit q_req_n;  // driven on qreq_n (registered in core_clk by the testbench top)
  bit q_accept_n;  // qaccept_n, qdeny, qactive sampled every core cycle
  bit q_deny;
  bit q_active;
  // ECC boot self-test: the class of each burst it drives into the encoder, in order
  // (0 zeros, 1 ones, 2 0xAA.., 3 0x55.., 4 another word); RTL probe, empty at gate level
  int unsigned bist_pat[$];
  // ECC boot self-test: per burst it drives into the decoder, the number of bits that differ from
  // the encoder's coded burst (bist_err_n) and their positions in the burst
  // (bist_err_pos, all bursts in order); RTL probe, empty at gate level
  int unsigned bist_err_n[$];
  int unsigned bist_err_pos[$];
  bit cke[2];  // CKE of each rank (last phase of the core cycle)
  int unsigned n_pde[2];  // power-down and self-refresh entries seen by the device model
  int unsigned n_sre[2];
  // Refresh debt of each rank in the device model (REFs due minus periodic REFs issued since its
  // interval rule started; negative: pulled in), sampled every core cycle
  int ref_debt[2];
  // Safety tests: core cycles of DFI ALERT_n falling and rising and of fault_ce / fault_ue
  // rising, recorded by the testbench top.
  longint unsigned alert_fall_q[$];
  longint unsigned alert_rise_q[$];
  longint unsigned fault_ce_rise_q[$];
  longint unsigned fault_ue_rise_q[$];
  longint unsigned init_start_rise_q[$];
  // Core cycle in which each FAULT_STATUS bit is seen set, per class (RTL probe of the status
  // register, empty at gate level).
  longint unsigned flt_set_q[elb_pkg::ELB_NUM_FAULTS][$];
  // Refresh under alerts: core cycles of the REFs the safety monitor handed back to the refresh
  // unit, per rank (RTL probe, empty at gate level; information only)
  longint unsigned ref_back_q[2][$];
  // ---- fault-detector tests: core cycles of DFI handshake edges and of dropped read bursts,
  // recorded by the testbench top ----
  longint unsigned ctrlupd_rise_q[$];  // dfi_ctrlupd_req rises
  longint unsigned phyupd_rise_q[$];  // dfi_phyupd_req rises
  longint unsigned phyupd_ack_q[$];  // dfi_phyupd_ack rises
  longint unsigned lp_req_rise_q[$];  // dfi_lp_ctrl_req or dfi_lp_data_req rises
  longint unsigned lp_req_fall_q[$];  // both low-power requests have fallen
  longint unsigned rd_drop_q[$];  // first rddata_en phase of a read burst the PHY model dropped
  longint unsigned par_inj_q[$];  // core cycle of each injected CA parity error that took effect
  longint unsigned wren_pos_q[$];  // DFI position of the first phase of a dfi_wrdata_en run
  longint unsigned rdv_last_q[$];  // last cycle of a run of cycles with dfi_rddata_valid
  // ---- port reset tests: the testbench top checks that no core-side handshake signal of a
  // port changes between two core_clk edges (port_edge_chk_on), and counts the changes it
  // saw at a core_clk edge while the port's aresetn was low (port_edge_seen) ----
  bit port_edge_chk_on;
  int unsigned port_edge_bad;
  int unsigned port_edge_seen;
  // Busy write-data slots of the pool and reserved return-buffer entries per port (test probes,
  // sampled every core cycle while port_edge_chk_on)
  int unsigned slot_busy_n;
  int unsigned rob_resv_n[DV_MAX_PORTS];

  function new(string cfg_name, string tname, int unsigned s, virtual elb_tb_clk_if v);
    cfg = new(cfg_name);
    vif = v;
    test_name = tname;
    seed = s;
    n_err = 0;
    refresh_check = 1;
    allow_unknown_beats = 0;
    dfi_log_on = 0;
    dfi_ev_max = 16384;
    dfi_ev_lost = 0;
    n_col_issue = 0;
    ins_log_on = 0;
    irq_seen = 0;
    rh_race_log = 0;
    rh_vic_busy = 0;
    rh_vic_ref_due = 0;
    port_edge_chk_on = 0;
    port_edge_bad = 0;
    port_edge_seen = 0;
    mlog = new();
    q_req_n = 1;
    q_accept_n = 1;
    q_deny = 0;
    q_active = 0;
    foreach (cke[i]) begin
      cke[i] = 0;
      n_pde[i] = 0;
      n_sre[i] = 0;
      ref_debt[i] = 0;
    end
    // ---- Training: the run's lane delays ----
    cfg.lane_setup(s);
    model = new(cfg);
    sb = new(cfg, model);
    perf = new(cfg);
    perf.make_target = $sformatf("make test CFG=%s TEST=%s SEED=%0d", cfg_name, tname, s);
    cov_axi = new(cfg.bus_bytes);
    cov_dfi = new();
    g_env_cov_dfi = cov_dfi;
    cov_fault = new();
    g_env_cov_fault = cov_fault;
    cov_ctl = new();
    cov_race = new();
    cov_crc = new();
    cov_rhm = new(elb_pkg::num_banks(cfg.hw), cfg.hw.rhm_k);
    g_env_cov_race = cov_race;
    cov_race.ccd_max = (cfg.tm.ccd_l + cfg.hw.dfi_ratio - 1) / cfg.hw.dfi_ratio;
    sb.perf = perf;
    sb.cov = cov_axi;
    fwall = new(elb_firewall_fw::regions_of(cfg), cfg.num_ports);
    sb.fwall = fwall;
    sb.fw_cov = new();
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      axi[p] = new(p, cfg, sb);
      g_axi_agent[p] = axi[p];
      feed_stop[p] = 0;
    end
    apb = new(v);
    g_apb_agent = apb;
    fw = new(cfg, apb, v);
  endfunction

  function void error(string msg);
    n_err++;
    $display("ELB_TB_ERROR: env: %s (t=%0t)", msg, $time);
  endfunction

  task wait_core(int unsigned n);
    repeat (n) @(posedge vif.core_clk);
  endtask

  // ---- memory model requests (executed by the testbench top) ----
  task mem(elb_mem_cmd c);
    mem_q.push_back(c);
    while (!c.done) @(posedge vif.core_clk);
  endtask

  // The timing checker of the memory model takes a new timing set (after a timing apply).
  task mem_set_timing(elb_tb_timing_pkg::elb_tb_timing_t t);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_TIMING);
    c.tm = t;
    mem(c);
  endtask

  task set_check(string name, bit on);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_CHECK);
    c.name = name;
    c.on   = on;
    mem(c);
  endtask

  // Flips one stored bit of the granule at system address a (beat 0..7, bit of the coded beat).
  task flip_bit(bit [63:0] a, int beat, int bit_idx);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_FLIP_BIT);
    int unsigned rank, bg, ba, row, gcol;
    cfg.dram_addr(a, rank, bg, ba, row, gcol);
    c.args[0] = rank;
    c.args[1] = bg;
    c.args[2] = ba;
    c.args[3] = row;
    c.args[4] = gcol * 8;
    c.args[5] = beat;
    c.args[6] = bit_idx;
    mem(c);
  endtask

  // Decoded mode register n of rank r as the device model holds it (-1: no such rank).
  task get_mr(int r, int n, output int v);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_GET_MR);
    c.args[0] = r;
    c.args[1] = n;
    mem(c);
    v = c.args[2];
  endtask

  // ---- safety tests ----
  // CA parity error on the n-th command of a kind from now ("RD", "WR", "COL", "any", ...).
  task inject_parity_cmd(string kind, int unsigned n);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_INJECT_PARITY_CMD);
    c.name = kind;
    c.args[0] = int'(n);
    mem(c);
  endtask

  // The same, counting only the commands to rank r and, with checked, only the commands the
  // device checks (not in its alert window, error status clear or persistent mode).
  task inject_parity_rank(string kind, int unsigned n, int unsigned r, bit checked);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_INJECT_PARITY_CMD);
    c.name = kind;
    c.args[0] = int'(n);
    c.args[1] = int'(r) + 1;
    c.args[2] = int'(checked);
    mem(c);
  endtask

  // CA parity ALERT_n width drawn per error in [pwmin, pwmax] nCK (-1, -1: the fixed width).
  task set_par_alert_pw(int pwmin, int pwmax);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_PAR_ALERT_PW);
    c.args[0] = pwmin;
    c.args[1] = pwmax;
    mem(c);
  endtask

  // Drops the armed errors of inject_parity_cmd / inject_parity_rank not yet applied.
  task inject_parity_clear();
    elb_mem_cmd c = new(elb_mem_cmd::MEM_INJECT_PARITY_CLEAR);
    mem(c);
  endtask

  // PHY model: cycles from dfi_init_start to dfi_init_complete (overlong: past the controller's
  // init timeout on purpose, the DFI assertion on the fall of dfi_init_start is off).
  task set_init_delay(int unsigned cycles, bit overlong = 0);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_INIT_DELAY);
    c.args[0] = int'(cycles);
    c.args[1] = int'(overlong);
    mem(c);
  endtask

  // ---- fault-detector tests: PHY model answers ----
  // Controller-update acknowledge: on or withheld, its delay and how long it is held
  // (overlong: past tctrlupd_max on purpose, the DFI assertion on the request's fall is off).
  task set_phy_ctrlupd(bit ack_en, int unsigned delay, int unsigned hold, bit overlong = 0);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_CTRLUPD);
    c.args[0] = int'(ack_en);
    c.args[1] = int'(delay);
    c.args[2] = int'(hold);
    c.args[3] = int'(overlong);
    mem(c);
  endtask

  // Low-power acknowledge: given or withheld, its delay, and the cycles it stays high after
  // both requests fell.
  task set_phy_lp(bit accept, int unsigned delay, int unsigned release_hold);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_LP);
    c.args[0] = int'(accept);
    c.args[1] = int'(delay);
    c.args[2] = int'(release_hold);
    mem(c);
  endtask

  // The n-th read burst from now returns no dfi_rddata_valid (its cycle goes to rd_drop_q).
  task drop_rd(int unsigned n);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_DROP_RD);
    c.args[0] = int'(n);
    mem(c);
  endtask

  // The next read burst to the granule of system address a returns no dfi_rddata_valid, and no
  // read burst of the hold core cycles after it does either (their cycles go to rd_drop_q).
  task drop_rd_gran(bit [63:0] a, int unsigned hold = 0);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_DROP_RD_GRAN);
    gran_cmd_args(c, a);
    c.args[5] = int'(hold);
    mem(c);
  endtask

  // Every read burst the devices take in the next hold core cycles returns no dfi_rddata_valid,
  // whatever its address (their cycles go to rd_drop_q).
  task drop_rd_window(int unsigned hold);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_DROP_RD_WINDOW);
    c.args[0] = int'(hold);
    mem(c);
  endtask

  // CA parity error on the next RD or RDA to the granule of granule key k (gkey: its rank, bank
  // and column, any row).
  task inject_parity_rd(longint k);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_INJECT_PARITY_RD);
    c.args[0] = int'((k >> 40) & 'hF);
    c.args[1] = int'((k >> 36) & 'hF);
    c.args[2] = int'((k >> 32) & 'hF);
    c.args[3] = int'((k >> 8) & 'hFF_FFFF);
    c.args[4] = int'(k & 'hFF) * 8;
    mem(c);
  endtask

  // ---- Write CRC tests: PHY model and device model ----
  // Bit errors in the count write bursts after the next skip (bits per burst; ui 0 any of UI 0
  // to 8, 1 data UIs, 2 the CRC UI); rate >= 0 also sets the per-10,000 rate.
  task wr_err(int unsigned skip, int unsigned count, int unsigned bits = 1, int unsigned ui = 0,
              int rate = -1);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_WR_ERR);
    c.args = '{int'(skip), int'(count), int'(bits), int'(ui), rate, 0, 0};
    mem(c);
  endtask

  // Bit errors in every write burst to the granule at system address a (on = 0: no longer).
  task wr_err_addr(bit [63:0] a, bit on);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_WR_ERR_ADDR);
    int unsigned rank, bg, ba, row, gcol;
    cfg.dram_addr(a, rank, bg, ba, row, gcol);
    c.args = '{int'(rank), int'(bg), int'(ba), int'(row), int'(gcol * 8), int'(on), 0};
    mem(c);
  endtask

  // CRC alert timing of the device model: delay after the burst and pulse width (nCK).
  task set_crc_alert(int dmin, int dmax, int pwmin, int pwmax);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_SET_CRC_ALERT);
    c.args = '{dmin, dmax, pwmin, pwmax, 0, 0, 0};
    mem(c);
  endtask

  // ALERT_n glitch of width nCK, delay nCK after the next cycle's phase 0.
  task alert_glitch(int unsigned delay, int unsigned width);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_ALERT_GLITCH);
    c.args[0] = int'(delay);
    c.args[1] = int'(width);
    mem(c);
  endtask

  // The device model's CRC counts (elb_mem_cmd::MEM_CRC_STATS) and ALERT_n low runs.
  task crc_stats(output int st[7], output int unsigned run_w[$], output int unsigned run_why[$]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_CRC_STATS);
    mem(c);
    st = c.args;
    run_w = c.res_q;
    run_why = c.res2_q;
  endtask

  // Failed write bursts the device model recorded: rank, bg, ba, row, column, PHY bits.
  task crc_fails(output int unsigned rec[$]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_CRC_FAILS);
    mem(c);
    rec = c.res_q;
  endtask

  // The device model's write CRC retry tracker (elb_mem_cmd::MEM_CRC_RETRY): st[0] failed
  // bursts, [1] repaired, [2] superseded, [3] open, [4] held-read candidates, [5] re-issued
  // reads, [6] retry groups; len = re-sent writes of each group (one under way is closed
  // first: ask with the ports drained).
  task crc_retry(output int st[7], output int unsigned len[$]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_CRC_RETRY);
    mem(c);
    st  = c.args;
    len = c.res_q;
  endtask

  // Self-check of the device model's storage of failed bursts (elb_mem_cmd::MEM_CRC_STORED):
  // open failures, of those stored as received, of those with corrupted data UIs.
  task crc_stored(output int st[3]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_CRC_STORED);
    mem(c);
    st[0] = c.args[0];
    st[1] = c.args[1];
    st[2] = c.args[2];
  endtask

  // The next n violations of a memory-model rule are planted by the test (not errors).
  task mem_expect(string rule, int unsigned n);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_EXPECT);
    c.name = rule;
    c.args[0] = int'(n);
    mem(c);
  endtask

  // Planted violations of a rule seen so far, and those announced but not seen yet.
  task mem_planted(string rule, output int seen, output int pending);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_PLANTED);
    c.name = rule;
    mem(c);
    seen = c.args[0];
    pending = c.args[1];
  endtask

  // ---- Training ----
  // The PHY model's training and lane-tap counts (elb_mem_cmd::MEM_GET_TRAIN).
  task get_train_counts(output int cnt[7]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_GET_TRAIN);
    mem(c);
    cnt = c.args;
  endtask

  // ---- Row hammer: the device model's ACT counts per row (elb_ddr4_hammer) ----
  // Window ends of the activation-counting unit per rank (core cycles, testbench top) and
  // whether irq was ever high.
  longint unsigned rh_win_q[2][$];
  bit irq_seen;
  // Races of a victim refresh (rh_race_log): a victim request is up (any bank), the stretches in
  // which a victim request was up while a refresh of its rank was due (either may come first),
  // and the spans of core cycles with a victim request up.
  bit rh_race_log;
  bit rh_vic_busy;
  int unsigned rh_vic_ref_due;
  longint unsigned rh_vic_span_s[$];
  longint unsigned rh_vic_span_e[$];

  function bit vic_busy_at(longint unsigned t);
    foreach (rh_vic_span_s[i]) begin
      if (t >= rh_vic_span_s[i] && (i >= rh_vic_span_e.size() || t <= rh_vic_span_e[i])) return 1;
    end
    return 0;
  endfunction
  // Checks every aggressor ACT against the guarantee threshold + floor(W / (K + 1)) + slack
  // from now on; the windows follow the activation-counting unit's window ends (testbench top).
  task hammer_setup(bit on, bit ref_mode, int unsigned radius, int unsigned thr, int unsigned k,
                    int unsigned slack = 0);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_HAMMER_SETUP);
    c.args[0] = int'(on);
    c.args[1] = int'(ref_mode);
    c.args[2] = int'(radius);
    c.args[3] = int'(thr);
    c.args[4] = int'(k);
    c.args[5] = int'(slack);
    mem(c);
  endtask

  // Counts of rank r (elb_mem_cmd::MEM_HAMMER_GET) and its activations without a column command.
  task hammer_get(int unsigned r, output int res[7], output longint unsigned keys[$],
                  output longint key_t[$], output longint key_len[$], output int last_w[$]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_HAMMER_GET);
    c.args[0] = int'(r);
    mem(c);
    res = c.args;
    keys = c.keys;
    key_t = c.key_t;
    key_len = c.key_len;
    last_w = c.vals;
  endtask

  // Closed activations of rank r (elb_mem_cmd::MEM_HAMMER_GET, hx): request activations closed
  // without a column command [0] by a PRE before another ACT (or undecided), [2] by a PRE
  // before a victim ACT, [3] by PREA or an alert; [1] victim activations used by a column
  // command.
  task hammer_closed(int unsigned r, output int hx[4]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_HAMMER_GET);
    c.args[0] = int'(r);
    mem(c);
    hx = c.hx;
  endtask

  // Reloads the memory model's timing set from cfg.tm (after a test changes the CA parity
  // latency, before bring-up).
  task reload_timing();
    mem_set_timing(cfg.tm);
  endtask

  // Called by the testbench top for every DFI event while dfi_log_on is set.
  function void log_dfi(longint unsigned cycle, int unsigned ph, int unsigned r, int unsigned k,
                        int unsigned bg, int unsigned ba, int unsigned addr, bit level);
    elb_dfi_ev e;
    if (dfi_ev.size() >= dfi_ev_max) begin
      dfi_ev_lost++;
      return;
    end
    e = new();
    e.cycle = cycle;
    e.phase = ph;
    e.rank = r;
    e.kind = k;
    e.bg = bg;
    e.ba = ba;
    e.addr = addr;
    e.level = level;
    dfi_ev.push_back(e);
  endfunction

  // ---- Scheduler datapath ----
  // Granule key of a DRAM address: {rank, bg, ba, row, granule column}.
  static function longint gkey(int unsigned rank, int unsigned bg, int unsigned ba,
                               int unsigned row, int unsigned gcol);
    return (longint'(rank) << 40) | (longint'(bg) << 36) | (longint'(ba) << 32) |
        (longint'(row) << 8) | longint'(gcol);
  endfunction

  // Called by the testbench top for every read inserted into the pool while ins_log_on is set.
  function void log_ins(longint unsigned cycle, int unsigned port, int unsigned id, longint key);
    ins_cycle.push_back(cycle);
    ins_port.push_back(port);
    ins_id.push_back(id);
    ins_key.push_back(key);
  endfunction

  // The memory model's refresh-interval rule follows refresh_check; tests print the state.
  task apply_refresh_check();
    set_check("refresh_interval", refresh_check);
    if (!refresh_check)
      $display(
          "[tb] %s: memory model check refresh_interval (tREFI) disabled: %s",
          test_name,
          "turned off by the test"
      );
  endtask

  // ---- traffic ----
  function bit idle();
    for (int unsigned p = 0; p < cfg.num_ports; p++) if (!axi[p].idle()) return 0;
    return 1;
  endfunction

  // Waits until every port has nothing queued or outstanding; ok = 0 after max_cycles.
  task drain(int unsigned max_cycles, output bit ok);
    int unsigned n;
    n = 0;
    while (!idle() && n < max_cycles) begin
      @(posedge vif.core_clk);
      n++;
    end
    ok = idle();
    if (!ok) begin
      for (int unsigned p = 0; p < cfg.num_ports; p++) begin
        if (!axi[p].idle())
          error($sformatf(
                {
                  "port %0d not drained after %0d core cycles: ",
                  "%0d writes and %0d reads outstanding, %0d queued"
                },
                p,
                max_cycles,
                axi[p].wr_out,
                axi[p].rd_out,
                axi[p].pending()
                ));
      end
    end
  endtask

  // Keeps port p's queue at least depth bursts deep from profile g until g is exhausted or
  // feed_stop[p] is set.
  task feed(int unsigned p, elb_traffic g, int unsigned depth);
    elb_axi_txn t;
    feed_stop[p] = 0;
    forever begin
      if (feed_stop[p]) break;
      while (axi[p].pending() < depth) begin
        t = g.next();
        if (t == null) break;
        axi[p].push(t);
      end
      if (t == null) break;
      @(posedge vif.core_clk);
    end
  endtask

  // Like feed(), paced to rate_gbps (GB/s = bytes per ns): a burst leaves when the credit,
  // which grows by the rate every core cycle (capped at 4 KB), covers its bytes.
  task feed_rate(int unsigned p, elb_traffic g, int unsigned depth, real rate_gbps);
    elb_axi_txn t;
    real credit, per_cycle;
    per_cycle = rate_gbps * real'(cfg.core_ps) / 1000.0;
    credit = 0.0;
    feed_stop[p] = 0;
    t = g.next();
    while (t != null && !feed_stop[p]) begin
      real need;
      need = real'(t.beats() * (1 << t.size));
      if (credit >= need && axi[p].pending() < depth) begin
        credit -= need;
        axi[p].push(t);
        t = g.next();
        continue;
      end
      @(posedge vif.core_clk);
      credit += per_cycle;
      if (credit > 4096.0) credit = 4096.0;
    end
  endtask

  // Writes [base, base + bytes) with random data through port p (full granules, INCR bursts
  // of up to chunk bytes, never across 4 KB and never above 256 beats) and waits for every B.
  task fill(int unsigned p, bit [63:0] base, longint unsigned bytes, int unsigned chunk = 1024);
    elb_traffic g;
    bit [63:0] a;
    bit ok;
    g = new(cfg, p, "fill");
    if (chunk > 256 * cfg.bus_bytes) chunk = 256 * cfg.bus_bytes;
    a = base;
    while (a < base + bytes) begin
      int unsigned n;
      n = chunk;
      if (a + n > base + bytes) n = int'(base + bytes - a);
      if (((a % 4096) + n) > 4096) n = 4096 - int'(a % 4096);
      while (axi[p].pending() >= 8) @(posedge vif.core_clk);
      axi[p].push(g.make_incr(1, a, n));
      a += n;
    end
    drain(20 * int'(bytes / cfg.gran_bytes) + 5000, ok);
  endtask

  // ---- resets under traffic ----
  // Resets change 333 ps after a core clock edge: every clock edge of the testbench lies on a
  // 10 ps grid, so a reset edge never coincides with a clock edge (the controller synchronizes
  // each release itself). Edges of single aclk bits are not waited on: Verilator does not wake
  // on an edge of a bit selected by a variable index.
  task reset_edge();
    @(posedge vif.core_clk);
    #333ps;
  endtask

  // Port p's aclk domain: aresetn[p] low for hold core cycles, then released.
  task reset_port(int unsigned p, int unsigned hold);
    $display("[tb] %s: asserting aresetn[%0d] at %0t", test_name, p, $time);
    axi[p].enabled = 0;
    reset_edge();
    vif.aresetn[p] = 1'b0;
    axi[p].reset_port();
    repeat (hold) @(posedge vif.core_clk);
    reset_edge();
    vif.aresetn[p] = 1'b1;
    repeat (4) @(posedge vif.core_clk);
    axi[p].enabled = 1;
    $display("[tb] %s: released aresetn[%0d] at %0t", test_name, p, $time);
  endtask

  // pclk domain: presetn low for hold pclk cycles; accesses in flight are aborted.
  task reset_apb(int unsigned hold);
    $display("[tb] %s: asserting presetn at %0t", test_name, $time);
    reset_edge();
    vif.presetn = 1'b0;
    apb.flush();
    repeat (hold) @(posedge vif.pclk);
    reset_edge();
    vif.presetn = 1'b1;
    repeat (2) @(posedge vif.pclk);
  endtask

  // The whole controller: core_rst_n with every aresetn and presetn (the integration rule);
  // DRAM content and every burst in flight are lost.
  task reset_all(int unsigned hold);
    $display("[tb] %s: asserting core_rst_n, presetn and every aresetn at %0t", test_name, $time);
    for (int unsigned p = 0; p < cfg.num_ports; p++) axi[p].enabled = 0;
    reset_edge();
    vif.core_rst_n = 1'b0;
    vif.presetn = 1'b0;
    for (int unsigned p = 0; p < cfg.num_ports; p++) vif.aresetn[p] = 1'b0;
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      axi[p].aw_q.delete();
      axi[p].ar_q.delete();
      axi[p].w_q.delete();
      axi[p].wr_out = 0;
      axi[p].rd_out = 0;
    end
    sb.drop_all();
    fwall.reset();
    apb.flush();
    repeat (hold) @(posedge vif.core_clk);
    reset_edge();
    vif.core_rst_n = 1'b1;
    vif.presetn = 1'b1;
    for (int unsigned p = 0; p < cfg.num_ports; p++) vif.aresetn[p] = 1'b1;
    repeat (8) @(posedge vif.core_clk);
    for (int unsigned p = 0; p < cfg.num_ports; p++) axi[p].enabled = 1;
  endtask

  // ---- end of test ----
  // Prints the figures and the one summary line; returns the number of failures.
  function int unsigned report(int unsigned mem_errors);
    int unsigned fails;
    sb.final_check();
    // A test that checked nothing cannot pass: every test writes and reads back known data.
    if (sb.n_rbeats == 0 || sb.n_b == 0 || sb.n_bytes_checked == 0)
      error($sformatf(
            "the scoreboard checked %0d R beats, %0d B and %0d data bytes: nothing verified",
            sb.n_rbeats,
            sb.n_b,
            sb.n_bytes_checked
            ));
    if (sb.n_rbeats_unknown > allow_unknown_beats)
      error($sformatf(
            "%0d R beats read granules that no write had covered (at most %0d allowed): %s",
            sb.n_rbeats_unknown,
            allow_unknown_beats,
            "their response and data were not checked"
            ));
    perf.report();
    $display("[sb] %s", sb.stats());
    fails = sb.n_fail + n_err + fw.n_err + mem_errors;
    if (mem_errors != 0)
      $display(
          "ELB_TB_ERROR: env: memory model reported %0d timing or protocol violations", mem_errors
      );
    $display("%s: %0d passed, %0d failed", test_name, sb.n_pass, fails);
    return fails;
  endfunction
  // ---- ECC read-modify-write and scrubber tests ----
  // Stored code words of a granule in the memory model and the testbench's own SECDED code
  // (elb_ref_secded) to classify them: tests assert on what DRAM holds, not only on responses.
  elb_ref_secded secded_h;

  // Write-pool insertions of port writes and issued column commands (core cycle, granule key
  // gkey, write; for a column command also its source elb_pkg::elb_src_e and port), logged by
  // the testbench top while rmw_log_on is set; n_col_issue counts every issued column command.
  bit rmw_log_on;
  longint unsigned wins_cycle[$];
  longint wins_key[$];
  bit wins_full[$];
  longint unsigned col_cycle[$];
  longint col_key[$];
  bit col_write[$];
  int unsigned col_src[$];
  int unsigned col_port[$];
  longint unsigned n_col_issue;
  elb_cov_ecc cov_ecc = new();

  // Patrol scrubber under load (scrub_log_on, set by the testbench top every core cycle): the
  // cycles in which a scrub read is first offered, taken into the read pool (with its packed
  // granule address) and its result returns, and the free read entries of every cycle from the
  // first logged one.
  bit scrub_log_on;
  bit scrub_prev_v;
  bit scrub_prev_x;
  longint unsigned scrub_log0;
  longint unsigned scrub_off_c[$];
  longint unsigned scrub_take_c[$];
  bit [63:0] scrub_take_a[$];
  longint unsigned scrub_done_c[$];
  int unsigned scrub_free[$];

  function void log_scrub(longint unsigned cycle, bit valid, bit ready, bit [63:0] addr, bit done,
                          int unsigned rd_free);
    if (scrub_free.size() == 0) begin
      scrub_log0   = cycle;
      scrub_prev_v = 0;
      scrub_prev_x = 0;
    end
    if (valid && (!scrub_prev_v || scrub_prev_x)) scrub_off_c.push_back(cycle);
    if (valid && ready) begin
      scrub_take_c.push_back(cycle);
      scrub_take_a.push_back(addr);
    end
    if (done) scrub_done_c.push_back(cycle);
    scrub_free.push_back(rd_free);
    scrub_prev_v = valid;
    scrub_prev_x = valid && ready;
  endfunction

  // Clears the scrub log (the next logged cycle starts it again).
  function void scrub_log_reset();
    scrub_off_c.delete();
    scrub_take_c.delete();
    scrub_take_a.delete();
    scrub_done_c.delete();
    scrub_free.delete();
  endfunction

  function void log_wr_ins(longint unsigned cycle, longint key, bit full);
    wins_cycle.push_back(cycle);
    wins_key.push_back(key);
    wins_full.push_back(full);
  endfunction

  function void log_col(longint unsigned cycle, bit write, longint key, int unsigned src,
                        int unsigned port);
    col_cycle.push_back(cycle);
    col_key.push_back(key);
    col_write.push_back(write);
    col_src.push_back(src);
    col_port.push_back(port);
  endfunction

  function void rmw_log_reset();
    wins_cycle.delete();
    wins_key.delete();
    wins_full.delete();
    col_cycle.delete();
    col_key.delete();
    col_write.delete();
    col_src.delete();
    col_port.delete();
  endfunction

  // Granule key (gkey) of a system address under the programmed map.
  function longint sys_gkey(bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    cfg.dram_addr(a, rank, bg, ba, row, gcol);
    return gkey(rank, bg, ba, row, gcol);
  endfunction

  function elb_ref_secded secded();
    if (secded_h == null)
      secded_h = new(
          cfg.hw.dq_data_w,
          elb_pkg::rank_w(
              cfg.hw
          ) + elb_pkg::bg_w(
              cfg.hw
          ) + elb_pkg::ba_w(
              cfg.hw
          ) + cfg.hw.row_w + cfg.gcol_w
      );
    return secded_h;
  endfunction

  // Packed DRAM address {rank, bg, ba, row, col} of the granule of system address a, as the
  // ECC fold and the error log use it.
  function bit [63:0] pack_addr(bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    bit [63:0] p;
    int unsigned sh;
    cfg.dram_addr(a, rank, bg, ba, row, gcol);
    p  = 64'(gcol);
    sh = cfg.gcol_w;
    p |= 64'(row) << sh;
    sh += cfg.hw.row_w;
    p |= 64'(ba) << sh;
    sh += elb_pkg::ba_w(cfg.hw);
    p |= 64'(bg) << sh;
    sh += elb_pkg::bg_w(cfg.hw);
    p |= 64'(rank) << sh;
    return p;
  endfunction

  function void gran_cmd_args(elb_mem_cmd c, bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    cfg.dram_addr(a, rank, bg, ba, row, gcol);
    c.args[0] = rank;
    c.args[1] = bg;
    c.args[2] = ba;
    c.args[3] = row;
    c.args[4] = gcol * 8;
  endfunction

  // The 8 stored beats of the granule of system address a (check bits above the data bits) and
  // which of them were ever written.
  task peek_gran(bit [63:0] a, output bit [71:0] beats[8], output bit [7:0] written);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_PEEK_GRAN);
    gran_cmd_args(c, a);
    mem(c);
    beats   = c.beats;
    written = c.written;
  endtask

  // Plants bit errors: XORs mask[b] into stored beat b of the granule, all beats in one clock.
  task xor_gran(bit [63:0] a, bit [71:0] mask[8]);
    elb_mem_cmd c = new(elb_mem_cmd::MEM_XOR_GRAN);
    gran_cmd_args(c, a);
    c.beats = mask;
    mem(c);
  endtask

  // Class of the stored granule by the testbench's SECDED (what the decoder would make of it),
  // the corrected data bytes of the granule (byte i of beat b at b * W/8 + i) and which beats
  // were ever written.
  task stored_class(bit [63:0] a, output elb_ref_secded::gran_dec_t r, output bit [7:0] bytes[],
                    output bit [7:0] written);
    bit [71:0] v[8];
    bit [63:0] d[8];
    int unsigned nb;
    peek_gran(a, v, written);
    r = secded().decode_gran(v, pack_addr(a), d);
    nb = cfg.hw.dq_data_w / 8;
    bytes = new[8 * nb];
    for (int unsigned b = 0; b < 8; b++) begin
      for (int unsigned i = 0; i < nb; i++) bytes[b*nb+i] = d[b][8*i+:8];
    end
  endtask

  // ---- Port arbiter QoS ----
  // Arbiter transfer log (qos_log_on): every read (dir 0) and write (dir 1) the port arbiter
  // transfers into the pools, in arbitration order (a read before a write of the same cycle),
  // with its port, class and granule key. qos_load_*: the runs of consecutive core cycles in
  // which port qos_load_port had a read waiting at the arbiter and the read pool accepted (the
  // regulator guarantee's load condition), as first cycle and length.
  bit qos_log_on;
  longint unsigned qos_cycle[$];
  int unsigned qos_dir[$];
  int unsigned qos_port[$];
  int unsigned qos_cls[$];
  longint qos_key[$];
  int unsigned qos_load_port;
  longint unsigned qos_load_start[$];
  longint unsigned qos_load_len[$];
  longint unsigned qos_run_start;
  bit qos_run_on;

  function void log_arb(longint unsigned cycle, int unsigned dir, int unsigned port,
                        int unsigned cls, longint key);
    qos_cycle.push_back(cycle);
    qos_dir.push_back(dir);
    qos_port.push_back(port);
    qos_cls.push_back(cls);
    qos_key.push_back(key);
  endfunction

  // Called every core cycle while qos_log_on is set, with the load condition of that cycle.
  function void log_load(longint unsigned cycle, bit load);
    if (load && !qos_run_on) qos_run_start = cycle;
    if (!load && qos_run_on) begin
      qos_load_start.push_back(qos_run_start);
      qos_load_len.push_back(cycle - qos_run_start);
    end
    qos_run_on = load;
  endfunction

  // Clears the transfer log and the load runs (at the start of a measurement).
  function void qos_log_reset();
    qos_cycle.delete();
    qos_dir.delete();
    qos_port.delete();
    qos_cls.delete();
    qos_key.delete();
    qos_load_start.delete();
    qos_load_len.delete();
    qos_run_on = 0;
  endfunction
endclass
