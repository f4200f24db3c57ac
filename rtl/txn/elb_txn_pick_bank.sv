// elb_txn_pick_bank: the per-bank part of the per-bank pick (elb_txn_bank_pick), one bank.
//
// Function: stage 1 reduces the entries of the bank (member_i) to the pick levels present,
//   whether any entry is eligible and whether an eligible entry of another source than the
//   bank's last-served one exists. Stage 2 reduces the per-entry winners to the bank's W1 and
//   W2 as entry indices: W2 is the look-ahead winner when it exists and differs from W1, else
//   the winner by the pick order; multi_o tells the entries whether the best level of the bank
//   holds two or more entries.
// Latency: combinational.
// Timing: stage 1 an N-input OR per level; stage 2 an N-input OR per index bit of each winner
//   and a 2:1 select of the one-hot W2 before its encode.
module elb_txn_pick_bank #(
    parameter int unsigned N = 8,
    parameter int unsigned NL = 5,
    localparam int unsigned IDX_W = elb_pkg::idx_w(N)
) (
    // Entries of this bank
    input  logic [    N-1:0]         member_i,
    // Stage 1: per-entry one-hot levels, eligibility, same-source bits
    input  logic [    N-1:0][NL-1:0] lvl_i,
    input  logic [    N-1:0]         elig_i,
    input  logic [    N-1:0]         same_i,
    output logic [   NL-1:0]         any_lvl_o,
    output logic                     any_elig_o,
    output logic                     other_o,
    // Stage 2: sel1_q without W1, per-entry winners
    input  logic [    N-1:0]         a2_i,
    input  logic [    N-1:0]         w1_i,
    input  logic [    N-1:0]         w2_i,
    input  logic [    N-1:0]         w2p_i,
    output logic                     multi_o,
    output logic                     w1_valid_o,
    output logic [IDX_W-1:0]         w1_idx_o,
    output logic                     w2_valid_o,
    output logic [IDX_W-1:0]         w2_idx_o
);

  typedef logic [N-1:0] vec_t;

  // Index of the set bit of a vector with at most one bit set.
  function automatic logic [IDX_W-1:0] encode(input vec_t v);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (v[i]) begin
        idx = idx | IDX_W'(i);
      end
    end
    return idx;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 1
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < NL; k++) begin
      any_lvl_o[k] = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        any_lvl_o[k] = any_lvl_o[k] | (lvl_i[i][k] & member_i[i]);
      end
    end
  end

  assign any_elig_o = (elig_i & member_i) != '0;
  assign other_o = (elig_i & ~same_i & member_i) != '0;

  // ------------------------------------------------------------------------------------------
  // Stage 2
  // ------------------------------------------------------------------------------------------
  vec_t w1m;
  vec_t w2m;
  vec_t w2pm;
  logic use_p;

  assign multi_o = (a2_i & member_i) != '0;
  assign w1m = w1_i & member_i;
  assign w2pm = w2p_i & member_i;
  // W1 and the look-ahead winner are one-hot in the bank: they differ when the look-ahead
  // winner is not W1's entry.
  assign use_p = (w1m != '0) && ((w2pm & ~w1m) != '0);
  assign w2m = use_p ? w2pm : (w2_i & member_i);
  assign w1_valid_o = w1m != '0;
  assign w1_idx_o = encode(w1m);
  assign w2_valid_o = w2m != '0;
  assign w2_idx_o = encode(w2m);

endmodule : elb_txn_pick_bank
