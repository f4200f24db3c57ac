// elb_arb_rr: round-robin arbiter over N requesters.
//
// Function: gnt_o grants the first requester at or after the priority pointer, wrapping
//   around; gnt_idx_o is its index. advance_i (the grant was accepted this cycle) moves the
//   pointer to the requester after the granted one, so every requester that keeps requesting
//   is granted within N accepted grants. Without advance_i the pointer stays and the grant
//   follows req_i (a requester that drops its request loses the grant).
// Latency: gnt_o and gnt_idx_o are combinational from req_i and the pointer register; the
//   pointer moves at the edge that ends an advance_i cycle.
// Handshakes: gnt_o is one-hot or zero, a subset of req_i, and nonzero whenever req_i is.
//   advance_i is only allowed while gnt_o is nonzero.
// Timing: two parallel find-first-set stages, each a log2(N)-deep prefix OR.
module elb_arb_rr #(
    parameter int unsigned N = 4
) (
    // Clock and reset
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Requests and grant acceptance
    input  logic [                        N-1:0] req_i,
    input  logic                                 advance_i,
    // Grant
    output logic [                        N-1:0] gnt_o,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o
);

  // Parameter checks
  if (N < 1) begin : g_chk_n
    $error("elb_arb_rr: N must be >= 1, got %0d", N);
  end

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  typedef logic [N-1:0] vec_t;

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

  // Priority mask: 1 at and above the pointer. All ones after reset (requester 0 first).
  vec_t mask_q;
  vec_t req_masked;
  vec_t gnt;
  logic [IDX_W-1:0] gnt_idx;

  assign req_masked = req_i & mask_q;

  // Requesters at or above the pointer win; otherwise wrap to the lowest requester.
  always_comb begin
    if (|req_masked) begin
      gnt = first_set(req_masked);
    end else begin
      gnt = first_set(req_i);
    end
  end

  // One-hot to index: OR of the indices of set bits.
  always_comb begin
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | IDX_W'(i);
      end
    end
  end

  // After an accepted grant the pointer moves just above the granted requester.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance_i && (|gnt)) begin
      mask_q <= prefix_or_below(gnt);
    end
  end

  assign gnt_o     = gnt;
  assign gnt_idx_o = gnt_idx;

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/arb_rr)
  // proves it as written.
  // No starvation: wait_q[i] counts the grants accepted by other requesters while requester i
  // requests; it is cleared when i drops its request or its grant is accepted. The pointer
  // passes every requester between itself and i at most once before i, so wait_q[i] stays
  // below N. The pointer is the number of zeros below the ones of mask_q (N counts as 0), and
  // wait_q[i] plus the distance from the pointer up to i never exceeds N - 1.
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic        [N-1:0][WAIT_W-1:0] wait_q;
  vec_t                            mask_low;
  int unsigned                     ptr_pos;
  logic                            mask_thermo;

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

  always_comb begin
    ptr_pos = 0;
    for (int unsigned i = 0; i < N; i++) begin
      ptr_pos += 32'(mask_low[i]);
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & (gnt_o - vec_t'(1))) == '0)
  else $error("elb_arb_rr: grant not one-hot");

  a_gnt_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0)
  else $error("elb_arb_rr: grant to a requester that does not request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !(|req_i) || (|gnt_o))
  else $error("elb_arb_rr: requests pending but no grant");

  a_advance_with_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) !advance_i || (|gnt_o))
  else $error("elb_arb_rr: advance_i without a grant");

  // The priority mask is ones from the pointer up.
  a_mask_thermo :
  assert property (@(posedge clk) disable iff (!rst_n) mask_thermo)
  else $error("elb_arb_rr: priority mask is not contiguous from the top");

  for (genvar i = 0; i < N; i++) begin : g_wait_chk
    int unsigned ptr_dist;

    assign ptr_dist = (i >= ptr_pos) ? (i - ptr_pos) : (i + N - ptr_pos);

    a_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[i]) < N)
    else $error("elb_arb_rr: requester %0d waited %0d accepted grants", i, wait_q[i]);

    a_wait_dist :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[i]) + ptr_dist < N)
    else $error("elb_arb_rr: requester %0d waits more than the pointer distance allows", i);
  end
`endif

endmodule
