// elb_ddr4_hammer: activation counting of one rank against row hammer, the device side of the
// activation-counting check (rule row_hammer; doc/units/rhm.rst, "Guarantee"). Per bank it counts
// the ACTs of every row in the current window and, per victim row v and aggressor row a within the
// blast radius of v, the ACTs of a since v was last activated (an activation restores a row).
// Every ACT counts as an ACT of its row (an event of the tracker) at the ACT, except a victim ACT:
// the testbench announces each victim ACT the controller issues (victim_act(), from the command
// scheduler's row_issue with vic = 1, before it reaches the pins), and the next ACT of that bank
// is the victim ACT when its row matches (else the announced one was lost, for example to a CA
// parity error). A victim activation restores its row, is not counted and is logged with its
// row, time and ACT-to-PRE distance; one used by a column command is counted apart (a victim row
// is never served). An activation for a request closed without a column command is counted by
// how it closed: by a PREA or a CA parity error (maintenance), by a PRE after which the bank's
// next ACT is a victim ACT (victim mode, doc/units/bank.rst, "Victim refresh"), or by a PRE
// after which the next ACT is another one (or none yet: undecided, counted with these).
// At each counted ACT of a row a it checks, for each victim v of a inside the
// array, that a's ACTs since v's last activation stay within the guarantee: threshold +
// floor(W / (K + 1)) + slack, W the bank's counted ACTs in the window so far (slack 0 unless a
// test sets it). In REF mode a REF to the rank counts as refreshing every victim of the rank.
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
  bit act_vic[ELB_DDR4_MAX_BANKS];  // a victim ACT (announced)
  longint act_t[ELB_DDR4_MAX_BANKS];
  longint act_pos[ELB_DDR4_MAX_BANKS];
  // Victim ACT announced by the testbench and not yet seen at the pins, per bank
  bit ann_vic[ELB_DDR4_MAX_BANKS];
  int unsigned ann_row[ELB_DDR4_MAX_BANKS];
  // A request activation closed by a single-bank PRE without a column command: legal if the
  // bank's next ACT is a victim ACT
  bit closed_pend[ELB_DDR4_MAX_BANKS];
  int unsigned closed_row[ELB_DDR4_MAX_BANKS];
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
  longint unsigned empty_key[$];  // victim activations: bank << 32 | row
  longint empty_t[$];  // their ACT times (nCK)
  longint empty_len[$];  // ACT to PRE distance (nCK)
  int unsigned n_vic_col;  // victim activations used by a column command
  int unsigned n_closed_vic;  // request activations closed for a victim refresh (legal)
  int unsigned n_closed_maint;  // request activations closed by PREA or a parity error (legal)
  int unsigned n_closed_bad;  // request activations closed by a PRE, another ACT next
  longint unsigned closed_bad_key[$];  // bank << 32 | row of those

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
    n_vic_col = 0;
    n_closed_vic = 0;
    n_closed_maint = 0;
    n_closed_bad = 0;
    foreach (act_open[b]) begin
      act_open[b] = 1'b0;
      act_vic[b] = 1'b0;
      ann_vic[b] = 1'b0;
      closed_pend[b] = 1'b0;
      last_w[b] = 0;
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

  // A window starts with the activations at or after DFI position pos: a counted open
  // activation from pos on moves into the new window.
  function void new_window(longint pos = ELB_DDR4_NEVER);
    for (int unsigned b = 0; b < nbank; b++) last_w[b] = w_acts[b];
    clear();
    n_windows++;
    for (int unsigned b = 0; b < nbank; b++) begin
      if (act_open[b] && act_cnt[b] && act_pos[b] >= pos) begin
        w_acts[b] = 1;
        cum[b][act_row[b]] = 1;
      end
    end
  endfunction

  // The controller issued a victim ACT to bank b (bank index of the rank), row r; it reaches the
  // pins later.
  function void victim_act(int unsigned b, int unsigned r);
    ann_vic[b] = 1'b1;
    ann_row[b] = r;
  endfunction

  // Request activations still undecided (closed by a PRE, no ACT of the bank since).
  function int unsigned closed_undecided();
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b < nbank; b++) if (closed_pend[b]) n++;
    return n;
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
    bit vic;
    vic = ann_vic[b] && ann_row[b] == r;
    ann_vic[b] = 1'b0;
    if (closed_pend[b]) begin
      closed_pend[b] = 1'b0;
      if (vic) begin
        n_closed_vic++;
      end else begin
        n_closed_bad++;
        closed_bad_key.push_back((longint'(b) << 32) | longint'(closed_row[b]));
      end
    end
    act_open[b] = 1'b1;
    act_row[b] = r;
    act_cnt[b] = 1'b0;
    act_col[b] = 1'b0;
    act_vic[b] = vic;
    act_t[b] = t;
    act_pos[b] = pos;
    for (int d = -int'(radius); d <= int'(radius); d++) begin
      int a;
      a = int'(r) + d;
      if (d == 0 || a < 0 || a >= int'(nrows)) continue;
      snap[b][skey(r, d)] = cnt(b, a);
    end
    // Every ACT but a victim ACT is an event of the tracker, counted at once.
    if (!vic) count(b);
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
    if (act_open[b] && act_vic[b] && !act_col[b]) n_vic_col++;
    act_col[b] = 1'b1;
    if (auto_pre) act_open[b] = 1'b0;
  endfunction

  // The open row of bank b closes at nCK t: by a single-bank PRE (maint = 0), or by a PREA or
  // the device's CA parity error handling (maint = 1).
  function void pre(int unsigned b, longint t, bit maint = 1'b0);
    if (act_open[b] && act_vic[b]) begin
      empty_key.push_back((longint'(b) << 32) | longint'(act_row[b]));
      empty_t.push_back(act_t[b]);
      empty_len.push_back(t - act_t[b]);
    end else if (act_open[b] && !act_col[b]) begin
      if (maint) begin
        n_closed_maint++;
      end else begin
        closed_pend[b] = 1'b1;
        closed_row[b]  = act_row[b];
      end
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
    string s1, s2, s3;
    s1 = $sformatf(
        "rank %0d: %0d ACT counted, %0d windows, %0d checks, %0d above the bound; ",
        id,
        n_act,
        n_windows,
        n_check,
        n_viol
    );
    s2 = $sformatf(
        "largest count since a victim's restore %0d (bank %0d row %0h), %s %0d; ",
        max_n_since,
        max_n_since_bank,
        max_n_since_row,
        "largest row count in a window",
        max_cum
    );
    s3 = $sformatf(
        "%0d victim activations (%0d with a column command); %s: %0d %s, %0d %s, %0d %s",
        empty_key.size(),
        n_vic_col,
        "request activations closed without a column command",
        n_closed_vic,
        "for a victim refresh",
        n_closed_maint,
        "by PREA or an alert",
        n_closed_bad + closed_undecided(),
        "not allowed or undecided"
    );
    return {s1, s2, s3};
  endfunction
endclass
