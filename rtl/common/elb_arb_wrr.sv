// elb_arb_wrr: weighted round-robin arbiter over N requesters.
//
// Function: as elb_arb_rr, the first requester at or after the pointer is granted. The granted
//   requester keeps the pointer for up to weight_i[i] consecutive accepted grants (a weight of
//   0 counts as 1) while it keeps requesting; after its last grant of the turn, or as soon as
//   another requester is granted, the pointer moves past it. The grant always goes to some
//   requester when any requests (work-conserving). Under full load requester i receives
//   weight_i[i] / sum(weight_i) of the grants.
// Latency: gnt_o and gnt_idx_o are combinational from req_i, weight_i and the state registers;
//   the state moves at the edge that ends an advance_i cycle.
// Handshakes: gnt_o is one-hot or zero, a subset of req_i, nonzero whenever req_i is.
//   advance_i is only allowed while gnt_o is nonzero. weight_i is read at advance_i; a change
//   takes effect from the next accepted grant.
module elb_arb_wrr #(
    parameter int unsigned N        = 4,
    parameter int unsigned WEIGHT_W = 4
) (
    // Clock and reset
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Requests, weights and grant acceptance
    input  logic [                        N-1:0]               req_i,
    input  logic [                        N-1:0][WEIGHT_W-1:0] weight_i,
    input  logic                                               advance_i,
    // Grant
    output logic [                        N-1:0]               gnt_o,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0]               gnt_idx_o
);

  // Parameter checks
  if (N < 1) begin : g_chk_n
    $error("elb_arb_wrr: N must be >= 1, got %0d", N);
  end
  if (WEIGHT_W < 1) begin : g_chk_weight_w
    $error("elb_arb_wrr: WEIGHT_W must be >= 1, got %0d", WEIGHT_W);
  end

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  typedef logic [N-1:0] vec_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  // below[i] = |x[i-1:0], in log2(N) OR levels.
  function automatic vec_t prefix_or_below(vec_t x);
    vec_t p;
    vec_t below;
    p = x;
    for (int unsigned s = 1; s < N; s = s * 2) begin
      p = p | (p << s);
    end
    below = '0;
    for (int unsigned i = 1; i < N; i++) begin
      below[i] = p[i-1];
    end
    return below;
  endfunction

  // Lowest set bit of x, one-hot.
  function automatic vec_t first_set(vec_t x);
    return x & ~prefix_or_below(x);
  endfunction

  // State: priority mask (1 at and above the pointer), the requester of the current turn
  // (one-hot or zero) and the number of grants it has had in this turn.
  vec_t                mask_q;
  vec_t                holder_q;
  weight_t             used_q;

  vec_t                req_masked;
  vec_t                gnt;
  logic    [IDX_W-1:0] gnt_idx;
  weight_t             gnt_weight;
  weight_t             gnt_used;
  weight_t             gnt_last_count;
  logic                turn_ends;

  assign req_masked = req_i & mask_q;

  // Grant: requesters at or above the pointer first, else wrap to the lowest requester.
  always_comb begin
    if (|req_masked) begin
      gnt = first_set(req_masked);
    end else begin
      gnt = first_set(req_i);
    end
  end

  // One-hot to index, and the granted requester's weight (AND-OR select).
  always_comb begin
    gnt_idx    = '0;
    gnt_weight = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx    = gnt_idx | IDX_W'(i);
        gnt_weight = gnt_weight | weight_i[i];
      end
    end
  end

  // Grants already used in this turn count only if the same requester is granted again.
  assign gnt_used       = (|(gnt & holder_q)) ? used_q : '0;
  // Index of the last grant of a turn: weight - 1, with weight 0 counted as 1.
  assign gnt_last_count = (gnt_weight == '0) ? '0 : gnt_weight - weight_t'(1);
  assign turn_ends      = (gnt_used >= gnt_last_count);

  // Pointer: past the granted requester when its turn ends, else at it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance_i && (|gnt)) begin
      mask_q <= turn_ends ? prefix_or_below(gnt) : (prefix_or_below(gnt) | gnt);
    end
  end

  // Turn bookkeeping: holder and grants used; a finished turn leaves no holder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= '0;
      used_q   <= '0;
    end else if (advance_i && (|gnt)) begin
      holder_q <= turn_ends ? '0 : gnt;
      used_q   <= turn_ends ? '0 : gnt_used + weight_t'(1);
    end
  end

  assign gnt_o     = gnt;
  assign gnt_idx_o = gnt_idx;

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/arb_wrr)
  // proves it as written.
  // No starvation: wait_q[i] counts the grants accepted by other requesters while requester i
  // requests; it is cleared when i drops its request or its grant is accepted. Every other
  // requester has at most one turn of at most MAX_W grants before i, so wait_q[i] stays within
  // (N - 1) * MAX_W. Inductive form: the pointer is the number of zeros below the ones of mask_q
  // (N counts as 0), the turn holder sits at the pointer, and wait_q[i] - (grants of the
  // holder's turn) + MAX_W * (distance from the pointer up to i) never exceeds the bound.
  localparam int unsigned MAX_W = (2 ** WEIGHT_W) - 1;
  localparam int unsigned WAIT_BOUND = (N - 1) * MAX_W;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  logic        [N-1:0][WAIT_W-1:0] wait_q;
  vec_t                            mask_low;
  int unsigned                     ptr_pos;
  logic                            mask_thermo;
  vec_t                            ptr_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && gnt_o[i])) begin
          wait_q[i] <= '0;
        end else if (advance_i && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + WAIT_W'(1);
        end
      end
    end
  end

  assign mask_low    = ~mask_q;
  assign mask_thermo = ((mask_low >> 1) & ~mask_low) == '0;
  assign ptr_onehot  = (mask_q == '0) ? vec_t'(1) : first_set(mask_q);

  always_comb begin
    ptr_pos = 0;
    for (int unsigned i = 0; i < N; i++) begin
      ptr_pos += 32'(mask_low[i]);
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & (gnt_o - vec_t'(1))) == '0)
  else $error("elb_arb_wrr: grant not one-hot");

  a_gnt_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0)
  else $error("elb_arb_wrr: grant to a requester that does not request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !(|req_i) || (|gnt_o))
  else $error("elb_arb_wrr: requests pending but no grant");

  a_advance_with_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) !advance_i || (|gnt_o))
  else $error("elb_arb_wrr: advance_i without a grant");

  // The priority mask is ones from the pointer up; a turn holder is the requester at the
  // pointer, and a turn has had fewer than MAX_W grants.
  a_mask_thermo :
  assert property (@(posedge clk) disable iff (!rst_n) mask_thermo)
  else $error("elb_arb_wrr: priority mask is not contiguous from the top");

  a_holder_at_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) (holder_q == '0) || (holder_q == ptr_onehot))
  else $error("elb_arb_wrr: turn holder is not the requester at the pointer");

  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(used_q) < MAX_W) && ((holder_q != '0) || (used_q == '0)))
  else $error("elb_arb_wrr: grants of the turn out of range");

  for (genvar i = 0; i < N; i++) begin : g_wait_chk
    int unsigned ptr_dist;
    int unsigned turn_used;

    assign ptr_dist  = (i >= ptr_pos) ? (i - ptr_pos) : (i + N - ptr_pos);
    assign turn_used = (holder_q[i] || (holder_q == '0)) ? 0 : 32'(used_q);

    a_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[i]) <= WAIT_BOUND)
    else $error("elb_arb_wrr: requester %0d waited %0d accepted grants", i, wait_q[i]);

    a_wait_dist :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(wait_q[i]) + MAX_W * ptr_dist <= WAIT_BOUND + turn_used)
    else $error("elb_arb_wrr: requester %0d waits more than the pointer distance allows", i);
  end
`endif

endmodule
