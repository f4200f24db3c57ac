// elb_safety_wdog: DFI handshake watchdogs of the safety monitor, at the DFI pins: the one
//   detector of every timed DFI handshake condition.
// Function: per watchdog a counter runs while its condition holds on the (registered) pins:
//   INIT dfi_init_start high and dfi_init_complete low; CTRLUPD the controller-update handshake
//   open (request or acknowledge high), firing only with the acknowledge high; PHYUPD
//   dfi_phyupd_req high and ack low; LP dfi_lp_ack high with both low-power requests low; RDDATA
//   read words expected (rddata_en words minus rddata_valid words above zero) and no
//   dfi_rddata_valid; PHYUPD_HOLD dfi_phyupd_req and ack both high, bound by the request's type.
//   rd_flush_i (lost reads flushed) clears the expected words. When the condition has held for
//   its bound (0 = off) the watchdog pulses once (flt_o) and sets its status bit (W1C by clr_i);
//   it fires again only after its condition has ended.
// Latency: pins in cycle t are registered; flt_o in cycle t0 + bound, t0 the first cycle of the
//   condition on the pins (for CTRLUPD of the open handshake, with the acknowledge high in
//   t0 + bound - 1).
// Handshakes: none.
module elb_safety_wdog #(
    parameter int unsigned NPH = 4  // DFI phases
) (
    // Clock and reset
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Bounds in core cycles (0 = off): DFI_TMO_INIT, CTRLUPD_TIME.MAX, PHYUPD_RESP,
    // PWR_LP.WAKE_MAX, DFI_TMO_RD, PHYUPD_MAX per type; status clear (W1C)
    input  logic [                             23:0]       tmo_init_i,
    input  logic [                             15:0]       ctrlupd_max_i,
    input  logic [                             15:0]       phyupd_resp_i,
    input  logic [                              7:0]       lp_wake_max_i,
    input  logic [                              7:0]       tmo_rd_i,
    input  logic [elb_pkg::ELB_NUM_PHYUPD_TYPES-1:0][15:0] phyupd_max_i,
    input  logic [        elb_pkg::ELB_WDOG_NUM-1:0]       clr_i,
    // The DFI read path is flushed (lost reads): no read word is expected any more
    input  logic                                           rd_flush_i,
    // DFI pins
    input  logic                                           dfi_init_start_i,
    input  logic                                           dfi_init_complete_i,
    input  logic                                           dfi_ctrlupd_req_i,
    input  logic                                           dfi_ctrlupd_ack_i,
    input  logic                                           dfi_phyupd_req_i,
    input  logic [                              1:0]       dfi_phyupd_type_i,
    input  logic                                           dfi_phyupd_ack_i,
    input  logic                                           dfi_lp_ctrl_req_i,
    input  logic                                           dfi_lp_data_req_i,
    input  logic                                           dfi_lp_ack_i,
    input  logic [                          NPH-1:0]       dfi_rddata_en_i,
    input  logic [                          NPH-1:0]       dfi_rddata_valid_i,
    // Timeouts (one pulse per occurrence) and status
    output logic [        elb_pkg::ELB_WDOG_NUM-1:0]       flt_o,
    output logic [        elb_pkg::ELB_WDOG_NUM-1:0]       sts_o
);

  localparam int unsigned NW = elb_pkg::ELB_WDOG_NUM;
  localparam int unsigned TW = 24;  // counter width (the widest bound)
  localparam int unsigned OW = 8;  // outstanding read words (32 reads x 4 words)
  localparam int unsigned PW = $clog2(NPH + 1);

  typedef logic [TW-1:0] tmr_t;
  typedef logic [OW-1:0] out_t;
  typedef logic [PW-1:0] pcnt_t;

  // ------------------------------------------------------------------------------------------
  // Input register
  // ------------------------------------------------------------------------------------------
  logic init_start_q;
  logic init_complete_q;
  logic ctrlupd_req_q;
  logic ctrlupd_ack_q;
  logic phyupd_req_q;
  logic [1:0] phyupd_type_q;
  logic phyupd_ack_q;
  logic lp_req_q;
  logic lp_ack_q;
  logic [NPH-1:0] rden_q;
  logic [NPH-1:0] rdval_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
      init_complete_q <= 1'b0;
      ctrlupd_req_q <= 1'b0;
      ctrlupd_ack_q <= 1'b0;
      phyupd_req_q <= 1'b0;
      phyupd_type_q <= '0;
      phyupd_ack_q <= 1'b0;
      lp_req_q <= 1'b0;
      lp_ack_q <= 1'b0;
      rden_q <= '0;
      rdval_q <= '0;
    end else begin
      init_start_q <= dfi_init_start_i;
      init_complete_q <= dfi_init_complete_i;
      ctrlupd_req_q <= dfi_ctrlupd_req_i;
      ctrlupd_ack_q <= dfi_ctrlupd_ack_i;
      phyupd_req_q <= dfi_phyupd_req_i;
      phyupd_type_q <= dfi_phyupd_type_i;
      phyupd_ack_q <= dfi_phyupd_ack_i;
      lp_req_q <= dfi_lp_ctrl_req_i || dfi_lp_data_req_i;
      lp_ack_q <= dfi_lp_ack_i;
      rden_q <= dfi_rddata_en_i;
      rdval_q <= dfi_rddata_valid_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read words expected
  // ------------------------------------------------------------------------------------------
  out_t  out_q;
  pcnt_t n_en;
  pcnt_t n_val;

  always_comb begin
    n_en  = '0;
    n_val = '0;
    for (int unsigned p = 0; p < NPH; p++) begin
      n_en  = n_en + pcnt_t'(rden_q[p]);
      n_val = n_val + pcnt_t'(rdval_q[p]);
    end
  end

  // A word never returns before its rddata_en phase; the count saturates at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else if (rd_flush_i || ((out_q + out_t'(n_en)) < out_t'(n_val))) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + out_t'(n_en) - out_t'(n_val);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------
  logic [NW-1:0] cond;  // the counter runs
  logic [NW-1:0] arm;  // the watchdog may fire (CTRLUPD: only with the acknowledge high)
  tmr_t [NW-1:0] bound;
  tmr_t [NW-1:0] cnt_q;
  logic [NW-1:0] fired_q;
  logic [NW-1:0] sts_q;
  logic [NW-1:0] hit;

  always_comb begin
    cond[elb_pkg::ELB_WDOG_INIT] = init_start_q && !init_complete_q;
    cond[elb_pkg::ELB_WDOG_CTRLUPD] = ctrlupd_req_q || ctrlupd_ack_q;
    cond[elb_pkg::ELB_WDOG_PHYUPD] = phyupd_req_q && !phyupd_ack_q;
    cond[elb_pkg::ELB_WDOG_LP] = lp_ack_q && !lp_req_q;
    cond[elb_pkg::ELB_WDOG_RDDATA] = (out_q != '0) && (rdval_q == '0);
    cond[elb_pkg::ELB_WDOG_PHYUPD_HOLD] = phyupd_req_q && phyupd_ack_q;
    arm = '1;
    arm[elb_pkg::ELB_WDOG_CTRLUPD] = ctrlupd_ack_q;
    bound[elb_pkg::ELB_WDOG_INIT] = tmr_t'(tmo_init_i);
    bound[elb_pkg::ELB_WDOG_CTRLUPD] = tmr_t'(ctrlupd_max_i);
    bound[elb_pkg::ELB_WDOG_PHYUPD] = tmr_t'(phyupd_resp_i);
    bound[elb_pkg::ELB_WDOG_LP] = tmr_t'(lp_wake_max_i);
    bound[elb_pkg::ELB_WDOG_RDDATA] = tmr_t'(tmo_rd_i);
    bound[elb_pkg::ELB_WDOG_PHYUPD_HOLD] = tmr_t'(phyupd_max_i[phyupd_type_q]);
  end

  for (genvar w = 0; w < NW; w++) begin : g_wdog
    assign hit[w] = cond[w] && arm[w] && !fired_q[w] && (bound[w] != '0) &&
        (cnt_q[w] + 1'b1 >= bound[w]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[w]   <= '0;
        fired_q[w] <= 1'b0;
      end else if (!cond[w]) begin
        cnt_q[w]   <= '0;
        fired_q[w] <= 1'b0;
      end else begin
        if (cnt_q[w] != '1) cnt_q[w] <= cnt_q[w] + 1'b1;
        if (hit[w]) fired_q[w] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_q <= '0;
    end else begin
      sts_q <= (sts_q & ~clr_i) | hit;
    end
  end

  assign flt_o = hit;
  assign sts_o = sts_q;

`ifndef SYNTHESIS
  for (genvar w = 0; w < NW; w++) begin : g_sva
    a_one_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) hit[w] |=> !hit[w])
    else $error("elb_safety_wdog: watchdog %0d fired twice in a row", w);
  end
`endif

endmodule : elb_safety_wdog
