// elb_scoreboard: checks every R beat and every B of every port against the reference model.
// R beat: RID names an outstanding read of that ID (responses of one ID in request order, other
// IDs may pass), RLAST on the last beat only, RRESP from the decode-error, exclusive and ECC
// rules, and the data of every active byte lane for the beat's address and size. B: BID names an
// outstanding write of that ID (in order per ID), BRESP from the decode-error and exclusive rules.
// Every R beat and every B is one checked item; it passes when all its checks pass.
// Firewall (fwall set by a firewall test): every granule of a burst is decided at its address
// handshake; a denied read granule answers SLVERR with zero data on each of its beats, a write
// with a denied granule answers SLVERR on B and writes only its allowed granules.
class elb_scoreboard;
  elb_dv_cfg cfg;
  elb_ref_model model;
  elb_perf_mon perf;
  elb_cov_axi cov;
  elb_ref_firewall fwall;  // null: no firewall model, every access allowed
  elb_cov_firewall fw_cov;
  int unsigned n_fw_rbeats;  // R beats of denied granules checked

  elb_axi_txn rd_q[int unsigned][$];  // outstanding reads per (port, ID), AR order
  elb_axi_txn wr_q[int unsigned][$];  // outstanding writes per (port, ID), AW order
  elb_ref_wrec wr_recs[int unsigned][$];  // model records per write (by txn uid)
  elb_excl_resv resv[int unsigned];  // exclusive reservations per (port, ID)
  int unsigned resv_cnt[DV_MAX_PORTS];

  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_rbeats;
  int unsigned n_b;
  longint unsigned n_bytes_checked;
  longint unsigned n_bytes_unknown;
  int unsigned n_rbeats_unknown;  // R beats of granules no completed write had covered
  int unsigned n_resp[4];
  int unsigned max_print = 40;
  // A test that sends exclusive bursts breaking only the AXI exclusive rules (length, size,
  // alignment), to see them answered as unsupported, sets excl_break_ok; each one is counted.
  bit excl_break_ok;
  int unsigned n_excl_break;
  int unsigned n_printed;

  function new(elb_dv_cfg c, elb_ref_model m);
    cfg = c;
    model = m;
    n_pass = 0;
    n_fail = 0;
    n_printed = 0;
    n_rbeats_unknown = 0;
    n_fw_rbeats = 0;
    foreach (resv_cnt[i]) resv_cnt[i] = 0;
  endfunction

  // Exclusive bursts the port's monitor supports, every one the AXI rules allow: 1, 2, 4, 8 or
  // 16 beats (FIXED only with 1), at most 128 bytes, aligned to the total (over several
  // granules where the total exceeds one). Another exclusive burst is answered OKAY on the read
  // (no reservation) and fails on the write (OKAY, nothing written).
  function bit excl_ok(elb_axi_txn t);
    int unsigned total;
    total = t.beats() << t.size;
    if (!t.lock || !cfg.excl_en) return 0;
    if (!(t.beats() inside {1, 2, 4, 8, 16})) return 0;
    if (t.burst == 2'd0 && t.beats() != 1) return 0;
    if (total > 128) return 0;
    return (t.addr % 64'(total)) == 0;
  endfunction

  // The master's rules (elb_axi_burst::legal); with excl_break_ok an exclusive burst that is
  // legal as a normal burst passes and is counted.
  function void check_legal(elb_axi_txn t);
    string why;
    string why_n;
    bit ok_n;
    if (elb_axi_burst::legal(t, cfg.bus_bytes, why)) return;
    if (excl_break_ok && t.lock) begin
      t.lock = 0;
      ok_n   = elb_axi_burst::legal(t, cfg.bus_bytes, why_n);
      t.lock = 1;
      if (ok_n) begin
        n_excl_break++;
        return;
      end
    end
    fail({"illegal burst sent: ", why});
  endfunction

  static function int unsigned key(int unsigned port, bit [7:0] id);
    return port * 256 + int'(id);
  endfunction

  function void fail(string msg);
    n_fail++;
    if (n_printed < max_print) $display("ELB_TB_ERROR: sb: %s (t=%0t)", msg, $time);
    else if (n_printed == max_print) $display("ELB_TB_ERROR: sb: further errors not printed");
    n_printed++;
  endfunction

  // AXI ordering needs the oldest read in flight: records older than it may be pruned.
  function longint unsigned oldest_read();
    longint unsigned t;
    t = now_ps();
    foreach (rd_q[k]) foreach (rd_q[k][i]) if (rd_q[k][i].t_addr < t) t = rd_q[k][i].t_addr;
    return t;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------------------
  function void write_addr(elb_axi_txn t);
    elb_ref_wrec recs[$];
    bit [63:0] gl[$];
    check_legal(t);
    wr_q[key(t.port, t.id)].push_back(t);
    model.write_begin(t, recs);
    if (fwall != null) begin
      fw_decide(t);
      // Denied granules are never written.
      for (int i = recs.size() - 1; i >= 0; i--) begin
        if (!t.fw_denied(recs[i].gaddr)) continue;
        model.get(recs[i].gaddr).remove(recs[i]);
        recs.delete(i);
      end
    end
    wr_recs[t.uid] = recs;
    // Any write to a reserved granule may clear the reservation (a denied one never reaches
    // the pool and snoops nothing).
    elb_axi_burst::granules(t, cfg.gran_bytes, gl);
    if (t.fw_any_denied()) gl.delete();
    foreach (resv[k]) begin
      if (t.lock && resv[k].port == t.port && resv[k].id == t.id) continue;
      foreach (gl[i]) if (resv[k].covers(gl[i])) resv[k].maybe_clear = 1;
    end
    if (cov != null) cov.sample_req(t);
  endfunction

  function void write_resp(int unsigned port, bit [7:0] id, bit [1:0] resp, longint unsigned now);
    int unsigned k;
    elb_axi_txn t;
    bit ok;
    bit [1:0] exp_a, exp_b;
    string msg;
    k = key(port, id);
    n_b++;
    n_resp[resp]++;
    if (!wr_q.exists(k) || wr_q[k].size() == 0) begin
      fail($sformatf("B on port %0d with BID %0h and no outstanding write of that ID", port, id));
      return;
    end
    t = wr_q[k].pop_front();
    t.bresp = resp;
    t.t_done = now;
    t.t_first = now;
    model.t_min_read = oldest_read();
    // Expected response(s)
    exp_a = RESP_OKAY;
    exp_b = RESP_OKAY;
    if (cfg.is_decerr(t.addr)) begin
      exp_a = RESP_SLVERR;
      exp_b = RESP_SLVERR;
    end else if (t.lock && !t.fw_any_denied()) begin
      expect_excl_write(t, exp_a, exp_b);
    end
    if (t.exp_slverr || t.fw_any_denied()) begin
      exp_a = RESP_SLVERR;
      exp_b = RESP_SLVERR;
    end
    ok = (resp == exp_a) || (resp == exp_b);
    if (!ok) begin
      msg = $sformatf("%s: BRESP %0d, expected %0d", t.sprint(), resp, exp_a);
      if (exp_b != exp_a) msg = {msg, $sformatf(" or %0d", exp_b)};
      fail(msg);
    end else begin
      n_pass++;
    end
    // Effect on the model
    if (wr_recs.exists(t.uid)) begin
      bit done_ok;
      done_ok = !(t.lock && resp != RESP_EXOKAY) && resp != RESP_SLVERR;
      if (t.lock && !cfg.excl_en) done_ok = (resp == RESP_OKAY);
      if (t.lock && cfg.excl_en && !excl_ok(t)) done_ok = 0;
      // The allowed granules of a burst the firewall denies in part are written.
      if (t.fw_any_denied() && !t.lock) done_ok = 1;
      model.write_end(wr_recs[t.uid], done_ok, now);
      if (done_ok) note_write_done(t, now);
      wr_recs.delete(t.uid);
    end
    if (cov != null) cov.sample_resp(1, resp);
  endfunction

  // A completed write certainly clears reservations taken before it started.
  function void note_write_done(elb_axi_txn t, longint unsigned now);
    bit [63:0] gl[$];
    elb_axi_burst::granules(t, cfg.gran_bytes, gl);
    foreach (resv[k]) begin
      if (t.lock && resv[k].port == t.port && resv[k].id == t.id) continue;
      foreach (gl[i]) begin
        if (!resv[k].covers(gl[i])) continue;
        if (resv[k].t_done != T_INF && t.t_addr > resv[k].t_done && now < resv[k].clear_t)
          resv[k].clear_t = now;
      end
    end
  endfunction

  function void expect_excl_write(elb_axi_txn t, output bit [1:0] exp_a, output bit [1:0] exp_b);
    int unsigned k;
    k = key(t.port, t.id);
    if (!cfg.excl_en) begin
      exp_a = RESP_OKAY;
      exp_b = RESP_OKAY;
      return;
    end
    // A write that certainly fails is dropped by the port and leaves the ID's reservation as it
    // is; one that may pass clears it (at its transfer, or a snoop already did).
    if (!excl_ok(t)) begin
      exp_a = RESP_OKAY;
      exp_b = RESP_OKAY;
      return;
    end
    if (!resv.exists(
            k
        ) || !resv[k].same_burst(
            t
        ) || !resv[k].read_ok || resv[k].t_done == T_INF) begin
      exp_a = RESP_OKAY;
      exp_b = RESP_OKAY;
    end else if (resv[k].clear_t < t.t_addr) begin
      exp_a = RESP_OKAY;
      exp_b = RESP_OKAY;
    end else if (resv[k].maybe_clear || resv[k].clear_t != T_INF) begin
      exp_a = RESP_EXOKAY;
      exp_b = RESP_OKAY;
    end else begin
      exp_a = RESP_EXOKAY;
      exp_b = RESP_EXOKAY;
    end
    if (exp_a == RESP_EXOKAY && resv.exists(k)) begin
      resv.delete(k);
      if (resv_cnt[t.port] > 0) resv_cnt[t.port]--;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------
  function void read_addr(elb_axi_txn t);
    check_legal(t);
    t.rbeats = 0;
    t.rdata  = new[t.beats()];
    t.rresp  = new[t.beats()];
    rd_q[key(t.port, t.id)].push_back(t);
    if (fwall != null) fw_decide(t);
    if (excl_ok(t) && !cfg.is_decerr(t.addr) && !t.fw_any_denied()) begin
      elb_excl_resv r;
      int unsigned  k;
      k = key(t.port, t.id);
      if (!resv.exists(k)) resv_cnt[t.port]++;
      r = new();
      r.port = t.port;
      r.id = t.id;
      r.addr = t.addr;
      r.len = t.len;
      r.size = t.size;
      r.burst = t.burst;
      r.t_set = t.t_addr;
      elb_axi_burst::granules(t, cfg.gran_bytes, r.grans);
      // A write in flight to the granules may land after the reservation.
      foreach (wr_recs[u])
      foreach (wr_recs[u][i]) if (r.covers(wr_recs[u][i].gaddr)) r.maybe_clear = 1;
      resv[k] = r;
      // More reservations than monitor entries: any of them may be evicted.
      if (resv_cnt[t.port] > cfg.hw.excl_entries) begin
        foreach (resv[j]) if (resv[j].port == t.port) resv[j].maybe_clear = 1;
      end
    end
    if (cov != null) cov.sample_req(t);
  endfunction

  // Returns 1 when the beat completes a read burst.
  function bit read_beat(int unsigned port, bit [7:0] id, dv_data_t data, bit [1:0] resp, bit last,
                         longint unsigned now);
    int unsigned k, n, lo, hi;
    elb_axi_txn t;
    bit ok, decerr, fw_deny;
    bit [63:0] a, base;
    int unsigned st;
    string msg;
    k = key(port, id);
    n_rbeats++;
    n_resp[resp]++;
    if (!rd_q.exists(k) || rd_q[k].size() == 0) begin
      fail($sformatf("R on port %0d with RID %0h and no outstanding read of that ID", port, id));
      return last;
    end
    t = rd_q[k][0];
    n = t.rbeats;
    t.rdata[n] = data;
    t.rresp[n] = resp;
    if (n == 0) begin
      t.t_first = now;
      if (perf != null) perf.read_first(t, now);
    end
    ok  = 1;
    msg = "";
    if (last != (n == t.len)) begin
      ok  = 0;
      msg = $sformatf("RLAST %0d on beat %0d of %0d", last, n, t.beats());
    end
    a = elb_axi_burst::beat_addr(t, n);
    elb_axi_burst::beat_lanes(t, n, cfg.bus_bytes, lo, hi);
    base = (a / 64'(cfg.bus_bytes)) * 64'(cfg.bus_bytes);
    decerr = cfg.is_decerr(t.addr);
    fw_deny = t.fw_denied(model.gran_of(a));
    // Response code
    if (fw_deny) begin
      n_fw_rbeats++;
      if (resp != RESP_SLVERR) begin
        ok = 0;
        msg = {
          msg, $sformatf(" RRESP %0d on a granule the firewall denies (expected SLVERR)", resp)
        };
      end
      if (data != '0) begin
        ok  = 0;
        msg = {msg, " nonzero data on a granule the firewall denies"};
      end
    end else if (decerr) begin
      st = 0;
      if (resp != RESP_SLVERR) begin
        ok  = 0;
        msg = {msg, $sformatf(" RRESP %0d on a decode error (expected SLVERR)", resp)};
      end
    end else begin
      bit [1:0] good;
      st   = model.status_set(a, t.t_addr, now);
      good = excl_ok(t) ? RESP_EXOKAY : RESP_OKAY;
      if ((st & ST_UNKNOWN) != 0) n_rbeats_unknown++;
      if ((st & ST_UNKNOWN) == 0) begin
        bit allowed;
        allowed = 0;
        if ((st & ST_VALID) != 0 && resp == good) allowed = 1;
        if ((st & ST_POISON) != 0 && resp == RESP_SLVERR) allowed = 1;
        if (!allowed) begin
          ok = 0;
          msg = {
            msg,
            $sformatf(
                " RRESP %0d, expected %s%s",
                resp,
                str_if(
                    (st & ST_VALID) != 0, $sformatf("%0d ", good), ""
                ),
                str_if(
                    (st & ST_POISON) != 0, "SLVERR (poisoned)", ""
                )
            )
          };
        end
      end else if (resp == RESP_DECERR) begin
        ok  = 0;
        msg = {msg, " RRESP DECERR is never returned"};
      end
      if (t.lock && resp != RESP_EXOKAY) begin
        int unsigned rk;
        rk = key(t.port, t.id);
        if (resv.exists(rk)) resv[rk].read_ok = 0;
      end
    end
    // Data of the active lanes (only where the response carries data)
    if (!decerr && !fw_deny && (resp == RESP_OKAY || resp == RESP_EXOKAY)) begin
      for (int unsigned b = lo; b <= hi; b++) begin
        bit [7:0] vals[$];
        bit unknown, match;
        bit [7:0] got;
        got = data[8*b+:8];
        model.byte_values(base + 64'(b), t.t_addr, now, vals, unknown);
        if (unknown) begin
          n_bytes_unknown++;
          continue;
        end
        n_bytes_checked++;
        match = 0;
        foreach (vals[i]) if (vals[i] == got) match = 1;
        if (!match) begin
          ok = 0;
          msg = {
            msg, $sformatf(" byte %0h = %02h, expected %s", base + 64'(b), got, vals_str(vals))
          };
          break;
        end
      end
    end
    if (ok) n_pass++;
    else fail($sformatf("%s beat %0d: %s", t.sprint(), n, msg));
    if (perf != null) perf.beat(t.port, 0, hi - lo + 1, now);
    t.rbeats++;
    if (last || t.rbeats == t.beats()) begin
      void'(rd_q[k].pop_front());
      t.t_done = now;
      if (t.lock) begin
        int unsigned rk;
        rk = key(t.port, t.id);
        if (resv.exists(rk)) resv[rk].t_done = now;
      end
      if (cov != null) cov.sample_resp(0, t.rresp[0]);
      return 1;
    end
    return 0;
  endfunction

  // Firewall decision of every granule of t, with its coverage.
  function void fw_decide(elb_axi_txn t);
    fwall.decide(t, cfg);
    if (fw_cov != null) fw_cov.sample_burst(t, fwall);
  endfunction

  static function string vals_str(ref bit [7:0] vals[$]);
    string s;
    s = "";
    foreach (vals[i]) s = {s, str_if(i == 0, "", "|"), $sformatf("%02h", vals[i])};
    if (vals.size() == 0) s = "(no possible value)";
    return s;
  endfunction

  function void write_beat(int unsigned port, int unsigned nbytes, longint unsigned now);
    if (perf != null) perf.beat(port, 1, nbytes, now);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------
  // A port reset drops the port's outstanding bursts: reads are forgotten, writes may or may
  // not have taken effect (model.write_lost), reservations are gone.
  function void drop_port(int unsigned port);
    int unsigned nr, nw;
    nr = 0;
    nw = 0;
    foreach (rd_q[k]) begin
      if (k / 256 != port) continue;
      nr += rd_q[k].size();
      foreach (rd_q[k][i]) rd_q[k][i].dropped = 1;
      rd_q[k].delete();
    end
    foreach (wr_q[k]) begin
      if (k / 256 != port) continue;
      foreach (wr_q[k][i]) begin
        elb_axi_txn t = wr_q[k][i];
        t.dropped = 1;
        if (wr_recs.exists(t.uid)) begin
          model.write_lost(wr_recs[t.uid]);
          wr_recs.delete(t.uid);
        end
        nw++;
      end
      wr_q[k].delete();
    end
    foreach (resv[k]) if (resv[k].port == port) resv.delete(k);
    resv_cnt[port] = 0;
    $display("[tb] port %0d reset: %0d reads and %0d writes in flight dropped", port, nr, nw);
  endfunction

  // A core reset loses the DRAM content and every burst in flight.
  function void drop_all();
    for (int unsigned p = 0; p < cfg.num_ports; p++) drop_port(p);
    model.clear();
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (rd_q[k]) n += rd_q[k].size();
    foreach (wr_q[k]) n += wr_q[k].size();
    return n;
  endfunction

  // End of test: anything still outstanding never got its response.
  function void final_check();
    foreach (rd_q[k])
    foreach (rd_q[k][i])
    fail($sformatf(
         "%s: no response by the end of the test (%0d of %0d beats)",
         rd_q[k][i].sprint(),
         rd_q[k][i].rbeats,
         rd_q[k][i].beats()
         ));
    foreach (wr_q[k])
    foreach (wr_q[k][i]) fail($sformatf("%s: no B by the end of the test", wr_q[k][i].sprint()));
  endfunction

  function string stats();
    return $sformatf(
        {
          "%0d R beats (%0d of unwritten granules: response and data not checked), %0d B, ",
          "%0d bytes checked, %0d bytes not checked (unknown), ",
          "responses OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d"
        },
        n_rbeats,
        n_rbeats_unknown,
        n_b,
        n_bytes_checked,
        n_bytes_unknown,
        n_resp[0],
        n_resp[1],
        n_resp[2],
        n_resp[3]
    );
  endfunction
endclass
