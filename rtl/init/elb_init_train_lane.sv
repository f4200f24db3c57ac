// elb_init_train_lane: training evaluator of one byte lane (doc/units/init.rst, "Training
//   sequencer", evaluation per lane).
// Function: a sweep starts with clr_i; every smp_i gives the result of one tap (tap_i, rising
//   0 to 2^TAP_W - 1): rd_i = 0 takes the write-leveling response resp_i, rd_i = 1 the MPR
//   compare of the lane's 8 bytes (bytes_i[k] of beat k: 0x00 in even beats, 0xFF in odd beats).
//   win_i = 0 (edge, write leveling and read gate): the result is the first passing tap whose
//   previous tap failed. win_i = 1 (window, read eye): the first passing tap opens the first
//   window, following passing taps extend it, a failing tap closes it; later windows are
//   ignored; the result is (first + last) >> 1. ok_o: a result exists.
// Latency: ok_o, first_o, last_o registered, one cycle after smp_i; res_o combinational from
//   those registers (a 7-bit add in window mode).
// Handshakes: none; clr_i and smp_i are never high together (assertion).
module elb_init_train_lane #(
    parameter  int unsigned TAP_W = elb_pkg::ELB_TAP_W,
    localparam int unsigned NBEAT = elb_pkg::ELB_BURST_LEN
) (
    // Clock and reset
    input  logic                  clk,
    input  logic                  rst_n,
    // Sweep control
    input  logic                  clr_i,
    input  logic                  win_i,
    input  logic                  rd_i,
    input  logic                  smp_i,
    input  logic [TAP_W-1:0]      tap_i,
    // Sample inputs: write-leveling response, MPR read bytes of the lane
    input  logic                  resp_i,
    input  logic [NBEAT-1:0][7:0] bytes_i,
    // Result
    output logic                  ok_o,
    output logic [TAP_W-1:0]      res_o,
    output logic [TAP_W-1:0]      first_o,
    output logic [TAP_W-1:0]      last_o
);

  // MPR0 default pattern in the serial format: beat k carries bit 7 - k of 0101_0101 on every DQ.
  localparam logic [7:0] MPR_LOW = 8'h00;
  localparam logic [7:0] MPR_HIGH = 8'hFF;

  if (TAP_W < 2) begin : g_chk_tap
    $error("elb_init_train_lane: TAP_W must be at least 2");
  end

  logic mpr_match;
  logic pass;

  always_comb begin
    mpr_match = 1'b1;
    for (int unsigned k = 0; k < NBEAT; k++) begin
      mpr_match &= (bytes_i[k] == (k[0] ? MPR_HIGH : MPR_LOW));
    end
  end

  assign pass = rd_i ? mpr_match : resp_i;

  // ------------------------------------------------------------------------------------------
  // Evaluation state
  // ------------------------------------------------------------------------------------------
  logic seen_q;  // a tap of this sweep has been sampled
  logic prev_q;  // its sample
  logic ok_q;
  logic open_q;  // window mode: the first window is still open
  logic [TAP_W-1:0] first_q;  // edge mode: the result; window mode: the window's first tap
  logic [TAP_W-1:0] last_q;

  logic edge_hit;
  logic win_start;
  logic win_grow;

  assign edge_hit  = !win_i && !ok_q && seen_q && !prev_q && pass;
  assign win_start = win_i && !ok_q && pass;
  assign win_grow  = win_i && open_q && pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      prev_q <= 1'b0;
      ok_q   <= 1'b0;
      open_q <= 1'b0;
    end else if (clr_i) begin
      seen_q <= 1'b0;
      prev_q <= 1'b0;
      ok_q   <= 1'b0;
      open_q <= 1'b0;
    end else if (smp_i) begin
      seen_q <= 1'b1;
      prev_q <= pass;
      ok_q   <= ok_q || edge_hit || win_start;
      open_q <= win_start || win_grow;
    end
  end

  // First and last tap: reset so that the status reads 0 before any sweep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q  <= '0;
    end else if (clr_i) begin
      first_q <= '0;
      last_q  <= '0;
    end else if (smp_i && (edge_hit || win_start)) begin
      first_q <= tap_i;
      last_q  <= tap_i;
    end else if (smp_i && win_grow) begin
      last_q <= tap_i;
    end
  end

  logic [TAP_W:0] win_sum;
  logic [TAP_W-1:0] win_centre;
  logic unused_sum;

  // Centre (first + last) >> 1: the sum's bit 0 is dropped.
  assign win_sum = {1'b0, first_q} + {1'b0, last_q};
  assign {win_centre, unused_sum} = win_sum;
  assign ok_o    = ok_q;
  assign res_o   = win_i ? win_centre : first_q;
  assign first_o = first_q;
  assign last_o  = last_q;

`ifndef SYNTHESIS
  a_clr_smp_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(clr_i && smp_i))
  else $error("elb_init_train_lane: clear and sample in one cycle");
  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) ok_q |-> (last_q >= first_q))
  else $error("elb_init_train_lane: window ends before it starts");
  a_open_ok :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> ok_q)
  else $error("elb_init_train_lane: window open without a result");
`endif

endmodule : elb_init_train_lane
