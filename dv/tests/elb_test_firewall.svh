// elb_test_firewall: the per-region address firewall of the port front ends at the top level,
// from the port specification ("Address firewall"), the register map and the safety monitor's
// fault table. The reference model (elb_ref_firewall) mirrors the region table the test
// programs and decides every granule; the scoreboard checks every R beat (SLVERR with zero data
// on a denied granule, the memory model's data elsewhere) and every B (SLVERR when a granule is
// denied, the allowed granules written, the denied ones not).
// 1. The reset state: region 0 allows every access (the window is filled through it).
// 2. Directed denials on an idle controller, one at a time: a read denied by the read
//    permission, a write denied by the write permission, a non-secure read of a secure-only
//    region and a secure read of it (allowed): the violation log's first and last record, the
//    count, the interrupt, FAULT_STATUS, FAULT_CNT and the class output within the detection
//    bound plus the reporting latency of 3 (at most 8 from detection).
// 3. Random rounds: random tables (overlapping, adjacent and disabled regions, random
//    permissions per port, secure-only bits), random traffic on every port (INCR, WRAP, FIXED,
//    narrow, secure and non-secure, R and B backpressure) over a window whose pages straddle
//    the regions' first and last pages; one round at the end of the capacity. After each
//    round: count against the model, the first record one of the denials that may have come
//    first, the last one of those that may have come last, the class output, the interrupt.
// 4. The table opened again: traffic everywhere allowed, the log unchanged.
class elb_test_firewall extends elb_test_safety_base;
  elb_ref_firewall fwm;
  elb_firewall_fw fwr;
  int unsigned n_pages;  // pages of the test window
  int unsigned n_rounds;
  int unsigned n_bursts;  // bursts per port per round

  function new(elb_tb_env e);
    super.new(e, "firewall");
    n_pages  = 24;
    n_rounds = 4;
    n_bursts = 60;
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Core cycle of the first core-clock edge after time t (ps).
  function longint unsigned edge_after(longint unsigned t);
    return (t + env.cfg.core_ps / 2 - 1) / env.cfg.core_ps;
  endfunction

  function bit [63:0] page_addr(bit [63:0] base, int unsigned pg);
    return base + (64'(pg) << 12);
  endfunction

  // One full-bus INCR burst of a granule at a, AxPROT[1] = nonsec.
  function elb_axi_txn one(int unsigned p, bit write, bit [63:0] a, bit nonsec, bit [7:0] id);
    elb_axi_txn t;
    t = burst(p, write, a, env.cfg.gran_bytes, id);
    t.prot[1] = nonsec;
    return t;
  endfunction

  // Sends t alone and waits for its response.
  task send(elb_axi_txn t);
    env.axi[t.port].push(t);
    finish();
  endtask

  // The log's record rec describes burst t (first granule the firewall denied).
  function bit rec_is(elb_firewall_rec rec, elb_axi_txn t);
    bit [63:0] ga;
    int unsigned r;
    ga = '0;
    r  = 0;
    foreach (t.fw_ok[i]) begin
      if (!t.fw_ok[i]) begin
        ga = t.fw_gran[i];
        r  = t.fw_region[i];
        break;
      end
    end
    return rec.valid && rec.port == t.port && rec.id == t.id && rec.write == t.write &&
        rec.region == r && fwr.rec_addr_match(
        rec, t, ga
    );
  endfunction

  // Class output, FAULT_STATUS and FAULT_CNT after a denial at core cycle t0 (the cause).
  task expect_denial(elb_axi_txn t, int unsigned cnt0, int unsigned n0, string what);
    longint unsigned t0;
    int unsigned bound;
    t0 = fwr.cause_cycle(t);
    bound = fwr.detect_bound(t) + FAULT_OUT_LAT;
    if (bound > fwr.detect_bound(t) + FAULT_BOUND)
      env.error($sformatf("%s: reporting latency above the architecture's bound", what));
    expect_fw_fault(cnt0, t0, bound, n0, what);
  endtask

  // Rises of the firewall class's output so far (fault_ue or fault_ce by its kind).
  function int unsigned n_rises();
    return fwr.FLT_FIREWALL_UE ? env.fault_ue_rise_q.size() : env.fault_ce_rise_q.size();
  endfunction

  // The firewall class: its output rose (rise n0 on) within [t0, t0 + bound], the interrupt,
  // FAULT_STATUS and FAULT_CNT; the status is cleared after.
  task expect_fw_fault(int unsigned cnt0, longint unsigned t0, int unsigned bound, int unsigned n0,
                       string what);
    if (fwr.FLT_FIREWALL_UE)
      expect_fault(fwr.FLT_FIREWALL, cnt0, t0, bound, env.fault_ue_rise_q, n0, what);
    else expect_fault(fwr.FLT_FIREWALL, cnt0, t0, bound, env.fault_ce_rise_q, n0, what);
  endtask

  // One directed denial alone: response checked by the scoreboard; log, count and fault here.
  task directed(elb_axi_txn t, bit exp_denied, string what);
    elb_firewall_rec first, last;
    int unsigned cnt0, n0, cnt;
    fault_count(fwr.FLT_FIREWALL, cnt0);
    fwr.clear_log();
    n0 = n_rises();
    send(t);
    check(t.fw_any_denied() == exp_denied, $sformatf(
          "%s: the model %s the access, the test expects it %s",
          what,
          str_if(
              t.fw_any_denied(), "denies", "allows"
          ),
          str_if(
              exp_denied, "denied", "allowed"
          )
          ));
    fwr.read_log(first, last, cnt);
    if (!exp_denied) begin
      check(cnt == 0 && !first.valid, $sformatf(
            "%s: allowed access, the violation log holds %0d (first valid %0d)",
            what,
            cnt,
            first.valid
            ));
      return;
    end
    check(cnt == fwr.log_count_of(t), $sformatf(
          "%s: violation count %0d, expected %0d", what, cnt, fwr.log_count_of(t)));
    check(rec_is(first, t), $sformatf(
          "%s: first record %s, expected %s", what, first.sprint(), t.sprint()));
    check(rec_is(last, t), $sformatf(
          "%s: last record %s, expected %s", what, last.sprint(), t.sprint()));
    expect_denial(t, cnt0, n0, what);
  endtask

  // A random region table over the window: the regions of index 1 and up either disabled,
  // adjacent to the one below, overlapping it, or anywhere in the window; random permissions
  // and secure-only bits; region 0 with random permissions too, except in the first round.
  task random_table(bit [63:0] base, int unsigned round);
    int unsigned nr;
    int unsigned prev_lo, prev_hi;
    nr = fwm.n_regions;
    prev_lo = 0;
    prev_hi = 0;
    for (int unsigned r = 1; r < nr; r++) begin
      int unsigned kind, lo, hi;
      kind = $urandom_range(3);
      lo   = $urandom_range(n_pages - 1);
      hi   = lo + $urandom_range(3);
      case (kind)
        1: begin  // adjacent above the region below
          lo = prev_hi + 1;
          hi = lo + $urandom_range(2);
        end
        2: begin  // overlapping the region below
          lo = prev_lo + $urandom_range(prev_hi - prev_lo);
          hi = prev_hi + $urandom_range(2);
        end
        default: ;
      endcase
      if (lo >= n_pages) lo = n_pages - 1;
      if (hi >= n_pages) hi = n_pages - 1;
      fwr.set_region(r, $urandom_range(3) != 0, (base >> 12) + 64'(lo), (base >> 12) + 64'(hi),
                     8'($urandom()), 8'($urandom()), $urandom_range(2) == 0);
      prev_lo = lo;
      prev_hi = hi;
    end
    if (round == 0) fwr.set_region(0, 1, 0, 0, 8'hFF, 8'hFF, 0);
    else fwr.set_region(0, 1, 0, 0, 8'($urandom()) | 8'h01, 8'($urandom()) | 8'h01, 0);
    for (int unsigned r = 0; r < nr; r++) note(fwm.sprint_region(r));
  endtask

  // Random traffic on every port over [base, base + n_pages pages).
  task random_traffic(bit [63:0] base);
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    np = env.cfg.num_ports;
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "firewall", base, longint'(n_pages) * 4096);
      g[p].rd_pct = 50;
      g[p].limit = n_bursts;
      g[p].max_beats = 16;
      g[p].nonsec_pct = 50;
      env.axi[p].max_wr_out = 1 + $urandom_range(7);
      env.axi[p].max_rd_out = 1 + $urandom_range(7);
      env.axi[p].set_backpressure(40 + $urandom_range(60), 40 + $urandom_range(60),
                                  60 + $urandom_range(40));
    end
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 4);
      join_none
    end
    wait fork;
    finish(100000);
  endtask

  // After a random round: count, first and last records against the model's denials.
  task check_round(string what, int unsigned cnt0, int unsigned n0);
    elb_firewall_rec first, last;
    int unsigned cnt, exp_cnt;
    longint unsigned first_done, last_addr;
    bit first_ok, last_ok;
    fwr.read_log(first, last, cnt);
    exp_cnt = 0;
    first_done = T_INF;
    last_addr = 0;
    foreach (fwm.denied_q[i]) begin
      elb_axi_txn t = fwm.denied_q[i];
      exp_cnt += fwr.log_count_of(t);
      if (t.t_done < first_done) first_done = t.t_done;
      if (t.t_addr > last_addr) last_addr = t.t_addr;
    end
    check(cnt == fwr.sat_count(exp_cnt), $sformatf(
          "%s: violation count %0d, expected %0d from %0d denied bursts",
          what,
          cnt,
          exp_cnt,
          fwm.denied_q.size()
          ));
    note($sformatf(
         "%s: %0d denied bursts, %0d denied and %0d allowed granules",
         what,
         fwm.n_denied_burst,
         fwm.n_denied_gran,
         fwm.n_allowed_gran
         ));
    if (fwm.denied_q.size() == 0) begin
      bit [31:0] st;
      check(!first.valid && !last.valid, $sformatf("%s: no denial, the log holds a record", what));
      fault_status(st);
      check(!st[fwr.FLT_FIREWALL], $sformatf(
            "%s: no denial, FAULT_STATUS %08h has the firewall class", what, st));
      return;
    end
    // The first record was detected before every denied burst's response; the last after
    // every denied burst's address handshake.
    first_ok = 0;
    last_ok  = 0;
    foreach (fwm.denied_q[i]) begin
      elb_axi_txn t = fwm.denied_q[i];
      if (t.t_addr <= first_done && rec_is(first, t)) first_ok = 1;
      if (t.t_done >= last_addr && rec_is(last, t)) last_ok = 1;
    end
    check(
        first_ok, $sformatf(
        "%s: first record %s is none of the denials that may have come first", what, first.sprint()
        ));
    check(last_ok, $sformatf(
          "%s: last record %s is none of the denials that may have come last", what, last.sprint()
          ));
    expect_fw_fault(cnt0, 0, 32'h7FFF_FFFF, n0, what);
  endtask

  virtual task run();
    bit [63:0] base;
    bit [63:0] top;
    int unsigned np;
    np = env.cfg.num_ports;
    fwm = new(fwr_regions(), np);
    env.sb.fwall = fwm;
    env.sb.fw_cov = new();
    fwr = new(env.cfg, env.fw, fwm);
    bring_up();
    enable_fault_irq(16'(1) << fwr.FLT_FIREWALL);
    fwr.check_reset_state();
    base = 64'h0020_0000;
    top  = env.cfg.capacity_bytes() - (64'(n_pages) << 12);
    // 1. Reset state: everything allowed; the window filled through region 0.
    env.fill(0, base, 64'(n_pages) << 12);
    env.fill(np - 1, top, 64'(n_pages) << 12);
    check(fwm.n_denied_burst == 0, "a burst denied in the reset state");
    // 2. Directed denials.
    fwr.set_region(1, 1, (base >> 12) + 2, (base >> 12) + 3, 8'hFF & ~8'h01, 8'hFF, 0);
    directed(one(0, 0, page_addr(base, 2), 0, 8'h3), 1, "read of port 0 without read permission");
    directed(one(np - 1, 0, page_addr(base, 3) + 64'h0FC0, 0, 8'h1), 0,
             "read of another port, last granule of the region");
    fwr.set_region(2, 1, (base >> 12) + 3, (base >> 12) + 3, 8'hFF, 8'hFF & ~8'h01, 0);
    directed(one(0, 1, page_addr(base, 3), 0, 8'h2), 1, "write of port 0 without write permission");
    directed(one(0, 0, page_addr(base, 3), 0, 8'h2), 1, "read of port 0, the denied write's page");
    directed(one(np - 1, 0, page_addr(base, 3), 0, 8'h2), 0,
             "read of another port: the denied write left the old data");
    fwr.set_region(3, 1, (base >> 12) + 5, (base >> 12) + 6, 8'hFF, 8'hFF, 1);
    directed(one(np - 1, 0, page_addr(base, 6), 1, 8'h1), 1, "non-secure read, secure-only region");
    directed(one(np - 1, 0, page_addr(base, 6), 0, 8'h1), 0, "secure read, secure-only region");
    directed(one(np - 1, 1, page_addr(base, 5), 1, 8'h1), 1,
             "non-secure write, secure-only region");
    directed(one(np - 1, 0, page_addr(base, 4), 1, 8'h1), 0, "non-secure read below the region");
    fwr.set_region(3, 0, (base >> 12) + 5, (base >> 12) + 6, 8'hFF, 8'hFF, 1);
    directed(one(np - 1, 0, page_addr(base, 6), 1, 8'h1), 0, "non-secure read, region disabled");
    // 3. Random rounds.
    for (int unsigned k = 0; k < n_rounds; k++) begin
      bit [63:0] b;
      int unsigned cnt0, n0;
      b = (k == n_rounds - 1) ? top : base;
      fault_count(fwr.FLT_FIREWALL, cnt0);
      clear_faults(32'(1) << fwr.FLT_FIREWALL);
      fwr.clear_log();
      n0 = n_rises();
      random_table(b, k);
      random_traffic(b);
      check_round($sformatf("round %0d at %0h", k, b), cnt0, n0);
    end
    // 4. Open again: nothing denied, the log stays empty.
    fwr.clear_log();
    for (int unsigned r = 1; r < fwm.n_regions; r++) fwr.set_region(r, 0, 0, 0, 0, 0, 0);
    fwr.set_region(0, 1, 0, 0, 8'hFF, 8'hFF, 0);
    random_traffic(base);
    check_round("table open", 0, n_rises());
    note($sformatf("%0d R beats of denied granules checked", env.sb.n_fw_rbeats));
  endtask

  function int unsigned fwr_regions();
    return elb_firewall_fw::regions_of(env.cfg);
  endfunction
endclass
