// fv_age_matrix: formal harness of the age matrix elb_age_matrix (N = 4, NQ = 2) for
// SymbiYosys (elb_age_matrix.sby). The matrix's own assertions are the properties: a strict
// total order over the valid entries (irreflexive, antisymmetric and total, transitive) and each
// query selects the oldest valid entry of its mask. The harness adds the allocation order as
// specified: for one pair of entries (a, b), fixed but arbitrary, a flag records whether a was
// allocated before b, and older_o[a][b] must equal it while both are valid. The harness assumes
// reset in the first cycle and the allocation rules (an allocation to an entry that is invalid
// or freed in the same cycle, in range; frees of valid entries only).
module fv_age_matrix (
    // Clock, reset
    input logic            clk,
    input logic            rst_n,
    // Allocation, release, queries
    input logic            alloc_i,
    input logic [1:0]      alloc_idx_i,
    input logic [3:0]      free_i,
    input logic [1:0][3:0] query_i,
    // The tracked pair, taken in the first cycle
    input logic [1:0]      pair_a_i,
    input logic [1:0]      pair_b_i
);
  localparam int unsigned N = 4;

  logic [N-1:0] valid;
  logic [1:0][N-1:0] oldest;
  logic [N-1:0][N-1:0] older;
  logic first_q = 1'b1;  // formal only: the first cycle of the trace
  logic [1:0] pair_a_q;
  logic [1:0] pair_b_q;
  logic a_before_b_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (first_q) begin
      pair_a_q <= pair_a_i;
      pair_b_q <= pair_b_i;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (alloc_i) assume (!valid[alloc_idx_i] || free_i[alloc_idx_i]);
    assume ((free_i & ~valid) == '0);
  end

  // Allocation order of the tracked pair: the entry allocated last is the younger.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_before_b_q <= 1'b0;
    end else if (alloc_i && (alloc_idx_i == pair_b_q)) begin
      a_before_b_q <= 1'b1;
    end else if (alloc_i && (alloc_idx_i == pair_a_q)) begin
      a_before_b_q <= 1'b0;
    end
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_q || (pair_a_q == pair_b_q) || !(valid[pair_a_q] && valid[pair_b_q])
    || (older[pair_a_q][pair_b_q] == a_before_b_q));

  elb_age_matrix #(
      .N (N),
      .NQ(2)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_i    (alloc_i),
      .alloc_idx_i(alloc_idx_i),
      .free_i     (free_i),
      .valid_o    (valid),
      .query_i    (query_i),
      .oldest_o   (oldest),
      .older_o    (older)
  );

  logic unused_oldest;
  assign unused_oldest = ^oldest;
endmodule : fv_age_matrix
