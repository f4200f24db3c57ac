// elb_age_matrix: allocation-order tracker for N entries, with NQ oldest-entry queries.
//
// Function: alloc_i makes entry alloc_idx_i valid and younger than every other entry;
//   free_i[i] makes entry i invalid (any number per cycle). An entry may be freed and
//   allocated again in the same cycle (the new allocation wins). For each query q,
//   oldest_o[q] is the oldest valid entry among query_i[q] (one-hot, or zero when no valid
//   entry is in the mask). older_o[i][j] = 1 when entries i and j are both valid and i was
//   allocated before j.
// Storage: one flop per pair i < j (N*(N-1)/2), set when i is older than j. An
//   allocation of entry a writes every pair that contains a; nothing else changes the order,
//   so the valid entries always form a strict total order.
// Latency: outputs are combinational from the registers and query_i; an allocation or free
//   shows from the next cycle.
// Timing: each oldest bit is an AND-OR over N-1 terms (log2(N) levels), no search loop.
// Handshakes: alloc_i only to an entry that is invalid or freed in the same cycle; free_i only
//   to valid entries.
module elb_age_matrix #(
    parameter int unsigned N  = 8,
    parameter int unsigned NQ = 1
) (
    // Clock and reset
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Allocation and release
    input  logic                                        alloc_i,
    input  logic [((N > 1) ? $clog2(N) : 1)-1:0]        alloc_idx_i,
    input  logic [                        N-1:0]        free_i,
    // Entry state
    output logic [                        N-1:0]        valid_o,
    // Oldest-entry queries
    input  logic [                       NQ-1:0][N-1:0] query_i,
    output logic [                       NQ-1:0][N-1:0] oldest_o,
    // Full pairwise order
    output logic [                        N-1:0][N-1:0] older_o
);

  // Parameter checks
  if (N < 2) begin : g_chk_n
    $error("elb_age_matrix: N must be >= 2, got %0d", N);
  end
  if (NQ < 1) begin : g_chk_nq
    $error("elb_age_matrix: NQ must be >= 1, got %0d", NQ);
  end

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned PAIRS = N * (N - 1) / 2;

  typedef logic [N-1:0] vec_t;

  // Position of pair (i, j), i < j, in the packed triangle: rows of N-1, N-2, ... pairs.
  function automatic int unsigned pair_pos(int unsigned i, int unsigned j);
    return i * N - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  vec_t             valid_q;
  vec_t             alloc_onehot;
  // Pair relation for i < j: bit pair_pos(i, j) = 1 when i is older than j.
  logic [PAIRS-1:0] rel_q;
  logic [PAIRS-1:0] rel_next;
  // Order for every ordered pair: older_raw[i][j] = i allocated before j (stale if invalid);
  // older_by[i] is column i of it: bit j set when j was allocated before i.
  vec_t [    N-1:0] older_raw;
  vec_t [    N-1:0] older_by;

  // Decoded allocation
  for (genvar i = 0; i < N; i++) begin : g_alloc_dec
    assign alloc_onehot[i] = alloc_i && (alloc_idx_i == IDX_W'(i));
  end

  // Valid: the allocation sets a bit after the free of the same entry clears it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~free_i) | alloc_onehot;
    end
  end

  // Allocating j makes every i < j older than j; allocating i makes i younger than every
  // j > i. One allocation per cycle, so the two never meet in one pair. The relation of an
  // invalid entry is stale and is masked by valid_q wherever it is used.
  for (genvar i = 0; i < N; i++) begin : g_rel_row
    for (genvar j = i + 1; j < N; j++) begin : g_rel_col
      localparam int unsigned POS = pair_pos(i, j);

      assign rel_next[POS] = alloc_onehot[j] ? 1'b1 : (alloc_onehot[i] ? 1'b0 : rel_q[POS]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_q <= '0;
    end else if (alloc_i) begin
      rel_q <= rel_next;
    end
  end

  // Full relation from the stored triangle, and its transpose.
  for (genvar i = 0; i < N; i++) begin : g_order_row
    for (genvar j = 0; j < N; j++) begin : g_order_col
      if (i < j) begin : g_upper
        assign older_raw[i][j] = rel_q[pair_pos(i, j)];
      end else if (i > j) begin : g_lower
        assign older_raw[i][j] = !rel_q[pair_pos(j, i)];
      end else begin : g_diag
        assign older_raw[i][j] = 1'b0;
      end
      assign older_by[j][i] = older_raw[i][j];
    end
  end

  // oldest[q][i]: i is valid and in the mask, and no other valid entry in the mask is older.
  for (genvar q = 0; q < NQ; q++) begin : g_query
    for (genvar i = 0; i < N; i++) begin : g_entry
      assign oldest_o[q][i] = valid_q[i] && query_i[q][i]
                            && !(|(valid_q & query_i[q] & older_by[i]));
    end
  end

  // Pairwise order of valid entries
  for (genvar i = 0; i < N; i++) begin : g_older_out
    assign older_o[i] = valid_q[i] ? (older_raw[i] & valid_q) : '0;
  end

  assign valid_o = valid_q;

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/age_matrix)
  // proves it as written; the pairwise checks are reduced to one flag per property.
  // older_cnt[i] is the number of valid entries older than valid entry i. The order is
  // transitive exactly when every older entry has the smaller count (a cycle would need a count
  // smaller than itself); the three-entry form also runs where N is at most CHK_TRIPLE_N.
  localparam int unsigned CHK_TRIPLE_N = 16;
  localparam int unsigned CNT_W = $clog2(N + 1);

  logic [ N-1:0][CNT_W-1:0] older_cnt;
  logic                     order_total_ok;  // irreflexive, antisymmetric and total
  logic                     order_rank_ok;  // transitive (count form)
  logic                     order_trans_ok;  // transitive (three-entry form)
  logic [NQ-1:0]            oldest_ok;  // one-hot, found, in the mask, older than the rest

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      older_cnt[i] = '0;
      for (int unsigned j = 0; j < N; j++) begin
        older_cnt[i] += CNT_W'(older_o[j][i]);
      end
    end
  end

  always_comb begin
    order_total_ok = 1'b1;
    order_rank_ok  = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      order_total_ok &= !older_o[i][i];
      for (int unsigned j = 0; j < N; j++) begin
        if (i != j) begin
          order_total_ok &= !(valid_q[i] && valid_q[j]) || (older_o[i][j] != older_o[j][i]);
          order_rank_ok &= !older_o[i][j] || (older_cnt[i] < older_cnt[j]);
        end
      end
    end
  end

  if (N <= CHK_TRIPLE_N) begin : g_triple
    always_comb begin
      order_trans_ok = 1'b1;
      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned j = 0; j < N; j++) begin
          for (int unsigned k = 0; k < N; k++) begin
            order_trans_ok &= !(older_o[i][j] && older_o[j][k]) || older_o[i][k];
          end
        end
      end
    end
  end else begin : g_no_triple
    assign order_trans_ok = 1'b1;
  end

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      oldest_ok[q] = ((oldest_o[q] & (oldest_o[q] - vec_t'(1))) == '0)
          && (!(|(query_i[q] & valid_q)) || (|oldest_o[q]));
      for (int unsigned i = 0; i < N; i++) begin
        if (oldest_o[q][i]) begin
          oldest_ok[q] &= valid_q[i] && query_i[q][i]
              && ((valid_q & query_i[q] & ~older_o[i] & ~(vec_t'(1) << i)) == '0);
        end
      end
    end
  end

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc_i || !valid_q[alloc_idx_i] || free_i[alloc_idx_i])
  else $error("elb_age_matrix: allocation of an entry that stays valid");

  a_alloc_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_i || (32'(alloc_idx_i) < N))
  else $error("elb_age_matrix: allocation index out of range");

  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (free_i & ~valid_q) == '0)
  else $error("elb_age_matrix: free of an entry that is not valid");

  a_order_total :
  assert property (@(posedge clk) disable iff (!rst_n) order_total_ok)
  else $error("elb_age_matrix: valid entries not strictly ordered");

  a_order_rank :
  assert property (@(posedge clk) disable iff (!rst_n) order_rank_ok)
  else $error("elb_age_matrix: order not transitive (an older entry has no smaller count)");

  a_order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) order_trans_ok)
  else $error("elb_age_matrix: order of three entries not transitive");

  a_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) &oldest_ok)
  else $error("elb_age_matrix: a query does not select the oldest valid entry of its mask");
`endif

endmodule
