// elb_txn_pick_entry: the per-entry part of the per-bank pick (elb_txn_bank_pick), one entry.
//
// Function: stage 1 reads the grouping mode and the top-level guard of the entry's own bank
//   (bank one-hot member_i) and gives the entry's pick level as a one-hot (0 top: a read of class
//   HIGH or REG at insertion, its bank's top level on; 1 other prio; 2 row hit of the bank's
//   grouping source, or in a capped bank a row hit of another source; 3 capped bank: another
//   source; 4 row hit; 5 any); from the levels present in its bank (any_lvl_i, reduced by
//   elb_txn_pick_bank) it decides whether it is at the bank's best level (sel1) or second-best
//   level (sel2). Stage 2,
//   on the registered sets, its position in its bank's pick order (sel1_q oldest first, then
//   sel2_q oldest first): W1 in sel1_q with no older sel1_q entry; W2 in sel1_q with exactly one
//   older sel1_q entry, or in sel2_q with exactly one sel1_q entry and no older sel2_q entry; W3
//   in sel1_q with exactly two older sel1_q entries, or in sel2_q with exactly two sel1_q entries
//   and no older sel2_q entry (a W3 behind one sel1_q and one sel2_q entry is not formed).
// Latency: combinational; the caller registers sel1_o, sel2_o (stage 1) and w1_o, w2_o, w3_o
//   (stage 2).
// Timing: stage 1 a 32-input AND-OR per mode and level bit; stage 2 the same-bank and age ANDs
//   per pair, then one N-input count tree (saturated at 3) and one N-input OR, in parallel.
module elb_txn_pick_entry #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned N = 8,
    parameter int unsigned NL = 6,
    localparam int unsigned NB = elb_pkg::num_banks(CFG)
) (
    // Stage 1: the entry's bank one-hot, eligibility and pick bits
    input  logic [NB-1:0]         member_i,
    input  logic                  elig_i,
    input  logic                  prio_i,
    input  logic                  top_i,
    input  logic                  hit_i,
    input  logic                  same_i,
    // Per-bank grouping mode and levels present (stage 1)
    input  logic [NB-1:0]         mode_run_i,
    input  logic [NB-1:0]         mode_cap_i,
    input  logic [NB-1:0]         top_off_i,
    input  logic [NB-1:0][NL-1:0] any_lvl_i,
    // Stage 1 results
    output logic [NL-1:0]         lvl_o,
    output logic                  sel1_o,
    output logic                  sel2_o,
    // Stage 2: older_by_i[j] = entry j is older than this entry; sb_i[j] = entry j is in its
    // bank; the registered sets and the entry's own bits of them
    input  logic [ N-1:0]         older_by_i,
    input  logic [ N-1:0]         sb_i,
    input  logic [ N-1:0]         sel1_q_i,
    input  logic [ N-1:0]         sel2_q_i,
    input  logic                  sel1_own_i,
    input  logic                  sel2_own_i,
    // Stage 2 results
    output logic                  w1_o,
    output logic                  w2_o,
    output logic                  w3_o
);

  if (NL != 6) begin : g_chk_nl
    $error("elb_txn_pick_entry: the pick has 6 levels, got NL = %0d", NL);
  end

  typedef logic [NL-1:0] lvl_t;

  // Lowest set level, one-hot.
  function automatic lvl_t lowest(input lvl_t v);
    return v & ~(v << 1) & ~(v << 2) & ~(v << 3) & ~(v << 4) & ~(v << 5);
  endfunction

  // {at least three, at least two, at least one} bits set, by a balanced tree.
  function automatic logic [2:0] count3(input logic [N-1:0] v);
    logic [N-1:0] one;
    logic [N-1:0] two;
    logic [N-1:0] three;
    one   = v;
    two   = '0;
    three = '0;
    for (int unsigned w = 1; w < N; w = w * 2) begin
      for (int unsigned i = 0; i + w < N; i = i + 2 * w) begin
        three[i] = three[i] | three[i+w] | (two[i] & one[i+w]) | (one[i] & two[i+w]);
        two[i]   = two[i] | two[i+w] | (one[i] & one[i+w]);
        one[i]   = one[i] | one[i+w];
      end
    end
    return {three[0], two[0], one[0]};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 1
  // ------------------------------------------------------------------------------------------
  logic own_run;
  logic own_cap;
  logic own_off;
  logic top;
  lvl_t own_any;
  lvl_t first;
  lvl_t second;
  lvl_t mine;
  logic l1;
  logic l2;

  // The entry reads its own bank's grouping mode and levels present through its one-hot.
  always_comb begin
    own_run = |(member_i & mode_run_i);
    own_cap = |(member_i & mode_cap_i);
    own_off = |(member_i & top_off_i);
    for (int unsigned k = 0; k < NL; k++) begin
      own_any[k] = 1'b0;
      for (int unsigned b = 0; b < NB; b++) begin
        own_any[k] = own_any[k] | (member_i[b] & any_lvl_i[b][k]);
      end
    end
  end

  assign l1  = hit_i && ((own_run && same_i) || (own_cap && !same_i));
  assign l2  = !hit_i && own_cap && !same_i;

  // A top read is prio too: in a bank whose top level is off it ranks with the other prio
  // entries, oldest first.
  assign top = top_i && !own_off;

  always_comb begin
    mine[0] = elig_i && top;
    mine[1] = elig_i && prio_i && !top;
    mine[2] = elig_i && !prio_i && l1;
    mine[3] = elig_i && !prio_i && l2;
    mine[4] = elig_i && !prio_i && hit_i && !l1;
    mine[5] = elig_i && !prio_i && !hit_i && !l2;
  end

  assign first  = lowest(own_any);
  assign second = lowest(own_any & ~first);
  assign lvl_o  = mine;
  assign sel1_o = elig_i && ((mine & first) != '0);
  assign sel2_o = elig_i && ((mine & second) != '0);

  // ------------------------------------------------------------------------------------------
  // Stage 2: entries ahead of this one in the bank's pick order
  // ------------------------------------------------------------------------------------------
  logic [N-1:0] ahead1;
  logic [N-1:0] ahead2;
  logic [2:0] cnt1;
  logic none2;
  logic ahead_one;
  logic ahead_two;

  // In sel1_q: the older sel1_q entries of the bank. In sel2_q: every sel1_q entry of the bank
  // (those come first), and separately the older sel2_q entries.
  // An entry of the best level counts the older best-level entries of its bank, one of the
  // second-best level all best-level entries of its bank.
  assign ahead1 = sel1_q_i & sb_i & (older_by_i | {N{!sel1_own_i}});
  assign ahead2 = sel2_q_i & sb_i & older_by_i;
  assign cnt1 = count3(ahead1);
  assign none2 = (ahead2 == '0);
  assign ahead_one = (cnt1 == 3'b001);
  assign ahead_two = (cnt1 == 3'b011);
  assign w1_o = sel1_own_i && !cnt1[0];
  assign w2_o = (sel1_own_i && ahead_one) || (sel2_own_i && ahead_one && none2);
  assign w3_o = (sel1_own_i && ahead_two) || (sel2_own_i && ahead_two && none2);

endmodule : elb_txn_pick_entry
