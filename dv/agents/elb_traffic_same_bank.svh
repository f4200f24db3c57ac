// elb_traffic_same_bank: single-granule reads and writes aimed at the bank of a lead raster
// stream (the display): every burst goes to the rank and bank (BA) of the lead's next read, the
// oldest burst of the lead not yet answered (or the next one it will make), in a random bank
// group and a random row of rows[] other than the lead's row, at a random granule column. So
// every request meets the lead's open row in a row conflict or queues in a bank beside it. The
// address comes from the programmed map (elb_dv_cfg::sys_addr, checked back by dram_addr).
// Of the writes, partial_pct percent carry random byte strobes (at least one cleared, at least
// one set: a read-modify-write); the others set every strobe.
class elb_traffic_same_bank extends elb_traffic;
  elb_traffic_raster lead;
  int unsigned rows[$];  // candidate rows (filled before); the lead's row is never taken
  int unsigned rd_pct = 50;
  int unsigned partial_pct = 50;

  function new(elb_dv_cfg c, int unsigned p, string t, elb_traffic_raster l);
    super.new(c, p, t);
    lead = l;
    lead.keep_made = 1;
  endfunction

  // System address of the lead's next read: the oldest made burst without its first R beat.
  function bit [63:0] lead_addr();
    while (lead.made_q.size() > 0 && (lead.made_q[0].t_first != 0 || lead.made_q[0].dropped))
    void'(lead.made_q.pop_front());
    if (lead.made_q.size() > 0) return lead.made_q[0].addr;
    return lead.next_addr();
  endfunction

  function bit [63:0] pick_addr();
    int unsigned rank, bg, ba, row, gcol, row2, nrow;
    int unsigned m_rank, m_bg, m_ba, m_row, m_gcol;  // the address mapped back
    bit [63:0] a;
    cfg.dram_addr(lead_addr(), rank, bg, ba, row, gcol);
    bg   = $urandom_range(cfg.hw.num_bg - 1);
    nrow = 0;
    foreach (rows[i]) if (rows[i] != row) nrow++;
    if (nrow == 0) $fatal(1, "ELB_TB_ERROR: same_bank: no candidate row other than the lead's");
    do row2 = rows[$urandom_range(rows.size()-1)]; while (row2 == row);
    gcol = $urandom_range((1 << cfg.gcol_w) - 1);
    a = cfg.sys_addr(rank, bg, ba, row2, gcol);
    cfg.dram_addr(a, m_rank, m_bg, m_ba, m_row, m_gcol);
    if (m_rank != rank || m_bg != bg || m_ba != ba || m_row != row2 || m_gcol != gcol)
      $fatal(1, "ELB_TB_ERROR: same_bank: address %0h does not map back to its granule", a);
    return a;
  endfunction

  // One single-granule burst of the given direction.
  function elb_axi_txn make_rw(bit write);
    elb_axi_txn t;
    t = make_incr(write, pick_addr(), cfg.gran_bytes);
    t.port = port;
    t.tag = tag;
    made++;
    if (write && $urandom_range(99) < partial_pct) begin
      int unsigned n_set, n_clr;
      do begin
        n_set = 0;
        n_clr = 0;
        for (int unsigned n = 0; n < t.beats(); n++)
        for (int unsigned b = 0; b < cfg.bus_bytes; b++) begin
          t.strb[n][b] = 1'($urandom_range(1));
          if (t.strb[n][b]) n_set++;
          else n_clr++;
        end
      end while (n_set == 0 || n_clr == 0);
    end
    return t;
  endfunction

  virtual function elb_axi_txn gen();
    return make_rw($urandom_range(99) >= rd_pct);
  endfunction
endclass
