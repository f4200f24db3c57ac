// elb_txn_pick_bank: the per-bank part of stage 1 of the per-bank pick (elb_txn_bank_pick).
//
// Function: reduces the entries of the bank (member_i) to the pick levels present, whether any
//   entry is eligible and whether an eligible entry of another source than the bank's
//   last-served one exists.
// Latency: combinational.
// Timing: an N-input AND-OR per level and per summary bit.
module elb_txn_pick_bank #(
    parameter int unsigned N  = 8,
    parameter int unsigned NL = 6
) (
    // Entries of this bank
    input  logic [ N-1:0]         member_i,
    // Per-entry one-hot levels, eligibility, same-source bits
    input  logic [ N-1:0][NL-1:0] lvl_i,
    input  logic [ N-1:0]         elig_i,
    input  logic [ N-1:0]         same_i,
    // Bank summaries
    output logic [NL-1:0]         any_lvl_o,
    output logic                  any_elig_o,
    output logic                  other_o
);

  always_comb begin
    for (int unsigned k = 0; k < NL; k++) begin
      any_lvl_o[k] = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        any_lvl_o[k] = any_lvl_o[k] | (lvl_i[i][k] & member_i[i]);
      end
    end
  end

  // Every eligible entry has exactly one level (elb_txn_pick_entry): the bank has an eligible
  // entry when it has one at some level.
  assign any_elig_o = (any_lvl_o != '0);
  assign other_o = (elig_i & ~same_i & member_i) != '0;

endmodule : elb_txn_pick_bank
