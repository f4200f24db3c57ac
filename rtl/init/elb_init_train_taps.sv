// elb_init_train_taps: delay-tap outputs and result registers of the training sequencer
//   (doc/units/init.rst, "Training interface" and "Training sequencer", results).
// Function: per rank and lane the three tap outputs to the PHY: on the rank being swept
//   (sweep_rank_i) the sweep's tap while its step runs (the *_sweep_i flags), else the tap in
//   use, csr.train.tap[r][l]; a step that passes (wr_now_i, one-hot per step, on the rank
//   rank_i) drives its results at once and holds them until the register block shows them, so
//   a tap goes from the sweep to the trained value with no intermediate value. The write-back
//   to TRAIN_TAP (tap_wr_o, tap_rank_o, tap_o) is registered one cycle after wr_now_i. The eye
//   edges of each rank's last completed eye sweep (eye_ld_i on rank_i) are latched for
//   TRAIN_EYE and cleared by clr_i.
// Latency: tap outputs registered (inputs describe the next cycle); write-back 1 cycle.
// Handshakes: none.
module elb_init_train_taps
  import elb_pkg::*;
#(
    parameter  int unsigned NR    = 2,
    parameter  int unsigned NL    = 9,
    localparam int unsigned TAP_W = elb_pkg::ELB_TAP_W,
    localparam int unsigned NS    = elb_pkg::ELB_TRAIN_STEPS
) (
    // Clock and reset
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    // Taps in use (TRAIN_TAP, indexed [r][l])
    input  elb_train_tap_t [ELB_MAX_RANKS-1:0][ELB_MAX_LANES-1:0]            reg_tap_i,
    // Sweep in the next cycle: rank, step flags, tap value
    input  logic           [           NR-1:0]                               sweep_rank_i,
    input  logic                                                             wl_sweep_i,
    input  logic                                                             gate_sweep_i,
    input  logic                                                             eye_sweep_i,
    input  logic           [        TAP_W-1:0]                               tap_i,
    // Step end on rank rank_i: passing step, lane results, eye edges
    input  logic           [           NR-1:0]                               rank_i,
    input  logic           [           NS-1:0]                               wr_now_i,
    input  logic           [           NL-1:0][        TAP_W-1:0]            res_i,
    input  logic                                                             eye_ld_i,
    input  logic           [           NL-1:0][        TAP_W-1:0]            first_i,
    input  logic           [           NL-1:0][        TAP_W-1:0]            last_i,
    input  logic                                                             clr_i,
    // PHY delay taps per rank and lane
    output logic           [           NR-1:0][           NL-1:0][TAP_W-1:0] phy_wrlvl_delay_o,
    output logic           [           NR-1:0][           NL-1:0][TAP_W-1:0] phy_rdgate_delay_o,
    output logic           [           NR-1:0][           NL-1:0][TAP_W-1:0] phy_rdeye_delay_o,
    // Write-back into TRAIN_TAP and the latched eye edges
    output logic           [           NS-1:0]                               tap_wr_o,
    output logic           [           NR-1:0]                               tap_rank_o,
    output logic           [           NL-1:0][        TAP_W-1:0]            tap_o,
    output logic           [           NR-1:0][           NL-1:0][TAP_W-1:0] eye_first_o,
    output logic           [           NR-1:0][           NL-1:0][TAP_W-1:0] eye_last_o
);

  if (NR > ELB_MAX_RANKS || NL > ELB_MAX_LANES) begin : g_chk_dims
    $error("elb_init_train_taps: ranks or lanes above the register bounds");
  end

  // ------------------------------------------------------------------------------------------
  // Write-back registers
  // ------------------------------------------------------------------------------------------
  logic [NS-1:0] tap_wr_q;
  logic [NR-1:0] tap_rank_q;
  logic [NL-1:0][TAP_W-1:0] tap_val_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_wr_q   <= '0;
      tap_rank_q <= '0;
    end else begin
      tap_wr_q <= wr_now_i;
      if (wr_now_i != '0) tap_rank_q <= rank_i;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_now_i != '0) tap_val_q <= res_i;
  end

  assign tap_wr_o   = tap_wr_q;
  assign tap_rank_o = tap_rank_q;
  assign tap_o      = tap_val_q;

  // ------------------------------------------------------------------------------------------
  // Tap outputs
  // ------------------------------------------------------------------------------------------
  // Priority: the sweep, the result passing now, the result written back last cycle, the
  // register value (which holds the result from the cycle after the write-back on).
  function automatic logic [TAP_W-1:0] tap_out(
      input logic sweep, input logic [TAP_W-1:0] t, input logic now_i, input logic [TAP_W-1:0] res,
      input logic wr_q, input logic [TAP_W-1:0] res_q, input logic [TAP_W-1:0] reg_val);
    if (sweep) return t;
    if (now_i) return res;
    if (wr_q) return res_q;
    return reg_val;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wrlvl_delay_o  <= '0;
      phy_rdgate_delay_o <= '0;
      phy_rdeye_delay_o  <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned l = 0; l < NL; l++) begin
          phy_wrlvl_delay_o[r][l] <= tap_out(
              wl_sweep_i && sweep_rank_i[r],
              tap_i,
              wr_now_i[ELB_TRAIN_WRLVL] && rank_i[r],
              res_i[l],
              tap_wr_q[ELB_TRAIN_WRLVL] && tap_rank_q[r],
              tap_val_q[l],
              reg_tap_i[r][l].wrlvl
          );
          phy_rdgate_delay_o[r][l] <= tap_out(
              gate_sweep_i && sweep_rank_i[r],
              tap_i,
              wr_now_i[ELB_TRAIN_RDGATE] && rank_i[r],
              res_i[l],
              tap_wr_q[ELB_TRAIN_RDGATE] && tap_rank_q[r],
              tap_val_q[l],
              reg_tap_i[r][l].rdgate
          );
          phy_rdeye_delay_o[r][l] <= tap_out(
              eye_sweep_i && sweep_rank_i[r],
              tap_i,
              wr_now_i[ELB_TRAIN_RDEYE] && rank_i[r],
              res_i[l],
              tap_wr_q[ELB_TRAIN_RDEYE] && tap_rank_q[r],
              tap_val_q[l],
              reg_tap_i[r][l].rdeye
          );
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Eye edges per rank (TRAIN_EYE)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_first_o <= '0;
      eye_last_o  <= '0;
    end else if (clr_i) begin
      eye_first_o <= '0;
      eye_last_o  <= '0;
    end else if (eye_ld_i) begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (rank_i[r]) begin
          eye_first_o[r] <= first_i;
          eye_last_o[r]  <= last_i;
        end
      end
    end
  end

  // Every register field is read; the lanes and ranks beyond the configuration are not.
  logic unused_taps;
  assign unused_taps = ^reg_tap_i;

`ifndef SYNTHESIS
  a_sweep_rank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wl_sweep_i || gate_sweep_i || eye_sweep_i) |-> $onehot(
      sweep_rank_i
  ))
  else $error("elb_init_train_taps: sweep on no rank or several ranks");
  a_one_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wl_sweep_i, gate_sweep_i, eye_sweep_i}
  ))
  else $error("elb_init_train_taps: two sweeps at once");
  a_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_now_i))
  else $error("elb_init_train_taps: results of two steps at once");
  a_wr_rank :
  assert property (@(posedge clk) disable iff (!rst_n) ((wr_now_i != '0) || eye_ld_i) |-> $onehot(
      rank_i
  ))
  else $error("elb_init_train_taps: results for no rank or several ranks");
`endif

endmodule : elb_init_train_taps
