// elb_rst_sync: reset synchronizer, asynchronous assertion and synchronous release.
//
// Function: rst_n_o falls as soon as arst_n_i falls (no clock needed) and rises on the
//   STAGES-th rising edge of clk after arst_n_i has risen, so every flop reset by rst_n_o leaves
//   reset on the same clock edge and away from the recovery/removal window.
//   test_mode_i = 1 (scan) passes arst_n_i straight to rst_n_o so the tester controls reset.
//   test_mode_i is static during functional operation.
// Latency: assertion is combinational; release takes STAGES to STAGES+1 rising edges of clk.
// Reset: arst_n_i is the asynchronous reset of the chain itself.
// Handshakes: none.
module elb_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    // Destination clock
    input  logic clk,
    // Asynchronous reset request (active low) and scan bypass
    input  logic arst_n_i,
    input  logic test_mode_i,
    // Synchronized reset (active low)
    output logic rst_n_o
);

  // Parameter checks
  if (STAGES < 2) begin : g_chk_stages
    $error("elb_rst_sync: STAGES must be >= 2, got %0d", STAGES);
  end

  // Chain of flops that shifts in a constant 1 once arst_n_i is released. The last stage is a
  // separate variable: it is the reset net, the earlier stages are only its data path.
  logic [STAGES-2:0] sync_q;
  logic [STAGES-2:0] sync_next;
  logic              rst_q;

  always_comb begin
    sync_next[0] = 1'b1;
    for (int unsigned i = 1; i < STAGES - 1; i++) begin
      sync_next[i] = sync_q[i-1];
    end
  end

  always_ff @(posedge clk or negedge arst_n_i) begin
    if (!arst_n_i) begin
      sync_q <= '0;
      rst_q  <= 1'b0;
    end else begin
      sync_q <= sync_next;
      rst_q  <= sync_q[STAGES-2];
    end
  end

  // Scan bypass: the mux is the only logic on the synchronized reset path.
  assign rst_n_o = test_mode_i ? arst_n_i : rst_q;

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/fifo_async)
  // proves it as written. The copies of the last edge are cleared with the reset input.
  logic rst_n_o_q;
  logic arst_n_q;

  always_ff @(posedge clk or negedge arst_n_i) begin
    if (!arst_n_i) begin
      rst_n_o_q <= 1'b0;
      arst_n_q  <= 1'b0;
    end else begin
      rst_n_o_q <= rst_n_o;
      arst_n_q  <= arst_n_i;
    end
  end

  // The release moves through the stages in order (ones fill from stage 0), and the released
  // state implies a full chain and a high reset input at the last edge (what the release check
  // relies on between edges).
  logic state_ok;

  always_comb begin
    state_ok = !rst_q || (arst_n_q && (&sync_q));
    for (int unsigned i = 1; i < STAGES - 1; i++) begin
      state_ok &= !sync_q[i] || sync_q[i-1];
    end
  end

  a_release_state :
  assert property (@(posedge clk) test_mode_i || state_ok)
  else $error("elb_rst_sync: release state out of order");

  a_assert_follows :
  assert property (@(posedge clk) arst_n_i || !rst_n_o)
  else $error("elb_rst_sync: rst_n_o released while arst_n_i is low");

  a_release_sync :
  assert property (@(posedge clk) test_mode_i || !rst_n_o || rst_n_o_q || arst_n_q)
  else $error("elb_rst_sync: rst_n_o released without a synchronized arst_n_i release");
`endif

endmodule
