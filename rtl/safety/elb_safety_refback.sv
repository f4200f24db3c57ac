// elb_safety_refback: REF hand-back of the safety monitor (doc/units/safety.rst, "Refresh
//   hand-back"). A device that sees a CA parity error ignores the errant command and every
//   command after it until ALERT_n rises; a REF among them is not done.
// Function: per rank, a REF recorded in the replay buffer (push_i) is *young* until its age
//   passes win_i + 1 cycles (win_i: the alert window W, 0 without CA parity; 1 more for the
//   alert's qualification) with no qualified alert (alert_i): it was then issued before any
//   errant command and is done. A young REF when alert_i is high, and a REF recorded while it is
//   high, are *kept*. When a hold ends in a replay (capture_i) the kept REFs of each rank are
//   handed back if a pulse since the last capture was CA parity (par_i; a write-CRC pulse makes
//   no device ignore a command), else dropped; clear_i (the sequence releases its buffer) drops
//   them; a rank in self-refresh (sr_i) keeps nothing. Every qualified alert runs a sequence,
//   so kept REFs always meet a capture or a release.
// Latency: back_o[r] pulses from the cycle after capture_i, one cycle per kept REF of rank r.
// Handshakes: none (levels and pulses).
module elb_safety_refback #(
    parameter int unsigned NR = 2
) (
    // Clock and reset
    input  logic          clk,
    input  logic          rst_n,
    // Alert window W in core cycles (0 without CA parity)
    input  logic [   7:0] win_i,
    // A REF to rank r recorded in the replay buffer in this cycle (its issue cycle)
    input  logic [NR-1:0] push_i,
    // The qualified alert (elb_safety_alert); a pulse was classified as CA parity
    input  logic          alert_i,
    input  logic          par_i,
    // The hold ends and the replay starts; the sequence releases its buffer
    input  logic          capture_i,
    input  logic          clear_i,
    // Rank in self-refresh
    input  logic [NR-1:0] sr_i,
    // A REF granted to rank r was not done by the device (one pulse per REF)
    output logic [NR-1:0] back_o
);

  localparam int unsigned KW = 3;
  localparam logic [KW-1:0] KMAX = '1;

  if (NR < 1) begin : g_chk_nr
    $error("elb_safety_refback: at least one rank");
  end

  function automatic logic [KW-1:0] sat_add(input logic [KW-1:0] a, input logic [KW-1:0] b);
    return ((KW + 1)'(a) + (KW + 1)'(b) > (KW + 1)'(KMAX)) ? KMAX : a + b;
  endfunction

  // A parity pulse since the last capture (the window's commands may have been ignored).
  logic par_q;
  logic hand;  // this capture hands the kept REFs back

  assign hand = capture_i && (par_q || par_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q <= 1'b0;
    end else if (capture_i || clear_i) begin
      par_q <= 1'b0;
    end else if (par_i) begin
      par_q <= 1'b1;
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic young_q;
    logic [7:0] age_q;
    logic [KW-1:0] kept_q;
    logic [KW-1:0] back_q;
    logic young_done;
    logic [KW-1:0] kept_add;

    // Two REFs to a rank are tRFC apart, more than the window as a rule; a second REF while one
    // is still young keeps the first (handed back at most once too often, never missed).
    assign young_done = young_q && !alert_i && (9'(age_q) >= 9'(win_i) + 9'd2);
    assign kept_add = KW'(young_q && (alert_i || (push_i[r] && !young_done)))
        + KW'(push_i[r] && alert_i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        young_q <= 1'b0;
        age_q   <= '0;
      end else if (sr_i[r]) begin
        young_q <= 1'b0;
      end else if (push_i[r] && !alert_i) begin
        young_q <= 1'b1;
        age_q   <= 8'd1;
      end else if (alert_i || young_done) begin
        young_q <= 1'b0;
      end else if (young_q && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
    end

    // The kept REFs of the capture cycle's own additions go to the next capture.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q <= '0;
      end else if (sr_i[r] || clear_i) begin
        kept_q <= '0;
      end else if (capture_i) begin
        kept_q <= kept_add;
      end else begin
        kept_q <= sat_add(kept_q, kept_add);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        back_q <= '0;
      end else if (hand && !sr_i[r]) begin
        back_q <= sat_add(back_q - KW'(back_q != '0), kept_q);
      end else if (back_q != '0) begin
        back_q <= back_q - 1'b1;
      end
    end

    assign back_o[r] = (back_q != '0);

`ifndef SYNTHESIS
    a_kept_room :
    assert property (@(posedge clk) disable iff (!rst_n) (kept_add != '0) |-> (kept_q != KMAX))
    else $error("elb_safety_refback: more kept REFs of rank %0d than counted", r);
    a_back_room :
    assert property (@(posedge clk) disable iff (!rst_n) hand |-> (back_q <= KMAX - kept_q))
    else $error("elb_safety_refback: more handed-back REFs of rank %0d than counted", r);
`endif
  end

`ifndef SYNTHESIS
  a_capture_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_i && clear_i))
  else $error("elb_safety_refback: capture and release in one cycle");
`endif

endmodule : elb_safety_refback
