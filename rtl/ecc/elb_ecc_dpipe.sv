// elb_ecc_dpipe: two-stage ECC decode of one granule (doc/units/ecc.rst, "Read path (decode)").
// Function: stage 1 registers per beat the syndrome (elb_ecc_enc of the received data with the
//   fold of the read's DRAM address and the beat index, XOR the received check bits), the data
//   bits, the destination and address of the burst and the sampled ECC enable. Stage 2 corrects
//   single errors (elb_ecc_cor), classifies the granule (clean, CE, UE; error class CE, UE,
//   address mismatch, poison) and registers the fill for the return buffers, the fault pulses
//   and the log record. With the enable 0 the data passes uncorrected with no class, fault or
//   log. A self-test burst (bist_valid_i) runs through both stages and leaves only the bist_*
//   result (class before the enable), no valid, fault or log.
// Latency: valid_i -> valid_o, flt_ce_o, flt_ue_o, log_o ELB_DEC_LAT = 2 cycles; s1_* one cycle
//   after valid_i. One burst per cycle.
// Handshakes: none (fixed-latency pipeline without backpressure).
module elb_ecc_dpipe #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type rd_raw_t = logic,
    parameter type rd_fill_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG)
) (
    // Clock and reset
    input  logic                                  clk,
    input  logic                                  rst_n,
    // ECC enable (INIT_CFG.ECC_EN), sampled with the burst into stage 1
    input  logic                                  ecc_en_i,
    // Raw burst: a read (valid_i) or a self-test burst (bist_valid_i), never both
    input  logic                                  valid_i,
    input  logic                                  bist_valid_i,
    input  rd_raw_t                               raw_i,
    // Stage 1: a read's burst and its address (write-back in-flight check)
    output logic                                  s1_valid_o,
    output dram_addr_t                            s1_addr_o,
    // Stage 2: the decoded granule, its address, faults and the log record
    output logic                                  valid_o,
    output rd_fill_t                              fill_o,
    output dram_addr_t                            addr_o,
    output logic                                  flt_ce_o,
    output logic                                  flt_ue_o,
    output elb_pkg::elb_ecc_log_t                 log_o,
    // Stage 2: the self-test's result (class before the ECC enable, corrected data)
    output logic                                  bist_ce_o,
    output logic                                  bist_ue_o,
    output logic                  [GRAN_BITS-1:0] bist_data_o
);

  localparam int unsigned CHK_W = elb_ecc_pkg::ELB_ECC_CHK_W;
  localparam int unsigned NBEAT = elb_pkg::ELB_BURST_LEN;
  localparam int unsigned DATA_W = CFG.dq_data_w;
  localparam int unsigned BEAT_W = elb_pkg::beat_w(CFG);
  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned LOG_ADDR_W = $bits(log_o.addr);

  localparam elb_ecc_pkg::elb_ecc_frows_t FROWS = elb_ecc_pkg::fold_rows();

  typedef logic [CHK_W-1:0] chk_t;

  if (elb_pkg::ELB_DEC_LAT != 2) begin : g_chk_lat
    $error("elb_ecc_dpipe: the pipeline is built for ELB_DEC_LAT = 2");
  end
  if ($bits(dram_addr_t) > LOG_ADDR_W) begin : g_chk_log_addr
    $error("elb_ecc_dpipe: DRAM address wider than the log address field");
  end
  if ($bits(raw_i.addr) != $bits(dram_addr_t)) begin : g_chk_addr_t
    $error("elb_ecc_dpipe: rd_raw_t address width differs from dram_addr_t");
  end

  // Fold contribution of the beat index alone, per beat (constant).
  function automatic chk_t beat_fold(int unsigned b);
    return elb_ecc_pkg::fold_check(FROWS, elb_ecc_pkg::elb_ecc_fold_t'(b));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 1: syndromes
  // ------------------------------------------------------------------------------------------
  chk_t addr_fold;
  chk_t [NBEAT-1:0] recomputed;
  chk_t [NBEAT-1:0] syn_d;
  logic [GRAN_BITS-1:0] data_d;

  // The address part of the fold is common to all beats of the granule.
  assign addr_fold = elb_ecc_pkg::fold_check(
      FROWS, elb_ecc_pkg::elb_ecc_fold_t'({raw_i.addr, 3'b000})
  );

  for (genvar b = 0; b < NBEAT; b++) begin : g_syn
    assign data_d[b*DATA_W+:DATA_W] = raw_i.data[b*BEAT_W+:DATA_W];

    elb_ecc_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i  (data_d[b*DATA_W+:DATA_W]),
        .fold_i  (addr_fold ^ beat_fold(b)),
        .poison_i(1'b0),
        .check_o (recomputed[b])
    );

    assign syn_d[b] = recomputed[b] ^ raw_i.data[b*BEAT_W+DATA_W+:CHK_W];
  end

  logic s1_valid_q;
  logic s1_bist_q;
  logic s1_en_q;
  chk_t [NBEAT-1:0] s1_syn_q;
  logic [GRAN_BITS-1:0] s1_data_q;
  elb_pkg::elb_src_e s1_src_q;
  logic [PORT_W-1:0] s1_port_q;
  logic [BUF_W-1:0] s1_buf_q;
  dram_addr_t s1_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_bist_q  <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s1_bist_q  <= bist_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i || bist_valid_i) begin
      s1_syn_q  <= syn_d;
      s1_data_q <= data_d;
      s1_src_q  <= raw_i.src;
      s1_port_q <= raw_i.port;
      s1_buf_q  <= raw_i.buf_idx;
      s1_addr_q <= raw_i.addr;
      s1_en_q   <= ecc_en_i;
    end
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_addr_o  = s1_addr_q;

  // ------------------------------------------------------------------------------------------
  // Stage 2: correction and granule class
  // ------------------------------------------------------------------------------------------
  logic [GRAN_BITS-1:0] corr_data;
  logic [NBEAT-1:0] beat_ce;
  logic [NBEAT-1:0] beat_ue;
  logic [NBEAT-1:0] beat_err;
  logic any_ue;
  logic any_ce;
  logic gran_ce;
  logic gran_ue;

  for (genvar b = 0; b < NBEAT; b++) begin : g_cor
    elb_ecc_cor #(
        .DATA_W(DATA_W)
    ) u_cor (
        .data_i    (s1_data_q[b*DATA_W+:DATA_W]),
        .syndrome_i(s1_syn_q[b]),
        .data_o    (corr_data[b*DATA_W+:DATA_W]),
        .ce_o      (beat_ce[b]),
        .ue_o      (beat_ue[b])
    );

    assign beat_err[b] = |s1_syn_q[b];
  end

  // Any UE beat makes the granule UE; CE only without a UE beat.
  assign any_ue  = |beat_ue;
  assign any_ce  = |beat_ce;
  assign gran_ue = s1_en_q && any_ue;
  assign gran_ce = s1_en_q && any_ce && !any_ue;

  // ------------------------------------------------------------------------------------------
  // Stage 2: error class and log syndrome
  // ------------------------------------------------------------------------------------------
  // Poison when every beat carries the poison pattern; address mismatch when every beat's
  // syndrome is a nonzero element of the fold space (an address or beat-index difference).
  logic [NBEAT-1:0] beat_poison;
  logic [NBEAT-1:0] beat_fold_sp;
  elb_pkg::elb_ecc_cls_e cls;
  chk_t first_syn;

  for (genvar b = 0; b < NBEAT; b++) begin : g_cls
    assign beat_poison[b]  = (s1_syn_q[b] == elb_ecc_pkg::ELB_ECC_POISON);
    assign beat_fold_sp[b] = beat_err[b] && elb_ecc_pkg::in_fold_space(s1_syn_q[b]);
  end

  always_comb begin
    if (!gran_ue) begin
      cls = elb_pkg::ELB_ECC_CLS_CE;
    end else if (&beat_poison) begin
      cls = elb_pkg::ELB_ECC_CLS_POISON;
    end else if (&beat_fold_sp) begin
      cls = elb_pkg::ELB_ECC_CLS_ADDR;
    end else begin
      cls = elb_pkg::ELB_ECC_CLS_UE;
    end
  end

  // Syndrome of the lowest-numbered beat in error (searched from the top so the lowest wins).
  always_comb begin
    first_syn = '0;
    for (int b = NBEAT - 1; b >= 0; b--) begin
      if (beat_err[b]) begin
        first_syn = s1_syn_q[b];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2 registers
  // ------------------------------------------------------------------------------------------
  rd_fill_t fill_d;
  elb_pkg::elb_ecc_log_t log_d;

  always_comb begin
    fill_d = '0;
    fill_d.src = s1_src_q;
    fill_d.port = s1_port_q;
    fill_d.buf_idx = s1_buf_q;
    fill_d.ce = gran_ce;
    fill_d.ue = gran_ue;
    fill_d.data = s1_en_q ? corr_data : s1_data_q;
  end

  always_comb begin
    log_d = '0;
    if (s1_valid_q && (gran_ce || gran_ue)) begin
      log_d.valid = 1'b1;
      log_d.ue = gran_ue;
      log_d.cls = cls;
      log_d.addr = LOG_ADDR_W'(s1_addr_q);
      log_d.beat = beat_err;
      log_d.syndrome = first_syn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
      flt_ce_o <= 1'b0;
      flt_ue_o <= 1'b0;
      log_o <= '0;
    end else begin
      valid_o <= s1_valid_q;
      flt_ce_o <= s1_valid_q && gran_ce;
      flt_ue_o <= s1_valid_q && gran_ue;
      log_o <= log_d;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      fill_o <= fill_d;
      addr_o <= s1_addr_q;
    end
  end

  // Self-test result: the decoder's class before the ECC enable, and the corrected data.
  always_ff @(posedge clk) begin
    if (s1_bist_q) begin
      bist_ce_o   <= any_ce && !any_ue;
      bist_ue_o   <= any_ue;
      bist_data_o <= corr_data;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [GRAN_BITS-1:0] flip;

  assign flip = corr_data ^ s1_data_q;

  a_in_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_i && bist_valid_i))
  else $error("elb_ecc_dpipe: read and self-test burst in one cycle");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |=> ##1 valid_o)
  else $error("elb_ecc_dpipe: valid_o missing two cycles after valid_i");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_i |=> ##1 !valid_o)
  else $error("elb_ecc_dpipe: valid_o without valid_i two cycles before");

  a_ce_ue_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) valid_o |-> !(fill_o.ce && fill_o.ue))
  else $error("elb_ecc_dpipe: granule both CE and UE");

  a_flt_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_ce_o || flt_ue_o) |-> valid_o)
  else $error("elb_ecc_dpipe: fault pulse without a decoded granule");

  a_flt_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(flt_ce_o && flt_ue_o))
  else $error("elb_ecc_dpipe: CE and UE pulse together");

  a_flt_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_o |-> ((flt_ce_o == fill_o.ce) && (flt_ue_o == fill_o.ue)))
  else $error("elb_ecc_dpipe: fault pulses differ from the granule class");

  a_log_with_flt :
  assert property (@(posedge clk) disable iff (!rst_n) log_o.valid == (flt_ce_o || flt_ue_o))
  else $error("elb_ecc_dpipe: log record not exactly with a fault pulse");

  a_log_cls :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_o.valid |-> (log_o.ue == (log_o.cls != elb_pkg::ELB_ECC_CLS_CE)))
  else $error("elb_ecc_dpipe: log class disagrees with the UE flag");

  a_no_fault_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_i && !ecc_en_i) |=> ##1 !(flt_ce_o || flt_ue_o))
  else $error("elb_ecc_dpipe: fault reported with ECC disabled");

  for (genvar b = 0; b < NBEAT; b++) begin : g_chk_beat
    logic [DATA_W-1:0] beat_flip;

    assign beat_flip = flip[b*DATA_W+:DATA_W];

    a_beat_class :
    assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> !(beat_ce[b] && beat_ue[b]))
    else $error("elb_ecc_dpipe: beat %0d both CE and UE", b);

    a_beat_one_flip :
    assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> $onehot0(beat_flip))
    else $error("elb_ecc_dpipe: beat %0d corrected in more than one bit", b);

    a_beat_flip_only_ce :
    assert property (@(posedge clk) disable iff (!rst_n)
      (s1_valid_q && !beat_ce[b]) |-> (beat_flip == '0))
    else $error("elb_ecc_dpipe: beat %0d changed without a CE", b);
  end
`endif

endmodule : elb_ecc_dpipe
