// elb_txn_bank_pick: per-bank pick of one pool in two stages, in index form.
//
// Function: stage 1 gives every eligible entry its pick level (0 prio; 1 row hit of the bank's
//   grouping source, or in a capped bank a row hit of another source; 2 capped bank: another
//   source; 3 row hit; 4 any), finds per bank the levels present and registers per entry
//   sel1_q (at the best level of its bank) and sel2_q (at the second best). Stage 2 takes per
//   bank W1 = the oldest of sel1_q and W2 = the oldest of sel1_q without W1 or, when the best
//   level has one entry, the oldest of sel2_q, and gives them as entry indices. In grouping
//   mode W2 looks ahead: it assumes the bank's current candidate is granted next.
// Structure: one elb_txn_pick_entry per entry (its level, its bank's selects, the oldest-in-
//   bank tests) and one elb_txn_pick_bank per bank (reductions over the bank's entries, index
//   encodes), so that every part maps as a small module.
// Latency: stage 1 from the state of cycle t, registered; stage 2 combinational in t + 1 (the
//   caller registers the candidates). any_*_o, elig_any_o, norm_any_o and other_o are
//   stage-1 values of cycle t.
// Timing: stage 1 a 32:1 select per entry, a 64-input OR per bank and level, a second 32:1
//   select per entry; stage 2 two oldest-selects in series (an AND of two and a 63-input OR
//   per entry, on the registered older-and-same-bank pairs osb_i) and a 64-input OR encode
//   per bank and index bit.
module elb_txn_bank_pick #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned N = 8,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned IDX_W = elb_pkg::idx_w(N)
) (
    // Clock and reset
    input  logic                      clk,
    input  logic                      rst_n,
    // Entry state
    input  logic [ N-1:0]             elig_i,
    input  logic [ N-1:0]             prio_i,
    input  logic [ N-1:0]             hit_i,
    input  logic [ N-1:0]             same_i,
    input  logic [ N-1:0][BANK_W-1:0] bank_i,
    input  logic [NB-1:0][     N-1:0] member_i,
    input  logic [ N-1:0][     N-1:0] osb_i,
    input  logic [ N-1:0][     N-1:0] ssb_i,
    // Grouping mode per bank, and the mode that follows a grant of the current candidate C1
    // (c1_i: entries that are C1 of their bank, in this pool)
    input  logic [NB-1:0]             mode_run_i,
    input  logic [NB-1:0]             mode_cap_i,
    input  logic [ N-1:0]             c1_i,
    input  logic [NB-1:0]             next_run_i,
    input  logic [NB-1:0]             next_cap_i,
    // Stage 1 summaries (this cycle)
    output logic [NB-1:0]             any_elig_o,
    output logic [NB-1:0]             any_prio_o,
    output logic [NB-1:0]             other_o,
    output logic                      elig_any_o,
    output logic                      norm_any_o,
    // Stage 2 winners (from sel1_q, sel2_q)
    output logic [NB-1:0]             w1_valid_o,
    output logic [NB-1:0][ IDX_W-1:0] w1_idx_o,
    output logic [NB-1:0]             w2_valid_o,
    output logic [NB-1:0][ IDX_W-1:0] w2_idx_o
);

  if (N < 2) begin : g_chk_n
    $error("elb_txn_bank_pick: N must be >= 2, got %0d", N);
  end

  localparam int unsigned NL = 5;  // pick levels

  typedef logic [N-1:0] vec_t;
  typedef logic [NL-1:0] lvl_t;

  // ------------------------------------------------------------------------------------------
  // Stage 1: levels per entry, levels present per bank, sel1, sel2, pref per entry
  // ------------------------------------------------------------------------------------------
  lvl_t [N-1:0] lvl;
  lvl_t [NB-1:0] any_lvl;
  vec_t sel1;
  vec_t sel2;
  vec_t pref;
  vec_t sel1_q;
  vec_t sel2_q;
  vec_t pref_q;

  // ------------------------------------------------------------------------------------------
  // Stage 2: W1 and W2 per entry and per bank
  // ------------------------------------------------------------------------------------------
  // osb_by[i][j] = osb_i[j][i]: entry j is older than entry i and in its bank.
  vec_t [N-1:0] osb_by;
  vec_t w1;
  vec_t a2;
  vec_t w2;
  vec_t w2p;
  logic [NB-1:0] multi;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        osb_by[i][j] = osb_i[j][i];
      end
    end
  end

  assign a2 = sel1_q & ~w1;

  for (genvar i = 0; i < N; i++) begin : g_entry
    elb_txn_pick_entry #(
        .CFG(CFG),
        .N  (N),
        .NL (NL)
    ) u_entry (
        .bank_i    (bank_i[i]),
        .elig_i    (elig_i[i]),
        .prio_i    (prio_i[i]),
        .hit_i     (hit_i[i]),
        .same_i    (same_i[i]),
        .c1_i      (c1_i[i]),
        .ssb_i     (ssb_i[i]),
        .c1_vec_i  (c1_i),
        .mode_run_i(mode_run_i),
        .mode_cap_i(mode_cap_i),
        .next_run_i(next_run_i),
        .next_cap_i(next_cap_i),
        .any_lvl_i (any_lvl),
        .lvl_o     (lvl[i]),
        .sel1_o    (sel1[i]),
        .sel2_o    (sel2[i]),
        .pref_o    (pref[i]),
        .osb_by_i  (osb_by[i]),
        .sel1_q_i  (sel1_q),
        .sel2_q_i  (sel2_q),
        .pref_q_i  (pref_q),
        .a2_i      (a2),
        .sel1_own_i(sel1_q[i]),
        .sel2_own_i(sel2_q[i]),
        .pref_own_i(pref_q[i]),
        .a2_own_i  (a2[i]),
        .multi_i   (multi),
        .w1_o      (w1[i]),
        .w2_o      (w2[i]),
        .w2p_o     (w2p[i])
    );
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    elb_txn_pick_bank #(
        .N (N),
        .NL(NL)
    ) u_bank (
        .member_i  (member_i[b]),
        .lvl_i     (lvl),
        .elig_i    (elig_i),
        .same_i    (same_i),
        .any_lvl_o (any_lvl[b]),
        .any_elig_o(any_elig_o[b]),
        .other_o   (other_o[b]),
        .a2_i      (a2),
        .w1_i      (w1),
        .w2_i      (w2),
        .w2p_i     (w2p),
        .multi_o   (multi[b]),
        .w1_valid_o(w1_valid_o[b]),
        .w1_idx_o  (w1_idx_o[b]),
        .w2_valid_o(w2_valid_o[b]),
        .w2_idx_o  (w2_idx_o[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel1_q <= '0;
      sel2_q <= '0;
      pref_q <= '0;
    end else begin
      sel1_q <= sel1;
      sel2_q <= sel2;
      pref_q <= pref;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      any_prio_o[b] = any_lvl[b][0];
    end
  end

  assign elig_any_o = |elig_i;
  assign norm_any_o = |(elig_i & ~prio_i);

`ifndef SYNTHESIS
  // Entries per level.
  vec_t [NL-1:0] cls;

  always_comb begin
    for (int unsigned k = 0; k < NL; k++) begin
      for (int unsigned i = 0; i < N; i++) begin
        cls[k][i] = lvl[i][k];
      end
    end
  end

  a_sel_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (sel1_q & sel2_q) == '0)
  else $error("elb_txn_bank_pick: an entry selected at two levels");

  a_level_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cls[0] | cls[1] | cls[2] | cls[3] | cls[4]) == elig_i)
  else $error("elb_txn_bank_pick: an eligible entry without a pick level");

  for (genvar b = 0; b < NB; b++) begin : g_bank_chk
    a_win_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        w1 & member_i[b]
    ) && $onehot0(
        w2 & member_i[b]
    ) && ((w1 & w2) == '0))
    else $error("elb_txn_bank_pick: bank %0d has more than one W1 or W2, or W1 = W2", b);

    a_win_found :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|((sel1_q | sel2_q) & member_i[b])) |-> w1_valid_o[b])
    else $error("elb_txn_bank_pick: bank %0d has selected entries but no W1", b);
    a_w2_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      w2_valid_o[b] |-> (w1_valid_o[b] && (w2_idx_o[b] != w1_idx_o[b])))
    else $error("elb_txn_bank_pick: bank %0d has W2 without W1 or W2 = W1", b);

    a_w2_found :
    assert property (@(posedge clk) disable iff (!rst_n) ($countones(
        (sel1_q | sel2_q) & member_i[b]
    ) >= 2) |-> w2_valid_o[b])
    else $error("elb_txn_bank_pick: bank %0d has two selected entries but no W2", b);
  end
`endif

endmodule : elb_txn_bank_pick
