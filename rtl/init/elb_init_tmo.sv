// elb_init_tmo: timeout counter of the init unit's timed waits (doc/units/init.rst, "Errors and
//   timeouts").
// Function: reload_i loads value_i and arms the counter (value_i = 0 disarms it); the counter
//   then counts down to zero, where expired_o is high until the next reload. A change of value_i
//   acts from the next reload on, so it never cuts a running wait short.
// Latency: expired_o registered: value_i cycles after the reload cycle.
// Handshakes: none.
module elb_init_tmo #(
    parameter int unsigned W = 24
) (
    // Clock and reset
    input  logic         clk,
    input  logic         rst_n,
    // Reload with the programmed timeout (core cycles, 0 = off)
    input  logic         reload_i,
    input  logic [W-1:0] value_i,
    // Timeout reached
    output logic         expired_o
);

  if (W < 2) begin : g_chk_w
    $error("elb_init_tmo: W must be at least 2");
  end

  logic [W-1:0] cnt_q;
  logic on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
      on_q  <= 1'b0;
    end else if (reload_i) begin
      cnt_q <= value_i;
      on_q  <= (value_i != '0);
    end else if (cnt_q != '0) begin
      cnt_q <= cnt_q - 1'b1;
    end
  end

  assign expired_o = on_q && (cnt_q == '0);

`ifndef SYNTHESIS
  a_off_after_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (reload_i && (value_i == '0)) |=> !expired_o)
  else $error("elb_init_tmo: timeout expired after a reload with 0");
`endif

endmodule : elb_init_tmo
