// elb_txn_pick_entry: the per-entry part of the per-bank pick (elb_txn_bank_pick), one entry.
//
// Function: stage 1 reads the grouping mode of the entry's own bank and gives the entry's pick
//   level as a one-hot (0 prio; 1 row hit of the bank's grouping source, or in a capped bank a
//   row hit of another source; 2 capped bank: another source; 3 row hit; 4 any); from the
//   levels present in its bank (any_lvl_i, reduced by elb_txn_pick_bank) it decides whether it
//   is at the bank's best level (sel1) or second-best level (sel2), and whether it is in the
//   grouping look-ahead set (pref). Stage 2, on the registered sets: the entry is W1 when no
//   older entry of its bank is in sel1_q; it is W2 when it is the second oldest of sel1_q, or
//   the oldest of sel2_q in a bank whose best level holds one entry; it is the look-ahead W2
//   when no older entry of its bank is in pref_q.
// Latency: combinational; the caller registers sel1_o, sel2_o and pref_o (stage 1) and the
//   winners' indices (stage 2).
// Timing: stage 1 a 32:1 select of the bank's mode and level bits; stage 2 an AND of two and an
//   N-input OR per set on the registered older-and-same-bank pairs.
module elb_txn_pick_entry #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned N = 8,
    parameter int unsigned NL = 5,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG)
) (
    // The entry: bank, eligibility and pick bits, C1 of its bank, same-source row (ssb_i[j]:
    // entry j is of the same bank and source)
    input  logic [BANK_W-1:0]         bank_i,
    input  logic                      elig_i,
    input  logic                      prio_i,
    input  logic                      hit_i,
    input  logic                      same_i,
    input  logic                      c1_i,
    input  logic [     N-1:0]         ssb_i,
    input  logic [     N-1:0]         c1_vec_i,
    // Per-bank grouping mode now and after a grant of C1, levels present (stage 1)
    input  logic [    NB-1:0]         mode_run_i,
    input  logic [    NB-1:0]         mode_cap_i,
    input  logic [    NB-1:0]         next_run_i,
    input  logic [    NB-1:0]         next_cap_i,
    input  logic [    NB-1:0][NL-1:0] any_lvl_i,
    // Stage 1 results
    output logic [    NL-1:0]         lvl_o,
    output logic                      sel1_o,
    output logic                      sel2_o,
    output logic                      pref_o,
    // Stage 2: osb_by_i[j] = entry j is older than this entry and in its bank; the registered
    // sets, the own bits, sel1_q without the W1 of every bank (a2_i), and per bank whether its
    // best level holds two or more entries (multi_i)
    input  logic [     N-1:0]         osb_by_i,
    input  logic [     N-1:0]         sel1_q_i,
    input  logic [     N-1:0]         sel2_q_i,
    input  logic [     N-1:0]         pref_q_i,
    input  logic [     N-1:0]         a2_i,
    input  logic                      sel1_own_i,
    input  logic                      sel2_own_i,
    input  logic                      pref_own_i,
    input  logic                      a2_own_i,
    input  logic [    NB-1:0]         multi_i,
    // Stage 2 results
    output logic                      w1_o,
    output logic                      w2_o,
    output logic                      w2p_o
);

  if (NL != 5) begin : g_chk_nl
    $error("elb_txn_pick_entry: the pick has 5 levels, got NL = %0d", NL);
  end

  typedef logic [NL-1:0] lvl_t;

  // Lowest set level, one-hot.
  function automatic lvl_t lowest(input lvl_t v);
    return v & ~(v << 1) & ~(v << 2) & ~(v << 3) & ~(v << 4);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 1
  // ------------------------------------------------------------------------------------------
  logic own_run;
  logic own_cap;
  logic own_next_run;
  logic own_next_cap;
  lvl_t own_any;
  lvl_t first;
  lvl_t second;
  lvl_t mine;
  logic l1;
  logic l2;
  logic same_c1;

  // The entry reads its own bank's grouping mode and levels present.
  assign own_run = mode_run_i[bank_i];
  assign own_cap = mode_cap_i[bank_i];
  assign own_next_run = next_run_i[bank_i];
  assign own_next_cap = next_cap_i[bank_i];
  assign own_any = any_lvl_i[bank_i];

  assign l1 = hit_i && ((own_run && same_i) || (own_cap && !same_i));
  assign l2 = !hit_i && own_cap && !same_i;

  always_comb begin
    mine[0] = elig_i && prio_i;
    mine[1] = elig_i && !prio_i && l1;
    mine[2] = elig_i && !prio_i && l2;
    mine[3] = elig_i && !prio_i && hit_i && !l1;
    mine[4] = elig_i && !prio_i && !hit_i && !l2;
  end

  assign first = lowest(own_any);
  assign second = lowest(own_any & ~first);
  assign lvl_o = mine;
  assign sel1_o = elig_i && ((mine & first) != '0);
  assign sel2_o = elig_i && ((mine & second) != '0);

  // Grouping look-ahead for W2: the source of the bank's current candidate C1 is the source
  // served next. While its run continues after that grant, W2 prefers its row hits; when that
  // grant reaches the cap, the row hits of the other sources. Not while the bank has prio
  // entries (they go first, oldest first).
  assign same_c1 = (c1_vec_i & ssb_i) != '0;
  assign pref_o = elig_i && !prio_i && !c1_i && !own_any[0] && hit_i
      && ((own_next_run && same_c1) || (own_next_cap && !same_c1));

  // ------------------------------------------------------------------------------------------
  // Stage 2
  // ------------------------------------------------------------------------------------------
  logic w1;
  logic w2a;
  logic w2b;

  assign w1 = sel1_own_i && ((sel1_q_i & osb_by_i) == '0);
  assign w2a = a2_own_i && ((a2_i & osb_by_i) == '0);
  assign w2b = sel2_own_i && ((sel2_q_i & osb_by_i) == '0);
  assign w1_o = w1;
  // A bank whose best level has two or more entries takes W2 from that level.
  assign w2_o = w2a || (w2b && !multi_i[bank_i]);
  assign w2p_o = pref_own_i && ((pref_q_i & osb_by_i) == '0);

endmodule : elb_txn_pick_entry
