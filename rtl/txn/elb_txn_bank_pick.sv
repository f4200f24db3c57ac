// elb_txn_bank_pick: per-bank pick of one pool in two registered stages, as per-entry one-hots.
//
// Function: stage 1 gives every eligible entry its pick level (0 top: class HIGH or REG read,
//   unless the bank's top level is off; 1 other prio; 2 row hit of the bank's grouping source,
//   or in a capped bank a row hit of another source; 3 capped bank: another source; 4 row hit;
//   5 any), finds per bank the levels present and registers per entry
//   sel1_q (at the best level of its bank) and sel2_q (at the second best). Stage 2 registers
//   per entry w1_q (the oldest of sel1_q in its bank: W1), w2_q and w3_q (the second and third
//   entry of its bank in the pick order: W2, W3), each one-hot per bank. The caller extracts the
//   fields of the winners.
// Structure: one elb_txn_pick_entry per entry (its level, its bank's selects, the W1, W2 and
//   W3 tests) and one elb_txn_pick_bank per bank (reductions over the bank's entries), so that
//   every part maps as a small module.
// Latency: stage 1 from the state of cycle t, registered; stage 2 in t + 1, registered (w1_q,
//   w2_q, w3_q valid in t + 2). any_*_o (any_top_o level 0, any_oth_o level 1, any_prio_o
//   both), elig_any_o, norm_any_o and other_o are stage-1 values of t.
// Timing: stage 1 a 32-input AND-OR per entry and bit, a 64-input OR per bank and level, a
//   second 32-input AND-OR per entry; stage 2 a 64-input count tree (saturated at 3) per entry on
//   the registered pair matrices.
module elb_txn_bank_pick #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned N = 8,
    localparam int unsigned NB = elb_pkg::num_banks(CFG)
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Entry state
    input logic [N-1:0] elig_i,
    input logic [N-1:0] prio_i,
    input logic [N-1:0] top_i,
    input logic [N-1:0] hit_i,
    input logic [N-1:0] same_i,
    // Bank one-hot of the entries (bank-major), pair matrices: older_i[j][i] = j is older than i;
    // sb_i[i][j] = i and j are in the same bank
    input logic [NB-1:0][N-1:0] member_i,
    input logic [N-1:0][N-1:0] older_i,
    input logic [N-1:0][N-1:0] sb_i,
    // Grouping mode per bank (registered, elb_txn_bank_state)
    input logic [NB-1:0] mode_run_i,
    input logic [NB-1:0] mode_cap_i,
    // Banks whose top level is off (decoded from registers, elb_txn_top_guard)
    input logic [NB-1:0] top_off_i,
    // Entries retired by this cycle's column grant: their stage-2 positions register as 0 (the
    // load of the next cycle must not take them)
    input logic [N-1:0] drop_i,
    // Stage 1 summaries per bank and for the pool
    output logic [NB-1:0] any_elig_o,
    output logic [NB-1:0] any_top_o,
    output logic [NB-1:0] any_oth_o,
    output logic [NB-1:0] any_prio_o,
    output logic [NB-1:0] other_o,
    output logic elig_any_o,
    output logic norm_any_o,
    // Stage 2 results (registered): W1, W2 and W3 one-hot per bank
    output logic [N-1:0] w1_q_o,
    output logic [N-1:0] w2_q_o,
    output logic [N-1:0] w3_q_o
);

  if (N < 2) begin : g_chk_n
    $error("elb_txn_bank_pick: N must be >= 2, got %0d", N);
  end

  localparam int unsigned NL = 6;  // pick levels

  typedef logic [N-1:0] vec_t;
  typedef logic [NL-1:0] lvl_t;

  // ------------------------------------------------------------------------------------------
  // Stage 1 and stage 2 per entry, stage-1 reductions per bank
  // ------------------------------------------------------------------------------------------
  lvl_t [N-1:0] lvl;
  lvl_t [NB-1:0] any_lvl;
  logic [N-1:0][NB-1:0] member_by;
  vec_t [N-1:0] older_by;
  vec_t sel1;
  vec_t sel2;
  vec_t sel1_q;
  vec_t sel2_q;
  vec_t w1;
  vec_t w2;
  vec_t w3;
  vec_t w1_q;
  vec_t w2_q;
  vec_t w3_q;

  // member_by[i][b] = member_i[b][i]; older_by[i][j] = older_i[j][i]: j older than i.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        member_by[i][b] = member_i[b][i];
      end
      for (int unsigned j = 0; j < N; j++) begin
        older_by[i][j] = older_i[j][i];
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_entry
    elb_txn_pick_entry #(
        .CFG(CFG),
        .N  (N),
        .NL (NL)
    ) u_entry (
        .member_i  (member_by[i]),
        .elig_i    (elig_i[i]),
        .prio_i    (prio_i[i]),
        .top_i     (top_i[i]),
        .hit_i     (hit_i[i]),
        .same_i    (same_i[i]),
        .mode_run_i(mode_run_i),
        .mode_cap_i(mode_cap_i),
        .top_off_i (top_off_i),
        .any_lvl_i (any_lvl),
        .lvl_o     (lvl[i]),
        .sel1_o    (sel1[i]),
        .sel2_o    (sel2[i]),
        .older_by_i(older_by[i]),
        .sb_i      (sb_i[i]),
        .sel1_q_i  (sel1_q),
        .sel2_q_i  (sel2_q),
        .sel1_own_i(sel1_q[i]),
        .sel2_own_i(sel2_q[i]),
        .w1_o      (w1[i]),
        .w2_o      (w2[i]),
        .w3_o      (w3[i])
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
        .other_o   (other_o[b])
    );
  end

  // Stage registers: the sets of stage 1 and the winners of stage 2 are control state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel1_q <= '0;
      sel2_q <= '0;
      w1_q   <= '0;
      w2_q   <= '0;
      w3_q   <= '0;
    end else begin
      sel1_q <= sel1;
      sel2_q <= sel2;
      w1_q   <= w1 & ~drop_i;
      w2_q   <= w2 & ~drop_i;
      w3_q   <= w3 & ~drop_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      any_top_o[b]  = any_lvl[b][0];
      any_oth_o[b]  = any_lvl[b][1];
      any_prio_o[b] = any_lvl[b][0] | any_lvl[b][1];
    end
  end

  assign elig_any_o = |elig_i;
  assign norm_any_o = |(elig_i & ~prio_i);
  assign w1_q_o = w1_q;
  assign w2_q_o = w2_q;
  assign w3_q_o = w3_q;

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

  a_top_prio :
  assert property (@(posedge clk) disable iff (!rst_n) (top_i & ~prio_i) == '0)
  else $error("elb_txn_bank_pick: a top-level entry that is not prio");

  a_sel_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (sel1_q & sel2_q) == '0)
  else $error("elb_txn_bank_pick: an entry selected at two levels");

  a_level_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cls[0] | cls[1] | cls[2] | cls[3] | cls[4] | cls[5]) == elig_i)
  else $error("elb_txn_bank_pick: an eligible entry without a pick level");
  a_win_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((w1 & w2) == '0) && ((w1 & w3) == '0) && ((w2 & w3) == '0))
  else $error("elb_txn_bank_pick: an entry holds two positions of the pick order");

  for (genvar b = 0; b < NB; b++) begin : g_bank_chk
    a_win_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        w1 & member_i[b]
    ) && $onehot0(
        w2 & member_i[b]
    ) && $onehot0(
        w3 & member_i[b]
    ))
    else $error("elb_txn_bank_pick: bank %0d has more than one W1, W2 or W3", b);

    a_win_found :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|((sel1_q | sel2_q) & member_i[b])) |-> (|(w1 & member_i[b])))
    else $error("elb_txn_bank_pick: bank %0d has selected entries but no W1", b);

    a_w2_found :
    assert property (@(posedge clk) disable iff (!rst_n) ($countones(
        (sel1_q | sel2_q) & member_i[b]
    ) >= 2) |-> (|(w2 & member_i[b])))
    else $error("elb_txn_bank_pick: bank %0d has two selected entries but no W2", b);
  end
`endif

endmodule : elb_txn_bank_pick
