// elb_sync_bit: multi-flop synchronizer for one level signal into the clk domain.
//
// Function: d_i is sampled by a chain of STAGES flops clocked by clk; q_o is the last flop. d_i
//   must come from a flop in its own domain (no logic between that flop and d_i) and must be a
//   level, or a pulse that is held long enough to be sampled (use elb_sync_pulse for events).
//   Only one bit crosses here; a multi-bit value needs elb_fifo_async or elb_sync_reqack.
// Latency: a change of d_i is seen on q_o after STAGES to STAGES+1 rising edges of clk (the
//   extra edge when the change lands inside the setup/hold window of the first flop).
// Reset: rst_n (active low, asynchronous) sets every stage to RESET_VAL.
// Handshakes: none.
module elb_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter logic        RESET_VAL = 1'b0
) (
    // Destination clock and reset
    input  logic clk,
    input  logic rst_n,
    // Asynchronous input and synchronized output
    input  logic d_i,
    output logic q_o
);

  // Parameter checks
  if (STAGES < 2) begin : g_chk_stages
    $error("elb_sync_bit: STAGES must be >= 2, got %0d", STAGES);
  end

  // Synchronizer chain; stage 0 is the only flop that may go metastable.
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{RESET_VAL}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = sync_q[STAGES-1];

`ifndef SYNTHESIS
  // One clocked expression, so that the formal harness (dv/formal/fifo_async) proves it as
  // written: every stage sampled after the reset holds d_i of as many edges ago, so q_o is d_i
  // delayed by STAGES edges once the chain has filled.
  logic [STAGES-1:0] d_hist_q;  // d_i at the last STAGES edges, newest in bit 0
  logic [STAGES-1:0] hist_valid_q;  // bit k: d_hist_q[k] was sampled after the reset
  logic              hist_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[STAGES-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    d_hist_q <= {d_hist_q[STAGES-2:0], d_i};
  end

  assign hist_ok = ((sync_q ^ d_hist_q) & hist_valid_q) == '0;

  a_delay :
  assert property (@(posedge clk) disable iff (!rst_n) hist_ok)
  else $error("elb_sync_bit: q_o is not d_i delayed by STAGES cycles");
`endif

endmodule
