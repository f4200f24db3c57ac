// elb_ddr4_hammer: activation counting of one rank against row hammer, the device side of the
// activation-counting check (rule row_hammer; doc/units/rhm.rst, "Guarantee"). Per bank it counts
// the ACTs of every row in the current window and, per victim row v and aggressor row a within the
// blast radius of v, the ACTs of a since v was last activated (an activation restores a row).
// An activation counts as an ACT of its row (an event of the tracker) once a column command uses
// it; an activation closed without a column command is a victim refresh (the controller never
// opens a row for a request without serving it) and is logged, not counted. At each counted ACT
// of a row a it checks, for each victim v of a inside the array, that a's ACTs since v's last
// activation stay within the guarantee: threshold + floor(W / (K + 1)) + slack, W the bank's
// counted ACTs in the window so far (slack 0 unless a test sets it). In REF mode a REF to the rank
// counts as refreshing every victim of the rank (the device's own refresh of the rows it sampled).
// new_window(pos) starts a window: counts restart (the window's regular refresh has passed every
// row); an activation counted at or after DFI position pos moves into the new window.
class elb_ddr4_hammer;
  elb_ddr4_report rep;
  int unsigned id;
  int unsigned nbank;
  int unsigned nrows;
  // Settings
  bit on;
  bit ref_mode;
  int unsigned radius;  // 1: rows r-1, r+1 are victims of r; 2: also r-2, r+2
  int unsigned thr;  // programmed threshold
  int unsigned k;  // aggressor table entries per bank
  int unsigned slack;  // ACTs allowed beyond the guarantee (0 unless a test states a reason)
  // Counts of the current window
  int unsigned cum[ELB_DDR4_MAX_BANKS][int unsigned];  // counted ACTs of a row in the window
  int unsigned snap[ELB_DDR4_MAX_BANKS][longint];  // {victim, offset}: cum of the aggressor
  // at the victim's last activation
  int unsigned w_acts[ELB_DDR4_MAX_BANKS];
  int unsigned last_w[ELB_DDR4_MAX_BANKS];  // counted ACTs of each bank in the last window
  // The open activation of each bank
  bit act_open[ELB_DDR4_MAX_BANKS];
  int unsigned act_row[ELB_DDR4_MAX_BANKS];
  bit act_cnt[ELB_DDR4_MAX_BANKS];  // counted as an ACT of its row
  bit act_col[ELB_DDR4_MAX_BANKS];  // a column command used it
  bit act_prev[ELB_DDR4_MAX_BANKS];  // counted in the previous window at its end, unconfirmed
  longint act_t[ELB_DDR4_MAX_BANKS];
  longint act_pos[ELB_DDR4_MAX_BANKS];
  // Results
  int unsigned n_act;  // counted ACTs
  int unsigned n_check;  // (aggressor, victim) checks made
  int unsigned n_viol;
  int unsigned n_windows;
  int unsigned n_ref;
  int unsigned max_n_since;  // largest count of an aggressor since a victim's activation
  int unsigned max_n_since_bank;
  int unsigned max_n_since_row;
  int unsigned max_cum;  // largest ACT count of one row in one window
  longint unsigned empty_key[$];  // activations without a column command: bank << 32 | row
  longint empty_t[$];  // their ACT times (nCK)
  longint empty_len[$];  // ACT to PRE distance (nCK)

  function new(elb_ddr4_report r, int unsigned rank_id, int unsigned banks, int unsigned row_bits);
    rep = r;
    id = rank_id;
    nbank = banks;
    nrows = 1 << row_bits;
    on = 1'b0;
    ref_mode = 1'b0;
    radius = 1;
    thr = 0;
    k = 1;
    slack = 0;
    n_act = 0;
    n_check = 0;
    n_viol = 0;
    n_windows = 0;
    n_ref = 0;
    max_n_since = 0;
    max_n_since_bank = 0;
    max_n_since_row = 0;
    max_cum = 0;
    foreach (act_open[b]) begin
      act_open[b] = 1'b0;
      act_prev[b] = 1'b0;
      last_w[b]   = 0;
    end
    clear();
  endfunction

  // Settings of the check: mode, blast radius, threshold, table size and slack; the checks made
  // and the largest counts restart (one test phase).
  function void setup(bit en, bit refm, int unsigned rad, int unsigned t, int unsigned kk,
                      int unsigned sl);
    n_check = 0;
    max_n_since = 0;
    max_cum = 0;
    on = en;
    ref_mode = refm;
    radius = (rad >= 2) ? 2 : 1;
    thr = (t == 0) ? 1 : t;
    k = (kk == 0) ? 1 : kk;
    slack = sl;
  endfunction

  function void clear();
    for (int unsigned b = 0; b < ELB_DDR4_MAX_BANKS; b++) begin
      cum[b].delete();
      snap[b].delete();
      w_acts[b] = 0;
    end
  endfunction

  // A window starts with the activations at or after DFI position pos. An open activation from
  // before pos that no column command has used yet is counted in the ending window now (if it
  // turns out to be a victim refresh, the bank's count of that window is corrected at its PRE);
  // a counted one from pos on moves into the new window.
  function void new_window(longint pos = ELB_DDR4_NEVER);
    for (int unsigned b = 0; b < nbank; b++) begin
      act_prev[b] = 1'b0;
      if (act_open[b] && !act_cnt[b] && act_pos[b] < pos) begin
        count(b);
        act_prev[b] = 1'b1;
      end
    end
    for (int unsigned b = 0; b < nbank; b++) last_w[b] = w_acts[b];
    clear();
    n_windows++;
    for (int unsigned b = 0; b < nbank; b++) begin
      if (act_open[b] && act_cnt[b] && !act_prev[b] && act_pos[b] >= pos) begin
        w_acts[b] = 1;
        cum[b][act_row[b]] = 1;
      end
    end
  endfunction

  // The guarantee for a bank that has taken w ACTs in the window.
  function int unsigned bound(int unsigned w);
    return thr + w / (k + 1) + slack;
  endfunction

  static function longint skey(int unsigned v, int off);
    return (longint'(v) << 3) | longint'(off + 2);
  endfunction

  function int unsigned cnt(int unsigned b, int unsigned r);
    if (!cum[b].exists(r)) return 0;
    return cum[b][r];
  endfunction

  function int unsigned snp(int unsigned b, int unsigned v, int off);
    longint s = skey(v, off);
    if (!snap[b].exists(s)) return 0;
    return snap[b][s];
  endfunction

  // An executed ACT of bank b (bank index of the rank), row r, at nCK t, DFI position pos: the
  // row is restored now (as a victim of its neighbours); it is counted at its first column.
  function void act(int unsigned b, int unsigned r, longint t, longint pos);
    act_open[b] = 1'b1;
    act_row[b] = r;
    act_cnt[b] = 1'b0;
    act_col[b] = 1'b0;
    act_prev[b] = 1'b0;
    act_t[b] = t;
    act_pos[b] = pos;
    for (int d = -int'(radius); d <= int'(radius); d++) begin
      int a;
      a = int'(r) + d;
      if (d == 0 || a < 0 || a >= int'(nrows)) continue;
      snap[b][skey(r, d)] = cnt(b, a);
    end
  endfunction

  // The open activation of bank b is counted: its row's ACTs since each victim's activation.
  function void count(int unsigned b);
    int unsigned c, r;
    r = act_row[b];
    act_cnt[b] = 1'b1;
    n_act++;
    w_acts[b]++;
    c = cnt(b, r) + 1;
    cum[b][r] = c;
    if (c > max_cum) max_cum = c;
    // The restore of row r at its ACT took the counts before this ACT; keep it that way.
    for (int d = -int'(radius); d <= int'(radius); d++) begin
      int v;
      int unsigned n_since;
      v = int'(r) + d;
      if (d == 0 || v < 0 || v >= int'(nrows)) continue;
      n_since = c - snp(b, v, -d);
      if (n_since > max_n_since) begin
        max_n_since = n_since;
        max_n_since_bank = b;
        max_n_since_row = r;
      end
      if (!on) continue;
      n_check++;
      if (n_since > bound(w_acts[b])) begin
        n_viol++;
        rep.flag("row_hammer", $sformatf(
                 "rank %0d bank %0d: row %0h has %0d ACTs since victim row %0h was %s %0d (W %0d)",
                 id,
                 b,
                 r,
                 n_since,
                 v,
                 ref_mode ? "refreshed, above the guarantee" : "activated, above the guarantee",
                 bound(
                     w_acts[b]
                 ),
                 w_acts[b]
                 ));
      end
    end
  endfunction

  function void column(int unsigned b, bit auto_pre);
    if (act_open[b] && !act_cnt[b]) count(b);
    act_col[b]  = 1'b1;
    act_prev[b] = 1'b0;
    if (auto_pre) act_open[b] = 1'b0;
  endfunction

  function void pre(int unsigned b, longint t);
    if (act_open[b] && act_prev[b] && !act_col[b] && last_w[b] > 0) last_w[b]--;
    act_prev[b] = 1'b0;
    if (act_open[b] && !act_col[b]) begin
      empty_key.push_back((longint'(b) << 32) | longint'(act_row[b]));
      empty_t.push_back(act_t[b]);
      empty_len.push_back(t - act_t[b]);
    end
    act_open[b] = 1'b0;
  endfunction

  // REF to the rank: in REF mode every victim of the rank counts as refreshed.
  function void refresh();
    n_ref++;
    if (!ref_mode) return;
    for (int unsigned b = 0; b < ELB_DDR4_MAX_BANKS; b++) begin
      snap[b].delete();
      foreach (cum[b][r]) begin
        for (int d = -int'(radius); d <= int'(radius); d++) begin
          int v;
          v = int'(r) - d;
          if (d == 0 || v < 0 || v >= int'(nrows)) continue;
          snap[b][skey(v, d)] = cum[b][r];
        end
      end
    end
  endfunction

  function string sprint();
    return $sformatf(
        {
          "rank %0d: %0d ACT counted, %0d windows, %0d checks, %0d above the bound; %s %0d ",
          "(bank %0d row %0h), %s %0d, %0d activations without a column command"
        },
        id,
        n_act,
        n_windows,
        n_check,
        n_viol,
        "largest count since a victim's restore",
        max_n_since,
        max_n_since_bank,
        max_n_since_row,
        "largest row count in a window",
        max_cum,
        empty_key.size()
    );
  endfunction
endclass
