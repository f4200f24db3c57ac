// elb_ref_model: transaction-level reference model of the controller's memory semantics.
// - Memory image per granule as write records (elb_ref_gran); a read is checked against every
//   serialization the ordering rules allow: a read whose AR handshake follows a write's B, on
//   any port, sees that write; overlapping accesses in flight may be ordered either way.
// - Writes: bytes with strobes set change; later beats of a burst override earlier ones (FIXED);
//   an address at or above the capacity is a decode error (SLVERR, nothing written).
// - ECC states per granule: valid, poisoned (reads answer SLVERR), unknown (never written since
//   the last DRAM reset: data and response unchecked). A partial write merges into the granule's
//   old content (read-modify-write): on a poisoned or unknown granule the result is poisoned.
// - Exclusive writes that fail (OKAY) write nothing: their records are removed at the B.
// - Injected DRAM bit flips: one flipped bit keeps the data (correctable), two poison it.
// - A window a test declares lost (lose_window: its DRAM content is lost at a coming recovery
//   start, with writes still queued): writes to it are not recorded and its granules read as
//   unknown until lose_end().
class elb_ref_model;
  elb_dv_cfg cfg;
  elb_ref_gran grans[bit [63:0]];
  elb_ref_wrec lost[$];  // writes of a reset port whose effect is open
  longint unsigned t_min_read;  // AR time of the oldest read still in flight (set by the sb)
  bit trace_on;  // +DV_TRACE=<hex address>: print the history of its granule
  bit [63:0] trace_gran;
  bit lost_on;  // the lost window [lost_lo, lost_hi) is in force
  bit [63:0] lost_lo;
  bit [63:0] lost_hi;

  function new(elb_dv_cfg c);
    bit [63:0] a;
    cfg = c;
    t_min_read = 0;
    lost_on = 0;
    trace_on = $value$plusargs("DV_TRACE=%h", a);
    trace_gran = gran_of(a);
  endfunction

  function void trace(bit [63:0] ga, string msg);
    if (trace_on && ga == trace_gran) $display("[ref] %0t granule %0h: %s", $time, ga, msg);
  endfunction

  function string rec_str(elb_ref_wrec r);
    string m;
    string f;
    m = "";
    foreach (r.mask[i]) m = {m, str_if(r.mask[i], $sformatf("%02h", r.data[i]), "--")};
    f = "";
    if (r.excl) f = {f, " excl"};
    if (r.lost) f = {f, " lost"};
    if (r.corrupt) f = {f, " corrupt"};
    return $sformatf(
        "rec uid=%0d aw=%0t b=%0t st=%0d%s %s",
        r.uid,
        r.aw_t,
        (r.b_t == T_INF) ? 0 : r.b_t,
        r.status,
        f,
        m
    );
  endfunction

  function bit [63:0] gran_of(bit [63:0] a);
    return (a / 64'(cfg.gran_bytes)) * 64'(cfg.gran_bytes);
  endfunction

  function void lose_window(bit [63:0] base, longint unsigned bytes);
    lost_on = 1;
    lost_lo = base;
    lost_hi = base + 64'(bytes);
  endfunction

  function void lose_end();
    lost_on = 0;
  endfunction

  function bit in_lost(bit [63:0] ga);
    return lost_on && ga >= lost_lo && ga < lost_hi;
  endfunction

  function elb_ref_gran get(bit [63:0] ga);
    if (!grans.exists(ga)) grans[ga] = new(ga, cfg.gran_bytes);
    return grans[ga];
  endfunction

  // ECC state after a partial write (read-modify-write) on a granule in states s.
  static function int unsigned merge_status(int unsigned s);
    int unsigned r;
    r = 0;
    if ((s & ST_VALID) != 0) r |= ST_VALID;
    if ((s & ST_POISON) != 0) r |= ST_POISON;
    if ((s & ST_UNKNOWN) != 0) r |= ST_POISON | ST_VALID;
    return r;
  endfunction

  // Write address handshake: records of the write's effect on every granule it touches.
  function void write_begin(elb_axi_txn t, ref elb_ref_wrec recs[$]);
    elb_ref_wrec by_gran[bit [63:0]];
    recs.delete();
    if (cfg.is_decerr(t.addr)) return;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      int unsigned lo, hi;
      bit [63:0] base;
      elb_axi_burst::beat_lanes(t, n, cfg.bus_bytes, lo, hi);
      base = (elb_axi_burst::beat_addr(t, n) / 64'(cfg.bus_bytes)) * 64'(cfg.bus_bytes);
      for (int unsigned b = lo; b <= hi; b++) begin
        bit [63:0] a, ga;
        int unsigned off;
        if (!t.strb[n][b]) continue;
        a   = base + 64'(b);
        ga  = gran_of(a);
        off = int'(a - ga);
        if (in_lost(ga)) continue;
        if (!by_gran.exists(ga)) begin
          by_gran[ga] = new(cfg.gran_bytes);
          by_gran[ga].uid = t.uid;
          by_gran[ga].gaddr = ga;
          by_gran[ga].aw_t = t.t_addr;
          by_gran[ga].excl = t.lock;
        end
        if (by_gran[ga].mask[off]) by_gran[ga].inter[off].push_back(by_gran[ga].data[off]);
        by_gran[ga].mask[off] = 1;
        by_gran[ga].data[off] = t.data[n][8*b+:8];
      end
    end
    foreach (by_gran[ga]) begin
      elb_ref_gran g = get(ga);
      elb_ref_wrec r = by_gran[ga];
      if (r.full_mask()) r.status = ST_VALID;
      else r.status = merge_status(g.status_set(r.aw_t, r.aw_t + 1));
      g.recs.push_back(r);
      recs.push_back(r);
      trace(ga, {"write begin ", rec_str(r)});
    end
  endfunction

  // B handshake: the write took effect (ok = 1) or did nothing (failed exclusive write).
  function void write_end(elb_ref_wrec recs[$], bit ok, longint unsigned b_t);
    foreach (recs[i]) begin
      elb_ref_gran g = get(recs[i].gaddr);
      if (!ok) begin
        g.remove(recs[i]);
        continue;
      end
      recs[i].b_t = b_t;
      if (!recs[i].full_mask()) begin
        // The merge sees what precedes the write in the pool: recompute without itself.
        recs[i].b_t = T_INF;
        g.remove(recs[i]);
        recs[i].status = merge_status(g.status_set(recs[i].aw_t, b_t));
        recs[i].b_t = b_t;
        g.recs.push_back(recs[i]);
      end
      trace(recs[i].gaddr, {str_if(ok, "write end ", "write failed "), rec_str(recs[i])});
      g.prune(t_min_read);
      if (trace_on && recs[i].gaddr == trace_gran) begin
        trace(recs[i].gaddr, $sformatf(
              "after prune (t_min %0t): %0d records", t_min_read, g.recs.size()));
        foreach (g.recs[k]) trace(recs[i].gaddr, {"  ", rec_str(g.recs[k])});
      end
    end
  endfunction

  // A write lost in a port reset: it may or may not have taken effect; it never makes an older
  // value impossible. settle_lost() closes its window once the channel has drained.
  function void write_lost(elb_ref_wrec recs[$]);
    foreach (recs[i]) begin
      recs[i].lost = 1;
      recs[i].excl = 0;
      lost.push_back(recs[i]);
    end
  endfunction

  function void settle_lost(longint unsigned t);
    foreach (lost[i]) lost[i].b_t = t;
    lost.delete();
  endfunction

  // DRAM content lost (core reset, DRAM RESET_n): every granule is unknown again.
  function void clear();
    grans.delete();
    lost.delete();
  endfunction

  // Injected bit flips in the DRAM copy of granule ga at time t (nbits 1 or 2).
  function void corrupt(bit [63:0] ga, int unsigned nbits, longint unsigned t);
    elb_ref_gran g = get(ga);
    elb_ref_wrec r = new(cfg.gran_bytes);
    r.uid = 0;
    r.gaddr = ga;
    r.corrupt = 1;
    r.aw_t = t;
    r.b_t = t;
    r.status = (nbits >= 2) ? ST_POISON : g.status_set(t, t + 1);
    g.recs.push_back(r);
  endfunction

  // Possible values of the byte at address a for a read in [ar_t, now].
  function void byte_values(bit [63:0] a, longint unsigned ar_t, longint unsigned now,
                            ref bit [7:0] vals[$], output bit unknown);
    bit [63:0] ga;
    ga = gran_of(a);
    if (!grans.exists(ga) || in_lost(ga)) begin
      vals.delete();
      unknown = 1;
      return;
    end
    grans[ga].byte_values(int'(a - ga), ar_t, now, vals, unknown);
    trace(ga, $sformatf(
          "read byte %0h in [%0t, %0t]: %0d values%s",
          a,
          ar_t,
          now,
          vals.size(),
          str_if(
              unknown, " or unknown", ""
          )
          ));
  endfunction

  function int unsigned status_set(bit [63:0] a, longint unsigned ar_t, longint unsigned now);
    bit [63:0] ga;
    ga = gran_of(a);
    if (!grans.exists(ga) || in_lost(ga)) return ST_UNKNOWN;
    return grans[ga].status_set(ar_t, now);
  endfunction

  // The granule's content is fully known and valid for every serialization (for generators
  // that only read initialized memory).
  function bit known_valid(bit [63:0] ga, longint unsigned now);
    if (!grans.exists(ga) || in_lost(ga)) return 0;
    return grans[ga].status_set(now, now) == ST_VALID;
  endfunction
endclass
