// elb_test_firewall: the per-region address firewall at the top level, from the port
// specification ("Firewall"), the register map ("Address firewall") and the safety monitor's
// fault table (class FIREWALL). The reference model's mirror (elb_ref_firewall) of the table the
// test programs decides every granule access; the scoreboard checks every R beat (SLVERR with
// zero data on a denied granule, the memory model's data elsewhere) and every B (SLVERR when a
// granule is denied, the allowed granules written, the denied ones not).
// 1. Reset state: FW_CTRL, every region and the log at their reset values; the windows are
//    filled through region 0.
// 2. Directed cases on an idle controller, one burst at a time: denial by read permission, by
//    write permission, of a non-secure access to a secure-only region, by a disabled
//    background (region 0 logged), WRAP from inside a granule (two accesses of its start
//    granule), FIXED, narrow and unaligned INCR, exclusive read and write; allowed cases beside
//    them (other port, secure access, disabled region, LIMIT below BASE, the first page above a
//    region); a region past the capacity (decode error there, no violation). Each: the log's
//    first and last record (address of the access's first beat, port, ID, direction, AxPROT,
//    region), FW_CNT and FAULT_CNT[FIREWALL] (one per granule access), FAULT_STATUS, the
//    interrupt and the class output within the detection bound plus 3 (at most 8 from
//    detection); with FW_CTRL.FAULT_UE set the class output is fault_ue, and a change of the
//    kind moves a set status from one output to the other.
// 3. Random rounds: random tables (overlapping, adjacent and disabled regions, random
//    permissions per port and secure-only bits, region 0 narrowed or disabled), random traffic
//    on every port (INCR, WRAP, FIXED, narrow, unaligned, random AxPROT, R and B backpressure)
//    over a window whose pages hold the regions' first and last pages; the last round at the end
//    of the capacity. After each: FW_CNT against the model, FAULT_CNT between half of it and all
//    of it, the first record one of the denials that may have come first, the last one of those
//    that may have come last, the class output and the interrupt.
// 4. The table opened again: nothing denied, the log stays empty.
class elb_test_firewall extends elb_test_safety_base;
  elb_ref_firewall fwm;
  elb_firewall_fw fwr;
  bit [63:0] base;  // test window of n_pages pages
  int unsigned n_pages;
  int unsigned n_rounds;
  int unsigned n_bursts;  // bursts per port per round
  int unsigned n_directed;

  function new(elb_tb_env e);
    super.new(e, "firewall");
    n_pages = 24;
    n_rounds = 4;
    n_bursts = 60;
    n_directed = 0;
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  function bit [63:0] pg(int unsigned i);
    return (base >> 12) + 64'(i);
  endfunction

  function bit [63:0] page_addr(int unsigned i);
    return base + (64'(i) << 12);
  endfunction

  // One burst of any type, write data random on the active lanes.
  function elb_axi_txn mk(int unsigned p, bit write, bit [63:0] a, int unsigned size,
                          int unsigned len, int unsigned btype, bit [2:0] prot, bit [7:0] id,
                          bit lock = 0);
    elb_traffic g = new(env.cfg, p, name);
    elb_axi_txn t = new();
    t.port = p;
    t.write = write;
    t.id = id;
    t.addr = a;
    t.size = 3'(size);
    t.len = 8'(len);
    t.burst = 2'(btype);
    t.prot = prot;
    t.lock = lock;
    t.tag = name;
    if (write) g.fill_full(t);
    return t;
  endfunction

  // One full-bus INCR burst over one granule at a.
  function elb_axi_txn one(int unsigned p, bit write, bit [63:0] a, bit nonsec, bit [7:0] id);
    int unsigned bl;
    bl = elb_traffic::log2(env.cfg.bus_bytes);
    return mk(
        p, write, a, bl, env.cfg.gran_bytes / env.cfg.bus_bytes - 1, 1, {1'b0, nonsec, 1'b0}, id
    );
  endfunction

  function int unsigned n_rises();
    return fwr.fault_ue ? env.fault_ue_rise_q.size() : env.fault_ce_rise_q.size();
  endfunction

  // The firewall class's output (fault_ue or fault_ce by FW_CTRL.FAULT_UE): its rise n0 on
  // within [t0, t0 + bound] and the other output low, the interrupt, FAULT_STATUS, FAULT_CNT
  // above cnt0; then the status cleared and the output low again.
  task expect_fw_fault(int unsigned cnt0, longint unsigned t0, int unsigned bound, int unsigned n0,
                       string what);
    bit [31:0] st;
    int unsigned cnt;
    bit ok, ue;
    string out;
    ue  = fwr.fault_ue;
    out = str_if(ue, "fault_ue", "fault_ce");
    if (ue) wait_grow(env.fault_ue_rise_q, n0, bound + 64, ok);
    else wait_grow(env.fault_ce_rise_q, n0, bound + 64, ok);
    if (!ok) begin
      env.error($sformatf("%s: %s did not rise", what, out));
    end else begin
      longint unsigned rise;
      rise = ue ? env.fault_ue_rise_q[n0] : env.fault_ce_rise_q[n0];
      if (rise < t0 || rise > t0 + bound)
        env.error(
            $sformatf(
            "%s: %s at %0d cycles from the cause, bound %0d", what, out, int'(rise - t0), bound));
      else env.sb.n_pass++;
      if (bound < 1000)
        note($sformatf("%s: %s %0d cycles after the cause (bound %0d)", what, out, rise - t0, bound
             ));
    end
    env.wait_core(4);
    check(env.vif.irq, $sformatf("%s: irq low with the class's interrupt enabled", what));
    check(ue ? !env.vif.fault_ce : !env.vif.fault_ue, $sformatf(
          "%s: the other class output (%s) is high", what, str_if(ue, "fault_ce", "fault_ue")));
    fault_status(st);
    check(st[fwr.FLT_FIREWALL], $sformatf("%s: FAULT_STATUS %08h without FIREWALL", what, st));
    fault_count(fwr.FLT_FIREWALL, cnt);
    check(cnt > cnt0, $sformatf("%s: FAULT_CNT[FIREWALL] %0d, was %0d", what, cnt, cnt0));
    clear_faults(32'(1) << fwr.FLT_FIREWALL);
    env.wait_core(8);
    fault_status(st);
    check(!st[fwr.FLT_FIREWALL], $sformatf("%s: FAULT_STATUS.FIREWALL not cleared", what));
    check(ue ? !env.vif.fault_ue : !env.vif.fault_ce, $sformatf(
          "%s: %s still high after the clear", what, out));
  endtask

  // Sends t alone on an idle controller and checks the model's verdict, the log, the counts and
  // the fault (the responses are the scoreboard's).
  task directed(elb_axi_txn t, bit exp_denied, string what);
    elb_firewall_rec first, last;
    int unsigned cnt0, cnt1, n0, cnt, npieces;
    bit [31:0] st;
    longint unsigned t0;
    int unsigned bound;
    n_directed++;
    fault_count(fwr.FLT_FIREWALL, cnt0);
    fwr.clear_log();
    n0 = n_rises();
    env.axi[t.port].push(t);
    finish();
    npieces = fwr.log_count_of(t);
    check(t.fw_any_denied() == exp_denied, $sformatf(
          "%s: the model %s the burst, the case expects it %s",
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
            "%s: allowed, but FW_CNT %0d and FW_LOG_STATUS.VALID %0d", what, cnt, first.valid));
      fault_status(st);
      check(!st[fwr.FLT_FIREWALL], $sformatf(
            "%s: allowed, but FAULT_STATUS %08h has FIREWALL", what, st));
      return;
    end
    check(cnt == npieces, $sformatf("%s: FW_CNT %0d, expected %0d", what, cnt, npieces));
    check(fwr.rec_is(first, t, 0), $sformatf(
          "%s: first record %s, expected the first access of %s at %0h",
          what,
          first.sprint(),
          t.sprint(),
          t.fw_addr[0]
          ));
    check(fwr.rec_is(last, t, 1), $sformatf(
          "%s: last record %s, expected the last access of %s at %0h",
          what,
          last.sprint(),
          t.sprint(),
          t.fw_addr[$]
          ));
    // Detection bound from the AR handshake, or from the last W handshake of the first denied
    // access of a write.
    t0 = fwr.cause_cycle(t);
    bound = fwr.detect_bound(t) + FAULT_OUT_LAT;
    expect_fw_fault(cnt0, t0, bound, n0, what);
    fault_count(fwr.FLT_FIREWALL, cnt1);
    check(cnt1 == cnt0 + npieces, $sformatf(
          "%s: FAULT_CNT[FIREWALL] %0d -> %0d, expected one per granule access (%0d)",
          what,
          cnt0,
          cnt1,
          npieces
          ));
  endtask

  // Decode error inside a region that extends past the capacity: SLVERR (scoreboard), DECERR,
  // no violation.
  task decerr_in_region(elb_axi_txn t, string what);
    elb_firewall_rec first, last;
    int unsigned cnt;
    bit [31:0] st;
    n_directed++;
    clear_faults(32'hFFFF);
    fwr.clear_log();
    env.axi[t.port].push(t);
    finish();
    fwr.read_log(first, last, cnt);
    fault_status(st);
    check(cnt == 0 && !first.valid && !t.fw_any_denied(), $sformatf(
          "%s: FW_CNT %0d, log valid %0d: a decode error counted as a violation",
          what,
          cnt,
          first.valid
          ));
    check(st[elb_pkg::ELB_FLT_DECERR] && !st[fwr.FLT_FIREWALL], $sformatf(
          "%s: FAULT_STATUS %08h, expected DECERR without FIREWALL", what, st));
    clear_faults(32'hFFFF);
  endtask

  // FW_CTRL.FAULT_UE changed while FAULT_STATUS.FIREWALL is set: the level moves to the other
  // output.
  task kind_move();
    bit ce, ue;
    elb_axi_txn t;
    t = one(0, 0, page_addr(2), 0, 8'h3);
    env.axi[0].push(t);
    finish();
    fwr.set_fault_ue(1);
    env.wait_core(8);
    ce = env.vif.fault_ce;
    ue = env.vif.fault_ue;
    check(!ce && ue, $sformatf(
          "FAULT_UE set with FIREWALL pending: fault_ce %0d fault_ue %0d, expected 0 1", ce, ue));
    fwr.set_fault_ue(0);
    env.wait_core(8);
    ce = env.vif.fault_ce;
    ue = env.vif.fault_ue;
    check(ce && !ue, $sformatf(
          "FAULT_UE cleared with FIREWALL pending: fault_ce %0d fault_ue %0d, expected 1 0", ce, ue
          ));
    clear_faults(32'(1) << fwr.FLT_FIREWALL);
    env.wait_core(8);
    check(!env.vif.fault_ce && !env.vif.fault_ue, "class output still high after the clear");
  endtask

  task directed_cases();
    int unsigned np, bl, gb, bw, q;
    bit [63:0] cap;
    np  = env.cfg.num_ports;
    gb  = env.cfg.gran_bytes;
    bw  = env.cfg.bus_bytes;
    bl  = elb_traffic::log2(bw);
    q   = np - 1;
    cap = env.cfg.capacity_bytes();
    // Read permission: region 1, pages 2 and 3, port 0 may not read.
    fwr.set_region(1, 1, pg(2), pg(3), 8'hFE, 8'hFF, 0);
    directed(one(0, 0, page_addr(2), 0, 8'h3), 1, "read of port 0 without read permission");
    directed(one(0, 0, page_addr(4) - 64'(gb), 0, 8'h3), 1, "read, last granule of the region");
    directed(one(0, 0, page_addr(4), 0, 8'h3), 0, "read, first granule above the region");
    directed(one(0, 0, page_addr(2) - 64'(gb), 0, 8'h3), 0, "read, last granule below it");
    directed(one(q, 0, page_addr(3), 0, 8'h1), 0, "read of the last port, which may read");
    directed(one(0, 1, page_addr(3) + 64'h100, 0, 8'h2), 0, "write of port 0, which may write");
    // Bursts of several accesses and narrow ones, denied as a whole.
    directed(mk(0, 0, page_addr(2) + 64'(bw), bl, 15, 2, 3'b000, 8'h1), 1,
             "WRAP of 16 beats from inside a granule: its start granule twice");
    directed(mk(0, 0, page_addr(3) + 64'h203, 0, 7, 0, 3'b101, 8'h2), 1, "FIXED narrow");
    directed(mk(0, 0, page_addr(3) + 64'h405, 0, 2 * gb + 3, 1, 3'b001, 8'h0), 1,
             "INCR byte beats from an unaligned address over three granules");
    directed(mk(0, 0, page_addr(3) + 64'h600, bl, 0, 1, 3'b100, 8'h1, 1), 1,
             "exclusive read: denied, no reservation");
    directed(mk(0, 1, page_addr(3) + 64'h600, bl, 0, 1, 3'b000, 8'h1, 1), 0,
             "exclusive write after the denied exclusive read: allowed, fails (OKAY, no write)");
    // Write permission: region 2 inside region 1 (page 3), port 0 may not write.
    fwr.set_region(2, 1, pg(3), pg(3), 8'hFF, 8'hFE, 0);
    directed(one(0, 1, page_addr(3), 0, 8'h2), 1, "write of port 0 without write permission");
    directed(one(0, 0, page_addr(3), 0, 8'h2), 0, "read of port 0 in region 2 (above region 1)");
    directed(one(q, 0, page_addr(3), 0, 8'h2), 0, "the denied write left the old data");
    directed(mk(0, 1, page_addr(3) + 64'(bw), bl, 7, 2, 3'b010, 8'h2), 1, "WRAP write, non-secure");
    directed(mk(0, 1, page_addr(3) + 64'h800, bl, 4 * gb / bw - 1, 1, 3'b000, 8'h3), 1,
             "INCR write of four granules");
    directed(mk(0, 1, page_addr(3) + 64'h40, bl, 0, 1, 3'b000, 8'h1, 1), 1,
             "exclusive write: SLVERR, nothing written");
    // Secure only: region 3, pages 5 and 6.
    fwr.set_region(3, 1, pg(5), pg(6), 8'hFF, 8'hFF, 1);
    directed(one(q, 0, page_addr(6), 1, 8'h1), 1, "non-secure read, secure-only region");
    directed(one(q, 0, page_addr(6), 0, 8'h1), 0, "secure read, secure-only region");
    directed(one(q, 1, page_addr(5), 1, 8'h1), 1, "non-secure write, secure-only region");
    directed(one(q, 1, page_addr(5), 0, 8'h1), 0, "secure write, secure-only region");
    directed(one(q, 0, page_addr(4), 1, 8'h1), 0, "non-secure read below the region");
    fwr.set_region(3, 0, pg(5), pg(6), 8'hFF, 8'hFF, 1);
    directed(one(q, 0, page_addr(6), 1, 8'h1), 0, "non-secure read, region disabled");
    fwr.set_region(3, 1, pg(6), pg(5), 8'h00, 8'h00, 1);
    directed(one(q, 0, page_addr(6), 0, 8'h1), 0, "LIMIT below BASE: the region contains nothing");
    // Deny by default: region 0 disabled, region 4 opens pages 7 and 8 to reads.
    fwr.set_region(4, 1, pg(7), pg(8), 8'hFF, 8'h00, 0);
    fwr.set_region(0, 0, 0, 0, 8'hFF, 8'hFF, 0);
    directed(one(q, 0, page_addr(9), 0, 8'h1), 1, "region 0 disabled, no region: denied");
    directed(one(0, 1, page_addr(12), 0, 8'h1), 1, "region 0 disabled: write denied");
    directed(one(q, 0, page_addr(8), 0, 8'h1), 0, "region 0 disabled: read in region 4");
    directed(one(q, 1, page_addr(8), 0, 8'h1), 1, "region 0 disabled: write in region 4");
    fwr.set_region(0, 1, 0, 0, 8'hFF, 8'hFF, 0);
    // Uncorrectable kind.
    fwr.set_fault_ue(1);
    directed(one(0, 0, page_addr(2), 0, 8'h4), 1, "FAULT_UE = 1: read denied, fault_ue");
    directed(one(0, 1, page_addr(3), 0, 8'h4), 1, "FAULT_UE = 1: write denied, fault_ue");
    fwr.set_fault_ue(0);
    fwr.check_ctrl("after the kind changes");
    kind_move();
    // A region over the capacity's end: denied below it, decode error above it.
    fwr.set_region(5, 1, (cap >> 12) - 2, (cap >> 12) + 1, 8'hFF & ~(8'(1) << q), 8'hFF, 0);
    directed(one(q, 0, cap - 64'(gb), 0, 8'h1), 1, "read of the last granule below the capacity");
    decerr_in_region(one(q, 0, cap, 0, 8'h1), "read at the capacity inside a denying region");
    decerr_in_region(one(q, 1, cap + 64'h1000, 0, 8'h1), "write above the capacity, same region");
    for (int unsigned r = 1; r < fwm.n_regions; r++) fwr.set_region(r, 0, 0, 0, 0, 0, 0);
  endtask

  // A random region table over the window at b: regions 1 and up disabled, adjacent to the one
  // below, overlapping it, or anywhere; random permissions and secure-only bits; region 0 open
  // in the first round, narrowed in the others and disabled in the third.
  task random_table(bit [63:0] b, int unsigned round);
    int unsigned prev_lo, prev_hi;
    prev_lo = 0;
    prev_hi = 0;
    for (int unsigned r = 1; r < fwm.n_regions; r++) begin
      int unsigned kind, lo, hi;
      kind = $urandom_range(3);
      lo   = $urandom_range(n_pages - 1);
      hi   = lo + $urandom_range(3);
      case (kind)
        1: begin
          lo = prev_hi + 1;
          hi = lo + $urandom_range(2);
        end
        2: begin
          lo = prev_lo + $urandom_range(prev_hi - prev_lo);
          hi = prev_hi + $urandom_range(2);
        end
        default: ;
      endcase
      if (lo >= n_pages) lo = n_pages - 1;
      if (hi >= n_pages) hi = n_pages - 1;
      fwr.set_region(r, $urandom_range(3) != 0, (b >> 12) + 64'(lo), (b >> 12) + 64'(hi),
                     8'($urandom()), 8'($urandom()), $urandom_range(2) == 0);
      prev_lo = lo;
      prev_hi = hi;
    end
    case (round)
      0: fwr.set_region(0, 1, 0, 0, 8'hFF, 8'hFF, 0);
      2: fwr.set_region(0, 0, 0, 0, 8'hFF, 8'hFF, 0);
      default: fwr.set_region(0, 1, 0, 0, 8'($urandom()), 8'($urandom()), $urandom_range(1));
    endcase
    for (int unsigned r = 0; r < fwm.n_regions; r++) note(fwm.sprint_region(r));
  endtask

  // Random traffic on every port over the window at b.
  task random_traffic(bit [63:0] b);
    elb_traffic_random g[DV_MAX_PORTS];
    int unsigned np;
    np = env.cfg.num_ports;
    for (int unsigned p = 0; p < np; p++) begin
      g[p] = new(env.cfg, p, "firewall", b, longint'(n_pages) * 4096);
      g[p].rd_pct = 50;
      g[p].limit = n_bursts;
      g[p].max_beats = 16;
      g[p].nonsec_pct = 50;
      g[p].prot_any = 1;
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

  // After a random round: FW_CNT, FAULT_CNT, the first and last records against the denials.
  task check_round(string what, int unsigned cnt0, int unsigned n0);
    elb_firewall_rec first, last;
    int unsigned cnt, exp_cnt, fcnt;
    longint unsigned first_done, last_addr;
    bit first_ok, last_ok;
    int unsigned n_first, n_last;
    bit [31:0] st;
    fwr.read_log(first, last, cnt);
    fault_count(fwr.FLT_FIREWALL, fcnt);
    exp_cnt = 0;
    first_done = T_INF;
    last_addr = 0;
    foreach (fwm.denied_q[i]) begin
      elb_axi_txn t = fwm.denied_q[i];
      exp_cnt += fwr.log_count_of(t);
      if (t.t_done < first_done) first_done = t.t_done;
      if (t.t_addr > last_addr) last_addr = t.t_addr;
    end
    note($sformatf(
         "%s: %0d denied bursts, %0d denied and %0d allowed granule accesses",
         what,
         fwm.n_denied_burst,
         fwm.n_denied_gran,
         fwm.n_allowed_gran
         ));
    check(cnt == exp_cnt, $sformatf("%s: FW_CNT %0d, expected %0d", what, cnt, exp_cnt));
    check(fcnt - cnt0 <= exp_cnt && 2 * (fcnt - cnt0) >= exp_cnt, $sformatf(
          "%s: FAULT_CNT[FIREWALL] grew by %0d for %0d violations (one event per port and cycle)",
          what,
          fcnt - cnt0,
          exp_cnt
          ));
    if (fwm.denied_q.size() == 0) begin
      check(!first.valid, $sformatf("%s: no denial, FW_LOG_STATUS.VALID set", what));
      fault_status(st);
      check(!st[fwr.FLT_FIREWALL], $sformatf(
            "%s: no denial, FAULT_STATUS %08h has FIREWALL", what, st));
      return;
    end
    // The first record was detected before every denied burst's response, the last one after
    // every denied burst's address handshake.
    first_ok = 0;
    last_ok  = 0;
    n_first  = 0;
    n_last   = 0;
    foreach (fwm.denied_q[i]) begin
      elb_axi_txn t = fwm.denied_q[i];
      if (t.t_addr <= first_done) n_first++;
      if (t.t_done >= last_addr) n_last++;
      if (t.t_addr <= first_done && fwr.rec_is(first, t, 0)) first_ok = 1;
      if (t.t_done >= last_addr && fwr.rec_is(last, t, 1)) last_ok = 1;
    end
    note($sformatf("%s: %0d denials may have come first, %0d last", what, n_first, n_last));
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
    bit [63:0] top;
    int unsigned np;
    np = env.cfg.num_ports;
    fwm = env.fwall;
    fwr = new(env.cfg, env.fw, fwm);
    // Half the capacity, so that addresses above it exist in both configurations.
    env.cfg.capacity_mb = env.cfg.capacity_mb / 2;
    bring_up();
    enable_fault_irq(16'(1) << fwr.FLT_FIREWALL);
    fwr.check_reset_state();
    base = 64'h0020_0000;
    top  = env.cfg.capacity_bytes() - (64'(n_pages) << 12);
    // 1. Reset state: everything allowed; the windows filled through region 0.
    env.fill(0, base, 64'(n_pages) << 12);
    env.fill(np - 1, top, 64'(n_pages) << 12);
    check(fwm.n_denied_burst == 0, "a burst denied in the reset state");
    // 2. Directed cases.
    directed_cases();
    note($sformatf("%0d directed cases", n_directed));
    // 3. Random rounds.
    for (int unsigned k = 0; k < n_rounds; k++) begin
      bit [63:0] b;
      int unsigned cnt0, n0;
      b = (k == n_rounds - 1) ? top : base;
      clear_faults(32'(1) << fwr.FLT_FIREWALL);
      fault_count(fwr.FLT_FIREWALL, cnt0);
      fwr.clear_log();
      n0 = n_rises();
      random_table(b, k);
      random_traffic(b);
      check_round($sformatf("round %0d at %0h", k, b), cnt0, n0);
    end
    // 4. Open again: nothing denied, the log stays empty.
    for (int unsigned r = 1; r < fwm.n_regions; r++) fwr.set_region(r, 0, 0, 0, 0, 0, 0);
    fwr.set_region(0, 1, 0, 0, 8'hFF, 8'hFF, 0);
    begin
      int unsigned cnt0;
      fault_count(fwr.FLT_FIREWALL, cnt0);
      fwr.clear_log();
      random_traffic(base);
      check_round("table open", cnt0, n_rises());
    end
    note($sformatf("%0d R beats of denied granules checked", env.sb.n_fw_rbeats));
  endtask
endclass
