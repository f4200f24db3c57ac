// elb_test_col_rate: column-command rate of the scheduler path, counted on the DFI. Rank 0, one
// row per bank, written first, so that under the open page policy every request is a row hit.
// (a) two ports read one bank, whose queue always holds row hits: one column command every
//     tCCD_L; (b) several ports read 256-byte bursts over every bank group: one every tCCD_S
//     (every core cycle in vision_main); (c) the same as writes. Targets from the timing
//     registers and the architecture's core-clock rule; refresh postponement 1, no pull-in.
// Slot rule, in DRAM clocks from the DFI event log: a core cycle without a column command of
// rank 0 is a lost slot when DDR4 timing allowed one there to an open bank of the run (its ACT
// tRCD before, tCCD_L after the last column command of its bank group, tCCD_S after the last one
// of the rank) with a queued request (inserted into its pool at least ins_lag core cycles
// before, by the insertion logs, and not yet issued). A refresh of rank 0 owns the span from the
// last column command before its closing precharge to the end of its reopening (every bank of
// the run with a queued request open again, tRCD met): no slot of its closing part is lost, no
// slot of the span counts against the supply, after the REF a bank counts from its own ACT +
// tRCD, and the rate is taken over the intervals between column commands outside the spans.
// Any other precharge of a run bank fails (no request misses). Fails on any lost slot, and in
// (a) and (b) on a slot that timing allowed but the traffic left without a queued request, on
// fewer than min_cmds commands or no REF in the window; (c) prints such slots as port-limited.
// The scoreboard checks every beat; the written region is read back at the end.
class elb_test_col_rate extends elb_test_base;
  int unsigned min_cmds = 2000;  // column commands a read run must hold
  int unsigned warm = 600;  // core cycles of traffic before a run's window opens
  // A request counts as queued for a slot from ins_lag core cycles after its pool insertion in
  // cycle k: the transaction scheduler shows a new entry as a candidate from k + 5 at the earliest
  // (insertion stage, two pick stages, load), the bank machine registers its request in the cycle
  // it sees it, the command scheduler grants it in the next and the DFI command follows in k + 8
  // (transaction scheduler, bank machine and command scheduler specifications, "Latency"); two
  // cycles of margin.
  int unsigned ins_lag = 10;
  int unsigned row_sel = 5;  // the row of every bank of the run
  int unsigned max_show = 8;  // lost slots printed per run

  // Per-run results
  int unsigned r_cmds;
  int unsigned r_lost;
  int unsigned r_short;
  int unsigned r_excl;
  int unsigned r_refs;
  int unsigned r_cycles;

  function new(elb_tb_env e);
    super.new(e, "col_rate");
  endfunction

  function int unsigned nbank_rank();
    return env.cfg.hw.num_bg * env.cfg.hw.banks_per_bg;
  endfunction

  // Bank of rank 0 (bg * banks_per_bg + ba) of a granule key, or -1 for another rank.
  function int key_bank(longint key);
    int unsigned rank, bg, ba;
    rank = int'((key >> 40) & 1);
    bg   = int'((key >> 36) & 3);
    ba   = int'((key >> 32) & 3);
    if (rank != 0) return -1;
    return int'(bg * env.cfg.hw.banks_per_bg + ba);
  endfunction

  static function bit is_col(int unsigned k);
    return k == elb_dfi_ev::EV_RD || k == elb_dfi_ev::EV_RDA || k == elb_dfi_ev::EV_WR ||
           k == elb_dfi_ev::EV_WRA;
  endfunction

  // One run: the feeders of ports [0, np) from g[], a window of n core cycles after warm-up,
  // then the slot analysis. one_bank: only bank 0 of rank 0 belongs to the run.
  task measure(string what, int unsigned np, elb_traffic g[DV_MAX_PORTS], bit write, bit one_bank,
               int unsigned n, int unsigned tgt_cycles, bit need_supply);
    longint unsigned w0, w1;
    bit ok;
    env.dfi_ev.delete();
    env.dfi_ev_max  = 1 << 22;
    env.dfi_ev_lost = 0;
    env.ins_cycle.delete();
    env.ins_port.delete();
    env.ins_id.delete();
    env.ins_key.delete();
    env.rmw_log_reset();
    env.dfi_log_on = 1;
    env.ins_log_on = !write;
    env.rmw_log_on = write;
    for (int unsigned p = 0; p < np; p++) begin
      automatic int unsigned pp = p;
      fork
        env.feed(pp, g[pp], 8);
      join_none
    end
    env.wait_core(warm);
    w0 = env.vif.core_cycle;
    env.wait_core(n);
    w1 = env.vif.core_cycle;
    for (int unsigned p = 0; p < np; p++) env.feed_stop[p] = 1;
    wait fork;
    env.drain(50000, ok);
    env.wait_core(100);
    env.dfi_log_on = 0;
    env.ins_log_on = 0;
    env.rmw_log_on = 0;
    analyse(what, write, one_bank, w0, w1, tgt_cycles, need_supply);
  endtask

  // Slot analysis of one run over the logs (see the header).
  function void analyse(string what, bit write, bit one_bank, longint unsigned w0,
                        longint unsigned w1, int unsigned tgt_cycles, bit need_supply);
    int unsigned ratio, nb, nbg, bpg;
    int col_phase;
    longint ins_c[$];  // insertion cycles of the run's requests, per bank in order
    int ins_b[$];
    int unsigned n_ins, n_col_all;
    longint unsigned ref_at[$];  // REF cycles of rank 0
    longint unsigned last_col_before[$];  // last column cycle of rank 0 before each REF
    bit open[];
    bit known[];  // the bank's state is known from the log (else its first command tells it)
    longint ready[];  // DRAM clock from which a column command to the bank is legal
    longint last_bg[];
    longint last_col;
    int pend[];  // queued requests per bank (inserted ins_lag before, not yet issued)
    int unsigned ii, ei;
    int unsigned n_shown, n_bad_pre, n_legal_err;
    longint ref_first_col[$];
    longint reopen_end[$];  // first cycle after a REF with every bank of the run open and ready
    int reopen_wait;
    longint cc[$];  // column command cycles of rank 0 in the window
    longint short_c[$];  // cycles allowed by timing without a queued request
    int unsigned n_incl;
    longint sum_incl;
    bit in_run[];
    ratio = env.cfg.hw.dfi_ratio;
    nb = nbank_rank();
    nbg = env.cfg.hw.num_bg;
    bpg = env.cfg.hw.banks_per_bg;
    open = new[nb];
    known = new[nb];
    ready = new[nb];
    pend = new[nb];
    in_run = new[nb];
    last_bg = new[nbg];
    foreach (open[b]) begin
      open[b]   = 0;
      known[b]  = 0;
      ready[b]  = 0;
      pend[b]   = 0;
      in_run[b] = one_bank ? (b == 0) : 1;
    end
    foreach (last_bg[i]) last_bg[i] = -1000;
    last_col = -1000;
    r_cmds = 0;
    r_lost = 0;
    r_short = 0;
    r_excl = 0;
    r_refs = 0;
    r_cycles = int'(w1 - w0);
    n_shown = 0;
    n_bad_pre = 0;
    n_legal_err = 0;
    if (env.dfi_ev_lost != 0)
      env.error($sformatf("%s: %0d DFI events lost from the log", what, env.dfi_ev_lost));
    // Insertions of the run's requests (every request of a run is to rank 0).
    if (!write) begin
      foreach (env.ins_cycle[i]) begin
        ins_c.push_back(longint'(env.ins_cycle[i]));
        ins_b.push_back(key_bank(env.ins_key[i]));
      end
    end else begin
      foreach (env.wins_cycle[i]) begin
        ins_c.push_back(longint'(env.wins_cycle[i]));
        ins_b.push_back(key_bank(env.wins_key[i]));
      end
    end
    n_ins = ins_c.size();
    foreach (ins_b[i]) begin
      if (ins_b[i] < 0 || !in_run[ins_b[i]]) begin
        env.error($sformatf(
                  "%s: a request outside the run's banks was inserted (cycle %0d)", what, ins_c[i]
                  ));
        return;
      end
    end
    // Column phase, column count, REFs of rank 0 and the last column command before each.
    col_phase = -1;
    n_col_all = 0;
    begin
      longint lc;
      lc = -1;
      foreach (env.dfi_ev[i]) begin
        elb_dfi_ev e = env.dfi_ev[i];
        if (is_col(e.kind)) begin
          n_col_all++;
          if (col_phase < 0) col_phase = int'(e.phase);
          else if (int'(e.phase) != col_phase)
            env.error($sformatf(
                      "%s: column commands on phases %0d and %0d", what, col_phase, e.phase));
          if (e.rank == 0) lc = longint'(e.cycle);
          if ((e.kind == elb_dfi_ev::EV_WR || e.kind == elb_dfi_ev::EV_WRA) != write)
            env.error($sformatf("%s: a column command of the other direction: %s", what, e.sprint()
                      ));
        end
        if (e.kind == elb_dfi_ev::EV_REF && e.rank == 0) begin
          ref_at.push_back(e.cycle);
          last_col_before.push_back(lc);
          ref_first_col.push_back(-1);
          reopen_end.push_back(-1);
        end
      end
    end
    if (col_phase < 0) begin
      env.error($sformatf("%s: no column command on the DFI", what));
      return;
    end
    // Every request of the run reached the DFI by its own column command (no forwarding, no
    // merge): the per-bank queue counts below rest on it.
    if (n_col_all != n_ins)
      env.error(
          $sformatf(
          "%s: %0d requests inserted but %0d column commands on the DFI", what, n_ins, n_col_all));
    // Walk the core cycles; events of cycle c are applied after the slot of c is judged.
    ii = 0;
    ei = 0;
    reopen_wait = -1;
    for (longint c = longint'(env.dfi_ev[0].cycle); c <= longint'(w1); c++) begin
      longint s;
      bit col_here;
      bit in_ref;
      // Insertions that count as queued from this cycle.
      while (ii < n_ins && ins_c[ii] + longint'(ins_lag) <= c) begin
        pend[ins_b[ii]]++;
        ii++;
      end
      s = c * longint'(ratio) + longint'(col_phase);
      col_here = 0;
      for (int unsigned k = ei; k < env.dfi_ev.size() && env.dfi_ev[k].cycle == c; k++)
      if (is_col(env.dfi_ev[k].kind) && env.dfi_ev[k].rank == 0) col_here = 1;
      in_ref = 0;
      foreach (ref_at[r]) begin
        if (c > last_col_before[r] && c <= longint'(ref_at[r])) in_ref = 1;
      end
      if (c >= longint'(w0) && c < longint'(w1)) begin
        if (col_here) begin
          r_cmds++;
          cc.push_back(c);
        end else if (in_ref) begin
          // The refresh's closing span: neither lost nor counted.
        end else begin
          bit t_ok, q_ok;
          int unsigned cand;
          t_ok = 0;
          q_ok = 0;
          cand = 0;
          for (int unsigned b = 0; b < nb; b++) begin
            if (!in_run[b] || !open[b] || ready[b] > s) continue;
            if (s - last_col < longint'(env.cfg.tm.ccd_s)) continue;
            if (s - last_bg[b/bpg] < longint'(env.cfg.tm.ccd_l)) continue;
            t_ok = 1;
            if (pend[b] > 0) begin
              q_ok = 1;
              cand = b;
            end
          end
          if (q_ok) begin
            r_lost++;
            if (n_shown < max_show) begin
              n_shown++;
              env.error($sformatf(
                        "%s: lost slot in core cycle %0d: bank %0d (bg %0d ba %0d) %s %0d %s",
                        what,
                        c,
                        cand,
                        cand / bpg,
                        cand % bpg,
                        "open with",
                        pend[cand],
                        "queued requests, tCCD_S/L and tRCD met"
                        ));
            end
          end else if (t_ok) begin
            short_c.push_back(c);
          end
        end
      end
      // Apply the events of cycle c.
      while (ei < env.dfi_ev.size() && env.dfi_ev[ei].cycle == c) begin
        elb_dfi_ev e = env.dfi_ev[ei];
        longint en;
        int b;
        ei++;
        if (e.rank != 0) continue;
        en = longint'(e.cycle) * longint'(ratio) + longint'(e.phase);
        b  = int'(e.bg * bpg + e.ba);
        case (e.kind)
          elb_dfi_ev::EV_ACT: begin
            known[b] = 1;
            open[b]  = 1;
            ready[b] = en + longint'(env.cfg.tm.rcd) + longint'(env.cfg.tm.al);
          end
          elb_dfi_ev::EV_RD, elb_dfi_ev::EV_WR, elb_dfi_ev::EV_RDA, elb_dfi_ev::EV_WRA: begin
            // A bank opened before the log started: its first column command shows it open.
            if (!known[b]) begin
              known[b] = 1;
              open[b]  = 1;
              ready[b] = -1000;
            end
            if (!open[b] || ready[b] > en || en - last_col < longint'(env.cfg.tm.ccd_s) ||
                en - last_bg[e.bg] < longint'(env.cfg.tm.ccd_l)) begin
              n_legal_err++;
              if (n_legal_err <= 4)
                env.error($sformatf("%s: column command against DDR4 timing: %s", what, e.sprint()
                          ));
            end
            last_col = en;
            last_bg[e.bg] = en;
            pend[b]--;
            if (e.kind == elb_dfi_ev::EV_RDA || e.kind == elb_dfi_ev::EV_WRA) open[b] = 0;
          end
          elb_dfi_ev::EV_PRE: begin
            known[b] = 1;
            open[b]  = 0;
          end
          elb_dfi_ev::EV_PREA: begin
            foreach (open[k]) open[k] = 0;
            foreach (known[k]) known[k] = 1;
          end
          elb_dfi_ev::EV_REF: begin
            foreach (ref_at[r]) if (longint'(ref_at[r]) == c) reopen_wait = r;
          end
          default: ;
        endcase
        // A precharge of a run bank in the window that is not a refresh's closing precharge.
        if (c >= longint'(w0) && c < longint'(w1) && (e.kind == elb_dfi_ev::EV_PRE ||
            e.kind == elb_dfi_ev::EV_PREA || e.kind == elb_dfi_ev::EV_RDA ||
            e.kind == elb_dfi_ev::EV_WRA) && (e.kind == elb_dfi_ev::EV_PREA || in_run[b])) begin
          bit closing;
          closing = 0;
          foreach (ref_at[r]) if (c > last_col_before[r] && c <= longint'(ref_at[r])) closing = 1;
          if (!closing) begin
            n_bad_pre++;
            if (n_bad_pre <= 4)
              env.error($sformatf(
                        "%s: a run bank precharged outside a refresh (no request misses): %s",
                        what,
                        e.sprint()
                        ));
          end
        end
      end
      // After a REF: every bank of the run open again with tRCD met for the next slot.
      if (reopen_wait >= 0) begin
        bit all_open;
        all_open = 1;
        for (int unsigned b = 0; b < nb; b++)
        if (in_run[b] && pend[b] > 0 && (!open[b] || ready[b] > s + longint'(ratio))) all_open = 0;
        if (all_open) begin
          reopen_end[reopen_wait] = c + 1;
          reopen_wait = -1;
        end
      end
    end
    // Slots without a queued request count against the supply only outside the refresh spans
    // (while banks reopen, the queued requests may all be to banks not open yet).
    foreach (short_c[i]) begin
      bit in_span;
      in_span = 0;
      foreach (ref_at[r])
      if (short_c[i] > last_col_before[r] && (reopen_end[r] < 0 || short_c[i] < reopen_end[r]))
        in_span = 1;
      if (!in_span) r_short++;
    end
    // Rate over the intervals between consecutive column commands of the window, without those
    // that overlap a refresh's own span (from the last column command before its closing
    // precharge to the end of its reopening).
    n_incl   = 0;
    sum_incl = 0;
    for (int i = 1; i < cc.size(); i++) begin
      bit ex;
      ex = 0;
      foreach (ref_at[r])
      if (cc[i] > last_col_before[r] && (reopen_end[r] < 0 || cc[i-1] < reopen_end[r])) ex = 1;
      if (ex) r_excl += int'(cc[i] - cc[i-1]);
      else begin
        n_incl++;
        sum_incl += cc[i] - cc[i-1];
      end
    end
    // (The end of each REF's reopening is found in the walk below the events.)
    // First column command of rank 0 after each REF.
    foreach (ref_at[r]) begin
      foreach (env.dfi_ev[i]) begin
        if (env.dfi_ev[i].cycle > ref_at[r] && env.dfi_ev[i].rank == 0 && is_col(
                env.dfi_ev[i].kind
            )) begin
          ref_first_col[r] = longint'(env.dfi_ev[i].cycle);
          break;
        end
      end
    end
    foreach (ref_at[r]) begin
      if (ref_at[r] >= w0 && ref_at[r] < w1) begin
        r_refs++;
        note($sformatf(
             "%s: REF at core cycle %0d: %0d core cycles from the last column command, %s %0d %s",
             what,
             ref_at[r],
             longint'(ref_at[r]) - longint'(last_col_before[r]),
             "next column command after",
             ref_first_col[r] - longint'(ref_at[r]),
             $sformatf(
                 "(DDR4 minimum tRTP + tRP before, tRFC + tRCD = %0d nCK after)",
                 env.cfg.tm.rfc + env.cfg.tm.rcd
             )
             ));
      end
    end
    if (r_lost > max_show)
      env.error($sformatf("%s: %0d further lost slots not printed", what, r_lost - max_show));
    if (need_supply && r_short != 0)
      env.error($sformatf(
                "%s: %0d slots allowed by timing had no queued request: %s",
                what,
                r_short,
                "the traffic did not keep the run supplied, the measurement does not hold"
                ));
    if (need_supply && r_refs == 0)
      env.error($sformatf(
                "%s: no REF of rank 0 in the window: the refresh rule was not exercised", what));
    if (need_supply && r_cmds < min_cmds)
      env.error($sformatf(
                "%s: %0d column commands in the window, fewer than %0d", what, r_cmds, min_cmds));
    note($sformatf(
         "%s: window %0d core cycles (%0d..%0d), %0d column commands, %0d REF of rank 0, %s",
         what,
         r_cycles,
         w0,
         w1,
         r_cmds,
         r_refs,
         $sformatf(
             "%0d cycles excluded as the refresh's own, %0d lost, %0d without a queued request",
             r_excl,
             r_lost,
             r_short
         )
         ));
    if (n_incl == 0) begin
      env.error($sformatf("%s: no interval between column commands outside a refresh", what));
      return;
    end
    env.perf.target($sformatf("%s, column commands per core cycle", what),
                    real'(n_incl) / real'(sum_incl), 1.0 / real'(tgt_cycles), 1, "cmd/cycle",
                    $sformatf(
                    "one per %0d core cycles; %0d intervals in %0d cycles outside the refresh %s",
                    tgt_cycles,
                    n_incl,
                    sum_incl,
                    $sformatf(
                        "spans (%0d cycles); over the whole window %0.3f",
                        r_excl,
                        real'(r_cmds) / real'(r_cycles)
                    )
                    ));
  endfunction

  virtual task run();
    bit [63:0] base;
    longint unsigned bytes;
    int unsigned ratio, np, t_l, t_s, n_a, n_b, col_stride;
    elb_traffic g[DV_MAX_PORTS];
    elb_traffic_raster rg;
    ratio = env.cfg.hw.dfi_ratio;
    t_l = (env.cfg.tm.ccd_l + ratio - 1) / ratio;
    t_s = (env.cfg.tm.ccd_s + ratio - 1) / ratio;
    // Write-data slots shared by the writing ports of run (c).
    np = (env.cfg.num_ports >= 4) ? 4 : env.cfg.num_ports;
    for (int unsigned p = 0; p < np; p++) env.cfg.wr_quota_port[p] = env.cfg.hw.wr_pool / np;
    // Refresh postponement 1 and no pull-in, so that every window of two tREFI holds a REF of
    // rank 0 (with the defaults of 8 the refresh unit postpones them past a busy window or has
    // pulled them in before it).
    env.cfg.ref_postpone = 1;
    env.cfg.ref_pullin   = 0;
    note("refresh postponement 1, pull-in 0 (REF_CTRL), so that the windows hold REFs");
    bring_up();
    // Rank 0, row row_sel of every bank: the bits below the rank bit of the default map
    // (granule offset, bank group, granule column, bank) span exactly these granules.
    bytes = longint'(env.cfg.gran_bytes) * nbank_rank() * (longint'(1) << env.cfg.gcol_w);
    base  = sys_addr(0, 0, 0, row_sel, 0);
    for (longint unsigned a = 0; a < bytes; a += env.cfg.gran_bytes) begin
      int unsigned rank, bg, ba, row, gcol;
      env.cfg.dram_addr(base + a, rank, bg, ba, row, gcol);
      if (rank != 0 || row != row_sel) begin
        env.error($sformatf(
                  "address %h is not in row %0d of rank 0 under the map", base + a, row_sel));
        return;
      end
    end
    col_stride = 1 << env.cfg.map_col[0];
    note($sformatf(
         "tCCD_S %0d nCK, tCCD_L %0d nCK, DFI 1:%0d: targets one column command per %0d %s %0d %s",
         env.cfg.tm.ccd_s,
         env.cfg.tm.ccd_l,
         ratio,
         t_l,
         "core cycles to one bank, per",
         t_s,
         "core cycles over alternate bank groups"
         ));
    if (env.cfg.num_ports > 1) begin
      fork
        env.fill(0, base, bytes / 2, 4096);
        env.fill(1, base + bytes / 2, bytes / 2, 4096);
      join
    end else begin
      env.fill(0, base, bytes, 4096);
    end
    env.wait_core(1500);
    // (a) one bank: single-granule reads walking the row's granule columns of bank 0.
    n_a = min_cmds * t_l + 2 * env.perf.refi_cycles();
    for (int unsigned p = 0; p < 2 && p < env.cfg.num_ports; p++) begin
      rg =
          new(env.cfg, p, "one_bank", 0, base, env.cfg.gran_bytes, 1 << env.cfg.gcol_w, col_stride);
      rg.burst_bytes = env.cfg.gran_bytes;
      rg.y = p * (1 << (env.cfg.gcol_w - 1));
      rg.id_lo = 0;
      rg.id_hi = 3;
      g[p] = rg;
      env.axi[p].max_rd_out = 32;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    measure("(a) one bank, reads", (env.cfg.num_ports > 1) ? 2 : 1, g, 0, 1, n_a, t_l, 1);
    // (b) alternate bank groups: 256-byte reads over the whole region from np ports.
    n_b = min_cmds * t_s + 2 * env.perf.refi_cycles();
    for (int unsigned p = 0; p < np; p++) begin
      rg = new(env.cfg, p, "bank_groups", 0, base, 4096, int'(bytes / 4096), 4096);
      rg.burst_bytes = 256;
      rg.y = p * rg.lines / np;
      rg.id_lo = 0;
      rg.id_hi = 3;
      g[p] = rg;
      env.axi[p].max_rd_out = 32;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    measure("(b) alternate bank groups, reads", np, g, 0, 0, n_b, t_s, 1);
    // (c) the same pattern as writes.
    for (int unsigned p = 0; p < np; p++) begin
      rg = new(env.cfg, p, "bank_groups_wr", 1, base, 4096, int'(bytes / 4096), 4096);
      rg.burst_bytes = 256;
      rg.y = p * rg.lines / np;
      rg.id_lo = 0;
      rg.id_hi = 3;
      g[p] = rg;
      env.axi[p].max_wr_out = 16;
      env.axi[p].set_backpressure(100, 100, 100);
    end
    measure("(c) alternate bank groups, writes", np, g, 1, 0, n_b, t_s, 0);
    if (r_short != 0)
      note($sformatf(
           "(c): %0d slots without a queued write: the %0d ports did not sustain the rate %s",
           r_short,
           np,
           "(port-limited, not a scheduler loss)"
           ));
    // Read back what (c) wrote.
    rg = new(env.cfg, 0, "read_back", 0, base, 4096, int'(bytes / 4096), 4096);
    rg.burst_bytes = 256;
    rg.limit = int'(bytes / 256);
    env.feed(0, rg, 8);
    finish();
  endtask
endclass
