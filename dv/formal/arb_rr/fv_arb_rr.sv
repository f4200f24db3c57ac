// fv_arb_rr: formal harness of the round-robin arbiter elb_arb_rr (N = 5, not a power of two)
// for SymbiYosys (elb_arb_rr.sby). The arbiter's own assertions are the properties: grant
// one-hot or zero and only to a requester, work-conserving, and no starvation (a requester that
// keeps requesting is granted within N - 1 grants accepted by others). The harness assumes reset
// in the first cycle and the arbiter's rule that a grant is accepted only while one is shown;
// requests and acceptance are otherwise free in every cycle.
module fv_arb_rr (
    // Clock, reset
    input logic       clk,
    input logic       rst_n,
    // Requests and grant acceptance
    input logic [4:0] req_i,
    input logic       advance_i
);
  localparam int unsigned N = 5;

  logic [N-1:0] gnt;
  logic [  2:0] gnt_idx;
  logic         first_q = 1'b1;  // formal only: the first cycle of the trace

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!(|gnt)) assume (!advance_i);
  end

  elb_arb_rr #(
      .N(N)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  logic unused_idx;
  assign unused_idx = ^gnt_idx;
endmodule : fv_arb_rr
