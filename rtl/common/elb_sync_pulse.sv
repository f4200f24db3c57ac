// elb_sync_pulse: toggle synchronizer for single-cycle events from src_clk to dst_clk.
//
// Function: each src_pulse_i cycle flips a toggle flop in the source domain; the toggle level
//   crosses through elb_sync_bit and each change of the synchronized level gives one
//   dst_pulse_o cycle.
// Spacing rule: every toggle level must be sampled by at least two consecutive rising edges of
//   dst_clk, so two source pulses must be more than one dst_clk period plus the flop
//   setup/hold window apart. A safe rule is two dst_clk periods (e.g. one pulse per 10 cycles
//   at src 500 MHz, dst 100 MHz). Pulses closer than that are lost in pairs. The rule is
//   checked by an assertion in the destination domain.
// Latency: dst_pulse_o rises STAGES to STAGES+1 dst_clk edges after the src_clk edge that
//   sampled src_pulse_i.
// Reset: src_rst_n and dst_rst_n are one reset (asserted together); a reset of the source
//   domain alone must not reach src_rst_n (while the toggle is 1 it would give a dst_pulse_o
//   without an event; so would a destination-only reset). src_pulse_i may fall at any time.
// Handshakes: none (fire and forget).
module elb_sync_pulse #(
    parameter int unsigned STAGES = 2
) (
    // Source domain
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse_i,
    // Destination domain
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse_o
);

  // Parameter checks
  if (STAGES < 2) begin : g_chk_stages
    $error("elb_sync_pulse: STAGES must be >= 2, got %0d", STAGES);
  end

  // Source toggle flop: the only signal that crosses.
  logic src_toggle_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  // Destination: synchronize the level, then detect its changes.
  logic dst_toggle_sync;
  logic dst_toggle_q;

  elb_sync_bit #(
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_sync_toggle (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  (src_toggle_q),
      .q_o  (dst_toggle_sync)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse_o = dst_toggle_sync ^ dst_toggle_q;

`ifndef SYNTHESIS
  // Simulation-only count of source events, sampled at every dst_clk edge to check the
  // spacing rule: between two dst_clk edges at most one event, and after an event the next
  // dst_clk interval has none. A second count, cleared only with the destination, checks that
  // every destination pulse answers a source event (none from a one-sided reset).
  int unsigned src_event_count;
  int unsigned dst_seen_count;
  logic        new_event;
  logic        both_rst_n;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_event_count <= 0;
    end else if (src_pulse_i) begin
      src_event_count <= src_event_count + 1;
    end
  end

  always_ff @(posedge dst_clk) begin
    dst_seen_count <= src_event_count;
  end

  int unsigned src_sent_count;  // source events since the destination's reset
  int unsigned dst_pulse_count;  // destination pulses since its reset

  always_ff @(posedge src_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      src_sent_count <= 0;
    end else if (src_pulse_i && src_rst_n) begin
      src_sent_count <= src_sent_count + 1;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_pulse_count <= 0;
    end else if (dst_pulse_o) begin
      dst_pulse_count <= dst_pulse_count + 1;
    end
  end

  assign new_event  = (src_event_count != dst_seen_count);
  assign both_rst_n = src_rst_n && dst_rst_n;

  a_spacing_one :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n)
    src_event_count <= dst_seen_count + 1)
  else $error("elb_sync_pulse: two source pulses within one dst_clk period");

  a_no_spurious :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    !dst_pulse_o || (dst_pulse_count < src_sent_count))
  else $error("elb_sync_pulse: destination pulse without a source event");

  a_spacing_two :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n) new_event |=> !new_event)
  else $error("elb_sync_pulse: source pulses closer than two dst_clk edges");
`endif

endmodule
