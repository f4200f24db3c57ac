// elb_ref_mg: the Misra-Gries update of the activation-counting unit (doc/units/rhm.rst, "Table
// update"), one table per bank (K rows with counts and a spillover count), searched in full. The
// top-level coverage feeds it the unit's ACT events to tell which update case each event takes
// (counted, a replacement, a spillover increment); it has no queued flags (a triggered row stays
// replaceable), so it classifies the stimulus and is no reference for the design's triggers, which
// the unit testbench checks against its own model. act() returns whether the row triggers;
// window() clears every table.
class elb_ref_mg;
  int unsigned k;  // entries per bank
  int unsigned nbank;
  int unsigned thr;  // alarm threshold
  bit ent_v[][];
  int unsigned ent_row[][];
  int unsigned ent_cnt[][];
  int unsigned spill[];
  // Statistics
  int unsigned n_act;
  int unsigned n_alarm;
  int unsigned n_replace;  // a row not tracked took the place of an entry at the spillover count
  int unsigned n_spill;  // a row not tracked raised the spillover count
  int unsigned n_window;

  function new(int unsigned banks, int unsigned entries, int unsigned threshold);
    nbank = banks;
    k = entries;
    thr = (threshold == 0) ? 1 : threshold;
    last_case = 0;
    ent_v = new[banks];
    ent_row = new[banks];
    ent_cnt = new[banks];
    spill = new[banks];
    foreach (ent_v[b]) begin
      ent_v[b]   = new[entries];
      ent_row[b] = new[entries];
      ent_cnt[b] = new[entries];
    end
    n_act = 0;
    n_alarm = 0;
    n_replace = 0;
    n_spill = 0;
    n_window = 0;
    window();
  endfunction

  function void window();
    foreach (ent_v[b]) begin
      spill[b] = 0;
      foreach (ent_v[b][i]) begin
        ent_v[b][i]   = 1'b0;
        ent_row[b][i] = 0;
        ent_cnt[b][i] = 0;
      end
    end
    n_window++;
  endfunction

  // Entry of row r in bank b, or -1.
  function int find(int unsigned b, int unsigned r);
    foreach (ent_v[b][i]) if (ent_v[b][i] && ent_row[b][i] == r) return i;
    return -1;
  endfunction

  // The entry a row not tracked takes: the lowest-numbered entry that is free or whose count
  // equals the spillover count; -1 if none.
  function int victim_entry(int unsigned b);
    foreach (ent_v[b][i]) if (!ent_v[b][i] || ent_cnt[b][i] <= spill[b]) return i;
    return -1;
  endfunction

  // One ACT; returns 1 when the row's count reaches the threshold (its count restarts at s).
  // last_case: 1 counted, 2 replaced or took a free entry, 3 spillover increment.
  int unsigned last_case;
  function bit act(int unsigned b, int unsigned r);
    int i;
    n_act++;
    i = find(b, r);
    if (i >= 0) begin
      ent_cnt[b][i]++;
      last_case = 1;
    end else begin
      last_case = 2;
      i = victim_entry(b);
      if (i < 0) begin
        spill[b]++;
        n_spill++;
        last_case = 3;
        return 1'b0;
      end
      if (ent_v[b][i]) n_replace++;
      ent_v[b][i]   = 1'b1;
      ent_row[b][i] = r;
      ent_cnt[b][i] = spill[b] + 1;
    end
    if (ent_cnt[b][i] >= thr) begin
      ent_cnt[b][i] = spill[b];
      n_alarm++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The count the table holds for row r (the spillover count when it is not tracked).
  function int unsigned estimate(int unsigned b, int unsigned r);
    int i;
    i = find(b, r);
    if (i >= 0) return ent_cnt[b][i];
    return spill[b];
  endfunction
endclass
