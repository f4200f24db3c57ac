// elb_axi_agent: the transaction side of one AXI4 master port. Tests push bursts into its queues;
// the pin-level master elb_tb_axi_master takes them from here, keeping at most max_wr_out /
// max_rd_out bursts outstanding per direction, and reports every handshake back, which the agent
// passes to the scoreboard. Knobs: random idle cycles between bursts, W valid gaps, and the
// probability of BREADY and RREADY per cycle (backpressure).
class elb_axi_agent;
  int unsigned port;
  elb_dv_cfg cfg;
  elb_scoreboard sb;
  bit enabled;  // the port is out of reset and may issue
  elb_axi_txn aw_q[$];  // writes waiting for the AW channel
  elb_axi_txn ar_q[$];  // reads waiting for the AR channel
  elb_axi_txn w_q[$];  // writes whose AW was presented, waiting for their W beats
  int unsigned wr_out;
  int unsigned rd_out;
  int unsigned max_wr_out = 8;
  int unsigned max_rd_out = 8;
  int unsigned bready_pct = 100;
  int unsigned rready_pct = 100;
  int unsigned wvalid_pct = 100;
  int unsigned aw_gap_max = 0;
  int unsigned ar_gap_max = 0;
  int unsigned n_wr_sent;
  int unsigned n_rd_sent;
  int unsigned n_wr_done;
  int unsigned n_rd_done;
  int unsigned n_addr_hs;  // AW and AR handshakes
  bit debug;  // +DV_DEBUG: print every handshake

  function new(int unsigned p, elb_dv_cfg c, elb_scoreboard s);
    port = p;
    cfg = c;
    sb = s;
    enabled = 1;
    wr_out = 0;
    rd_out = 0;
    n_wr_sent = 0;
    n_rd_sent = 0;
    n_wr_done = 0;
    n_rd_done = 0;
    n_addr_hs = 0;
    debug = $test$plusargs("DV_DEBUG");
  endfunction

  // Sets the backpressure knobs in one call (percent of cycles with READY high).
  function void set_backpressure(int unsigned b_pct, int unsigned r_pct, int unsigned w_pct);
    bready_pct = b_pct;
    rready_pct = r_pct;
    wvalid_pct = w_pct;
  endfunction

  function void push(elb_axi_txn t);
    t.port = port;
    t.id   = t.id & 8'((1 << cfg.id_w) - 1);
    if (t.write) aw_q.push_back(t);
    else ar_q.push_back(t);
  endfunction

  function int unsigned pending();
    return aw_q.size() + ar_q.size();
  endfunction

  function bit idle();
    return aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && wr_out == 0 && rd_out == 0;
  endfunction

  // ---- called by the pin-level master ----
  function elb_axi_txn next_aw();
    elb_axi_txn t;
    if (!enabled || aw_q.size() == 0 || wr_out >= max_wr_out) return null;
    t = aw_q.pop_front();
    t.t_issue = now_ps();
    if (debug) $display("[axi%0d] %0t AW presented %s", port, $time, t.sprint());
    wr_out++;
    n_wr_sent++;
    w_q.push_back(t);
    return t;
  endfunction

  function elb_axi_txn next_w();
    if (w_q.size() == 0) return null;
    return w_q.pop_front();
  endfunction

  function elb_axi_txn next_ar();
    elb_axi_txn t;
    if (!enabled || ar_q.size() == 0 || rd_out >= max_rd_out) return null;
    t = ar_q.pop_front();
    t.t_issue = now_ps();
    rd_out++;
    n_rd_sent++;
    return t;
  endfunction

  function void aw_hs(elb_axi_txn t);
    t.t_addr = now_ps();
    n_addr_hs++;
    if (debug) $display("[axi%0d] %0t AW %s", port, $time, t.sprint());
    sb.write_addr(t);
  endfunction

  function void w_beat(elb_axi_txn t, int unsigned n);
    t.t_wbeat.push_back(now_ps());
    sb.write_beat(port, $countones(t.strb[n]), now_ps());
  endfunction

  function void b_hs(bit [7:0] id, bit [1:0] resp);
    if (wr_out > 0) wr_out--;
    n_wr_done++;
    if (debug) $display("[axi%0d] %0t B id=%0h resp=%0d", port, $time, id, resp);
    sb.write_resp(port, id, resp, now_ps());
  endfunction

  function void ar_hs(elb_axi_txn t);
    t.t_addr = now_ps();
    n_addr_hs++;
    if (debug) $display("[axi%0d] %0t AR %s", port, $time, t.sprint());
    sb.read_addr(t);
  endfunction

  function void r_hs(bit [7:0] id, dv_data_t data, bit [1:0] resp, bit last);
    if (debug) $display("[axi%0d] %0t R id=%0h resp=%0d last=%0d", port, $time, id, resp, last);
    void'(sb.read_beat(port, id, data, resp, last, now_ps()));
    if (last) begin
      if (rd_out > 0) rd_out--;
      n_rd_done++;
    end
  endfunction

  function bit pick_bready();
    return $urandom_range(99) < bready_pct;
  endfunction

  function bit pick_rready();
    return $urandom_range(99) < rready_pct;
  endfunction

  function bit pick_wvalid();
    return $urandom_range(99) < wvalid_pct;
  endfunction

  function int unsigned pick_aw_gap();
    return (aw_gap_max == 0) ? 0 : $urandom_range(aw_gap_max);
  endfunction

  function int unsigned pick_ar_gap();
    return (ar_gap_max == 0) ? 0 : $urandom_range(ar_gap_max);
  endfunction

  // Port reset: everything queued or in flight is dropped (the scoreboard forgets it).
  function void reset_port();
    foreach (aw_q[i]) aw_q[i].dropped = 1;
    foreach (ar_q[i]) ar_q[i].dropped = 1;
    foreach (w_q[i]) w_q[i].dropped = 1;
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    wr_out = 0;
    rd_out = 0;
    sb.drop_port(port);
  endfunction
endclass
