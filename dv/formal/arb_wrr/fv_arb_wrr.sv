// fv_arb_wrr: formal harness of the weighted round-robin arbiter elb_arb_wrr (N = 3,
// WEIGHT_W = 2) for SymbiYosys (elb_arb_wrr.sby). The arbiter's own assertions are the
// properties: grant one-hot or zero and only to a requester, work-conserving, and no starvation
// (a requester that keeps requesting is granted within (N - 1) * (2^WEIGHT_W - 1) grants
// accepted by others). The harness assumes reset in the first cycle and the arbiter's rule that
// a grant is accepted only while one is shown; requests, weights (changing at any time) and
// acceptance are otherwise free.
module fv_arb_wrr (
    // Clock, reset
    input logic            clk,
    input logic            rst_n,
    // Requests, weights and grant acceptance
    input logic [2:0]      req_i,
    input logic [2:0][1:0] weight_i,
    input logic            advance_i
);
  localparam int unsigned N = 3;

  logic [N-1:0] gnt;
  logic [  1:0] gnt_idx;
  logic         first_q = 1'b1;  // formal only: the first cycle of the trace

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!(|gnt)) assume (!advance_i);
  end

  elb_arb_wrr #(
      .N       (N),
      .WEIGHT_W(2)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (req_i),
      .weight_i (weight_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  logic unused_idx;
  assign unused_idx = ^gnt_idx;
endmodule : fv_arb_wrr
