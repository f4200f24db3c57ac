// elb_safety_alert: ALERT_n pulse measurement and classification of the safety monitor.
// Function: measures every low pulse of dfi_alert_n in nCK (DFI phases) and classifies it by its
//   width w: w < GLITCH_MIN a glitch (counted, ignored), up to CRC_MAX a write CRC error (source
//   bits of fault class WRITE_CRC at its end), longer a CA parity error (decided when the low
//   count first exceeds CRC_MAX). alert_o, the qualified alert level for the replay sequencer,
//   is high on the cycles whose input phases hold low phases of a pulse that has lasted
//   GLITCH_MIN nCK; with GLITCH_MIN <= 1 it equals "a phase of the input register is low".
// Latency: dfi_alert_n in t -> input register t + 1 -> alert_o, alert_raw_o, par_evt_o in t + 1
//   (combinational from flops) -> crc_evt_o and the counts in t + 2 (registered).
// Handshakes: none. Per cycle at most one pulse continues from the previous cycle, one lies
//   between two high phases of the cycle (R <= 4) and one starts at its end.
module elb_safety_alert #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    localparam int unsigned NPH = CFG.dfi_ratio
) (
    // Clock and reset
    input  logic                        clk,
    input  logic                        rst_n,
    // Register outputs (csr.safety.glitch_min, alert_crc_max) and the counter clear
    input  elb_pkg::elb_csr_t           csr_i,
    input  logic                        cnt_clr_i,
    // DFI ALERT_n, per phase (low active)
    input  logic              [NPH-1:0] dfi_alert_n_i,
    // To the sequencer: qualified alert level, raw low, a pulse decided CA parity
    output logic                        alert_o,
    output logic                        alert_raw_o,
    output logic                        par_evt_o,
    // WRITE_CRC source bits (registered): write-CRC pulses ended
    output logic              [    1:0] crc_evt_o,
    // Counts and the last pulse (ALERT_CNT, ALERT_STATUS)
    output logic              [   15:0] crc_cnt_o,
    output logic              [   15:0] par_cnt_o,
    output logic              [   15:0] glitch_cnt_o,
    output logic              [    7:0] last_width_o,
    output logic              [    1:0] last_class_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and encodings
  // ------------------------------------------------------------------------------------------
  localparam int unsigned W_W = 8;  // pulse width in nCK, saturating
  localparam int unsigned PH_W = $clog2(NPH + 1);

  typedef logic [W_W-1:0] width_t;

  typedef enum logic [1:0] {
    CLS_NONE   = 2'd0,
    CLS_GLITCH = 2'd1,
    CLS_CRC    = 2'd2,
    CLS_PARITY = 2'd3
  } cls_e;

  function automatic width_t sat_add(input width_t a, input logic [PH_W:0] b);
    logic [W_W:0] s;
    s = {1'b0, a} + (W_W + 1)'(b);
    return s[W_W] ? '1 : s[W_W-1:0];
  endfunction

  function automatic logic [15:0] cnt_add(input logic [15:0] c, input logic [1:0] n);
    logic [16:0] s;
    s = {1'b0, c} + 17'(n);
    return s[16] ? '1 : s[15:0];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if ((NPH < 2) || (NPH > 4)) begin : g_chk_ratio
    $error("elb_safety_alert: at most one pulse between two high phases needs a ratio of 2 to 4");
  end

  // ------------------------------------------------------------------------------------------
  // Input register and the pulses of one cycle
  // ------------------------------------------------------------------------------------------
  logic [NPH-1:0] low_q;  // phase low in the input register
  width_t run_q;  // low phases of the pulse running at the end of the previous cycle
  logic par_dec_q;  // that pulse is already decided CA parity

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else begin
      low_q <= ~dfi_alert_n_i;
    end
  end

  logic all_low;
  logic [PH_W-1:0] lead;  // low phases before the first high phase
  logic [PH_W-1:0] trail;  // low phases after the last high phase
  logic [PH_W-1:0] inner;  // low phases between the first and the last high phase
  width_t end_w;  // width of the running pulse when it ends in this cycle
  logic end_evt;
  logic inner_evt;
  width_t run_d;
  width_t gmin;
  width_t cmax;

  assign gmin = width_t'(csr_i.safety.glitch_min);
  assign cmax = csr_i.safety.crc_max;
  assign all_low = &low_q;

  always_comb begin
    logic seen_high;
    lead = '0;
    trail = '0;
    inner = '0;
    seen_high = 1'b0;
    for (int unsigned ph = 0; ph < NPH; ph++) begin
      if (!low_q[ph]) begin
        // A high phase: the lows counted since the previous high phase lie between two highs.
        inner = inner + trail;
        trail = '0;
        seen_high = 1'b1;
      end else if (!seen_high) begin
        lead = lead + 1'b1;
      end else begin
        trail = trail + 1'b1;
      end
    end
  end

  assign end_w = sat_add(run_q, (PH_W + 1)'(lead));
  assign end_evt = !all_low && (end_w != '0);
  assign inner_evt = (inner != '0);
  assign run_d = all_low ? sat_add(run_q, (PH_W + 1)'(NPH)) : width_t'(trail);

  function automatic cls_e classify(input width_t w, input width_t g, input width_t c);
    if (w < g) return CLS_GLITCH;
    if (w <= c) return CLS_CRC;
    return CLS_PARITY;
  endfunction

  cls_e end_cls;
  cls_e inner_cls;

  assign end_cls   = classify(end_w, gmin, cmax);
  assign inner_cls = classify(width_t'(inner), gmin, cmax);

  // ------------------------------------------------------------------------------------------
  // Qualified alert level and the CA parity decision
  // ------------------------------------------------------------------------------------------
  logic par_run;  // the running pulse passes CRC_MAX in this cycle
  logic par_end;  // a pulse ends above CRC_MAX not decided before
  logic par_inner;
  logic par_new;  // a pulse starting at the end of this cycle is already above CRC_MAX
  logic par_dec_d;

  logic lead_qual;  // the leading low phases belong to a pulse that has lasted GLITCH_MIN
  logic trail_qual;  // the trailing low phases start a pulse that has lasted GLITCH_MIN

  // With all phases low, lead counts every phase and end_w is the running pulse's new count.
  assign lead_qual = ((lead != '0) || all_low) && (end_w >= gmin);
  assign trail_qual = (trail != '0) && !all_low && (width_t'(trail) >= gmin);
  assign alert_o = lead_qual || trail_qual || (inner_evt && (width_t'(inner) >= gmin));
  assign alert_raw_o = |low_q;

  assign par_run = all_low && !par_dec_q && (run_d > cmax);
  assign par_end = end_evt && (end_cls == CLS_PARITY) && !par_dec_q;
  assign par_inner = inner_evt && (inner_cls == CLS_PARITY);
  assign par_new = !all_low && (trail != '0) && (width_t'(trail) > cmax);
  assign par_dec_d = all_low ? (par_dec_q || par_run) : par_new;
  assign par_evt_o = par_run || par_end || par_inner || par_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      par_dec_q <= 1'b0;
    end else begin
      run_q <= run_d;
      par_dec_q <= par_dec_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write-CRC source bits, counts and the last pulse
  // ------------------------------------------------------------------------------------------
  logic [1:0] crc_now;
  logic [1:0] glitch_now;
  logic [1:0] par_now;

  assign crc_now = {inner_evt && (inner_cls == CLS_CRC), end_evt && (end_cls == CLS_CRC)};
  assign glitch_now = {inner_evt && (inner_cls == CLS_GLITCH), end_evt && (end_cls == CLS_GLITCH)};
  assign par_now = 2'(par_run || par_end) + 2'(par_inner) + 2'(par_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_evt_o <= '0;
      crc_cnt_o <= '0;
      par_cnt_o <= '0;
      glitch_cnt_o <= '0;
      last_width_o <= '0;
      last_class_o <= CLS_NONE;
    end else begin
      crc_evt_o <= crc_now;
      if (cnt_clr_i) begin
        crc_cnt_o <= '0;
        par_cnt_o <= '0;
        glitch_cnt_o <= '0;
      end else begin
        crc_cnt_o <= cnt_add(crc_cnt_o, 2'(crc_now[0]) + 2'(crc_now[1]));
        par_cnt_o <= cnt_add(par_cnt_o, par_now);
        glitch_cnt_o <= cnt_add(glitch_cnt_o, 2'(glitch_now[0]) + 2'(glitch_now[1]));
      end
      // The pulse between two highs ends after the running one: it is the last.
      if (inner_evt) begin
        last_width_o <= width_t'(inner);
        last_class_o <= inner_cls;
      end else if (end_evt) begin
        last_width_o <= end_w;
        last_class_o <= end_cls;
      end
    end
  end

  // Register fields other than the two classification limits.
  logic unused_csr;
  assign unused_csr = ^csr_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A write-CRC source bit only for a pulse that ended in the cycle before.
  a_crc_needs_end :
  assert property (@(posedge clk) disable iff (!rst_n) (crc_evt_o != '0) |-> $past(
      end_evt || inner_evt
  ))
  else $error("elb_safety_alert: WRITE_CRC source without a pulse end");
  // A pulse shorter than GLITCH_MIN never raised the qualified alert while it was low.
  logic qual_seen_q;  // the running pulse has raised alert_o

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_seen_q <= 1'b0;
    end else begin
      qual_seen_q <= all_low ? (qual_seen_q || lead_qual) : trail_qual;
    end
  end

  a_glitch_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (end_evt && (end_cls == CLS_GLITCH)) |-> !(qual_seen_q || lead_qual))
  else $error("elb_safety_alert: qualified alert for a glitch");
  a_alert_low :
  assert property (@(posedge clk) disable iff (!rst_n) alert_o |-> alert_raw_o)
  else $error("elb_safety_alert: qualified alert without a low phase");
  // Each ended pulse has exactly one class.
  a_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) end_evt |-> $onehot(
      {end_cls == CLS_GLITCH, end_cls == CLS_CRC, end_cls == CLS_PARITY}
  ))
  else $error("elb_safety_alert: pulse without exactly one class");
  // The running count never wraps.
  a_run_sat :
  assert property (@(posedge clk) disable iff (!rst_n) all_low && (run_q == '1) |=> (run_q == '1))
  else $error("elb_safety_alert: pulse count wrapped");
`endif

endmodule : elb_safety_alert
