// elb_ecc: ECC datapath, SECDED per beat with address and beat folded in (doc/units/ecc.rst).
// Function: encode path: a write granule from the write data SRAM becomes 8 coded beats with
//   byte masks (strobe 0 masks a data byte; the check lane only when its whole beat is masked);
//   a poisoned slot or one read with a parity error gets the poison pattern in every beat.
//   Decode path: 8 beats per cycle are checked, single errors corrected, CE/UE per granule with
//   fault pulses and a log record. csr_i.init.ecc_en = 0 passes read data uncorrected with no
//   fault; encoding does not depend on it. The log record carries the error class (corrected,
//   uncorrectable, address mismatch, poison) decided from all beat syndromes. Error injection
//   (safety monitor): with inj_arm_i the next coded burst (with csr.safety.inj_addr_match: the
//   next whose granule address equals csr.safety.inj_addr) has the bits of
//   csr.safety.inj_data_mask / inj_check_mask inverted in beat csr.safety.inj_beat (inj_done_o
//   with it). Boot self-test: elb_ecc_bist drives both inputs while it runs (the normal inputs
//   are idle during initialization) and its bursts leave no output valid, fault or log record.
//   RMW merge (elb_ecc_rmw) through the data buffers' merge port. A read's result (fault,
//   log record, scrub result on rep_*) is reported when its read leaves the replay buffer.
// Latency: enc_valid_i -> enc_valid_o ELB_ENC_LAT = 1 cycle; dec_valid_i -> dec_valid_o
//   ELB_DEC_LAT = 2 cycles (elb_ecc_dpipe); the report 2 cycles after rd_leave_i (3 after the
//   read leaves the replay buffer; elb_ecc_rel), at the earliest 3 cycles after the fill.
// Handshakes: none; both paths are fixed-latency pipelines without backpressure.
module elb_ecc #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type wrd_t = logic,
    parameter type wrd_coded_t = logic,
    parameter type rd_raw_t = logic,
    parameter type rd_fill_t = logic,
    parameter type col_issue_t = logic,
    parameter type wd_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG),
    localparam int unsigned GRAN_BYTES = elb_pkg::gran_bytes(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG)
) (
    // Clock and reset
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Registers
    input  elb_pkg::elb_csr_t                      csr_i,
    // Encode: write data SRAM -> DFI write path
    input  logic                                   enc_valid_i,
    input  wrd_t                                   enc_i,
    output logic                                   enc_valid_o,
    output wrd_coded_t                             enc_o,
    // Decode: DFI read path -> return buffers
    input  logic                                   dec_valid_i,
    input  rd_raw_t                                dec_i,
    output logic                                   dec_valid_o,
    output rd_fill_t                               dec_o,
    // Reported results: faults, log record, scrub result (rep_o: src, ce, ue; data 0)
    output elb_pkg::elb_ecc_log_t                  ecc_log_o,
    output logic                                   flt_ce_o,
    output logic                                   flt_ue_o,
    output logic                                   rep_valid_o,
    output rd_fill_t                               rep_o,
    // Safety monitor: a read left the replay buffer, replay runs, sequence runs, stop; init start
    input  logic                                   rd_leave_i,
    input  logic                                   rp_drive_i,
    input  logic                                   rp_active_i,
    input  logic                                   safety_stop_i,
    input  logic                                   init_start_i,
    // Write-data error injection (safety monitor)
    input  logic                                   inj_arm_i,
    output logic                                   inj_done_o,
    // Boot self-test (init sequencer): start, result, fault pulse
    input  logic                                   bist_start_i,
    output logic                                   bist_done_o,
    output logic                                   bist_fail_o,
    output logic                  [           7:0] bist_step_o,
    output logic                                   flt_bist_o,
    // Read-modify-write merge: arming, lost read and its retry, slot read and write through the
    // data buffers, done
    input  logic                                   rmw_arm_valid_i,
    input  logic                  [    SLOT_W-1:0] rmw_arm_slot_i,
    input  logic                                   rmw_lost_valid_i,
    input  logic                  [    SLOT_W-1:0] rmw_lost_slot_i,
    output logic                                   rmw_retry_valid_o,
    output logic                  [    SLOT_W-1:0] rmw_retry_slot_o,
    output logic                                   mrd_valid_o,
    output logic                  [    SLOT_W-1:0] mrd_slot_o,
    input  logic                                   mrd_ready_i,
    input  logic                                   mrd_data_valid_i,
    input  logic                                   mrd_poison_i,
    input  logic                  [GRAN_BYTES-1:0] mrd_strb_i,
    input  logic                  [ GRAN_BITS-1:0] mrd_data_i,
    input  logic                                   mrd_perr_i,
    output logic                                   mwr_valid_o,
    output logic                  [    SLOT_W-1:0] mwr_slot_o,
    output logic                                   mwr_poison_o,
    output logic                  [GRAN_BYTES-1:0] mwr_strb_o,
    output logic                  [ GRAN_BITS-1:0] mwr_data_o,
    output logic                                   rmw_done_valid_o,
    output logic                  [    SLOT_W-1:0] rmw_done_slot_o,
    output logic                                   rmw_done_ue_o,
    // Write-back of corrected data: DFI read path events, slot and data write, offer
    input  col_issue_t                             col_issue_i,
    input  logic                                   rd_pop_i,
    input  logic                                   rd_flush_i,
    output logic                                   wb_slot_req_o,
    input  logic                                   wb_slot_gnt_i,
    input  logic                  [    SLOT_W-1:0] wb_slot_idx_i,
    output logic                                   wb_wd_valid_o,
    output wd_t                                    wb_wd_o,
    input  logic                                   wb_wd_ready_i,
    output logic                                   wb_valid_o,
    output dram_addr_t                             wb_addr_o,
    output logic                  [    PORT_W-1:0] wb_port_o,
    output logic                  [    SLOT_W-1:0] wb_slot_o,
    output logic                                   wb_stale_o,
    input  logic                                   wb_ready_i,
    output logic                                   wb_lost_o,
    output logic                                   wb_pend_o
);

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CHK_W = elb_ecc_pkg::ELB_ECC_CHK_W;
  localparam int unsigned NBEAT = elb_pkg::ELB_BURST_LEN;
  localparam int unsigned DATA_W = CFG.dq_data_w;
  localparam int unsigned BEAT_W = elb_pkg::beat_w(CFG);
  localparam int unsigned LANES = elb_pkg::num_lanes(CFG);
  localparam int unsigned DLANES = DATA_W / 8;
  localparam int unsigned BURST_W = elb_pkg::burst_w(CFG);
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned GCOL_W = elb_pkg::gcol_w(CFG);
  localparam int unsigned ADDR_W = RANK_W + BG_W + BA_W + CFG.row_w + GCOL_W;
  localparam int unsigned FOLD_W = ADDR_W + elb_ecc_pkg::ELB_ECC_BEAT_IDX_W;
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned LOG_ADDR_W = $bits(ecc_log_o.addr);
  localparam int unsigned SRC_W = $bits(elb_pkg::elb_src_e);

  localparam elb_ecc_pkg::elb_ecc_frows_t FROWS = elb_ecc_pkg::fold_rows();

  typedef logic [CHK_W-1:0] chk_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_ecc: configuration outside the supported bounds");
  end
  if (CFG.dq_check_w != CHK_W) begin : g_chk_check_w
    $error("elb_ecc: dq_check_w must be %0d, got %0d", CHK_W, CFG.dq_check_w);
  end
  if (!elb_ecc_pkg::code_ok(DATA_W, FOLD_W)) begin : g_chk_code
    $error("elb_ecc: SECDED code check failed for %0d data and %0d fold bits", DATA_W, FOLD_W);
  end
  if ((elb_pkg::ELB_ENC_LAT != 1) || (elb_pkg::ELB_DEC_LAT != 2)) begin : g_chk_lat
    $error("elb_ecc: the pipelines are built for ELB_ENC_LAT = 1 and ELB_DEC_LAT = 2");
  end
  if (ADDR_W > LOG_ADDR_W) begin : g_chk_log_addr
    $error("elb_ecc: DRAM address wider than the log address field");
  end
  if ($bits(wrd_t) != int'(2 + ADDR_W + GRAN_BYTES + GRAN_BITS)) begin : g_chk_wrd_t
    $error("elb_ecc: wrd_t width does not match the configuration");
  end
  if ($bits(wrd_coded_t) != int'(BURST_W / 8 + BURST_W)) begin : g_chk_wrd_coded_t
    $error("elb_ecc: wrd_coded_t width does not match the configuration");
  end
  if ($bits(rd_raw_t) != int'(SRC_W + PORT_W + BUF_W + ADDR_W + BURST_W)) begin : g_chk_rd_raw_t
    $error("elb_ecc: rd_raw_t width does not match the configuration");
  end
  if ($bits(rd_fill_t) != int'(SRC_W + PORT_W + BUF_W + 2 + GRAN_BITS)) begin : g_chk_rd_fill_t
    $error("elb_ecc: rd_fill_t width does not match the configuration");
  end

  // Only the ECC enable of the register outputs is used here.
  logic unused_csr;
  assign unused_csr = ^csr_i;

  // Fold contribution of the beat index alone, per beat (constant).
  function automatic chk_t beat_fold(int unsigned b);
    return elb_ecc_pkg::fold_check(FROWS, elb_ecc_pkg::elb_ecc_fold_t'(b));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Boot self-test: drives the encoder and decoder inputs while it runs
  // ------------------------------------------------------------------------------------------
  logic bist_active;
  logic bist_enc_valid;
  logic [GRAN_BITS-1:0] bist_enc_data;
  logic [ADDR_W-1:0] bist_addr;
  logic bist_dec_valid;
  logic [BURST_W-1:0] bist_dec_data;
  logic bist_ce_q;
  logic bist_ue_q;
  logic [GRAN_BITS-1:0] bist_data_q;

  elb_ecc_bist #(
      .DATA_W (DATA_W),
      .BEAT_W (BEAT_W),
      .ADDR_W (ADDR_W),
      .DEC_LAT(elb_pkg::ELB_DEC_LAT)
  ) u_bist (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (bist_start_i),
      .inj_i      (csr_i.safety.bist_inj),
      .active_o   (bist_active),
      .done_o     (bist_done_o),
      .fail_o     (bist_fail_o),
      .step_o     (bist_step_o),
      .flt_o      (flt_bist_o),
      .enc_valid_o(bist_enc_valid),
      .enc_data_o (bist_enc_data),
      .addr_o     (bist_addr),
      .enc_coded_i(enc_o.data),
      .dec_valid_o(bist_dec_valid),
      .dec_data_o (bist_dec_data),
      .dec_ce_i   (bist_ce_q),
      .dec_ue_i   (bist_ue_q),
      .dec_data_i (bist_data_q)
  );

  wrd_t enc_in;
  rd_raw_t dec_in;

  always_comb begin
    enc_in = enc_i;
    dec_in = dec_i;
    if (bist_active) begin
      enc_in = '0;
      enc_in.addr = bist_addr;
      enc_in.strb = '1;
      enc_in.data = bist_enc_data;
      dec_in = '0;
      dec_in.addr = bist_addr;
      dec_in.data = bist_dec_data;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Encode
  // ------------------------------------------------------------------------------------------
  chk_t enc_addr_fold;
  chk_t [NBEAT-1:0] enc_check;
  logic enc_poison;
  wrd_coded_t enc_d;

  // The address part of the fold is common to all beats of the granule.
  assign enc_addr_fold = elb_ecc_pkg::fold_check(
      FROWS, elb_ecc_pkg::elb_ecc_fold_t'({enc_in.addr, 3'b000})
  );
  assign enc_poison = enc_in.poison || enc_in.perr;

  // Write-data injection into this burst.
  logic inj_hit;

  assign inj_hit = inj_arm_i && enc_valid_i && !bist_active && (!csr_i.safety.inj_addr_match ||
      (32'(enc_in.addr) == csr_i.safety.inj_addr));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_done_o <= 1'b0;
    end else begin
      inj_done_o <= inj_hit;
    end
  end

  for (genvar b = 0; b < NBEAT; b++) begin : g_enc
    elb_ecc_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i  (enc_in.data[b*DATA_W+:DATA_W]),
        .fold_i  (enc_addr_fold ^ beat_fold(b)),
        .poison_i(enc_poison),
        .check_o (enc_check[b])
    );
  end

  // Coded beats {check, data} and masks. The check lane is masked only with its whole beat, so
  // an untouched beat keeps its consistent old data and check bits in DRAM.
  always_comb begin
    enc_d = '0;
    for (int unsigned b = 0; b < NBEAT; b++) begin
      enc_d.data[b*BEAT_W+:BEAT_W] = {enc_check[b], enc_in.data[b*DATA_W+:DATA_W]};
      for (int unsigned l = 0; l < DLANES; l++) begin
        enc_d.mask[b*LANES+l] = !enc_in.strb[b*DLANES+l];
      end
      enc_d.mask[b*LANES+DLANES] = !(|enc_in.strb[b*DLANES+:DLANES]);
    end
    if (inj_hit) begin
      for (int unsigned b = 0; b < NBEAT; b++) begin
        if (3'(b) == csr_i.safety.inj_beat) begin
          enc_d.data[b*BEAT_W+:32] = enc_d.data[b*BEAT_W+:32] ^ csr_i.safety.inj_data_mask;
          enc_d.data[b*BEAT_W+DATA_W+:CHK_W] =
              enc_d.data[b*BEAT_W+DATA_W+:CHK_W] ^ csr_i.safety.inj_check_mask;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_o <= 1'b0;
    end else begin
      enc_valid_o <= enc_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (enc_valid_i || bist_enc_valid) begin
      enc_o <= enc_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Decode: two stages (syndrome; correct, classify and log)
  // ------------------------------------------------------------------------------------------
  logic dec_s1_valid;
  dram_addr_t dec_s1_addr;
  dram_addr_t dec_addr;
  logic dec_ce;
  logic dec_ue;
  elb_pkg::elb_ecc_log_t dec_log;

  elb_ecc_dpipe #(
      .CFG        (CFG),
      .rd_raw_t   (rd_raw_t),
      .rd_fill_t  (rd_fill_t),
      .dram_addr_t(dram_addr_t)
  ) u_dpipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .ecc_en_i    (csr_i.init.ecc_en),
      .valid_i     (dec_valid_i),
      .bist_valid_i(bist_dec_valid),
      .raw_i       (dec_in),
      .s1_valid_o  (dec_s1_valid),
      .s1_addr_o   (dec_s1_addr),
      .valid_o     (dec_valid_o),
      .fill_o      (dec_o),
      .addr_o      (dec_addr),
      .flt_ce_o    (dec_ce),
      .flt_ue_o    (dec_ue),
      .log_o       (dec_log),
      .bist_ce_o   (bist_ce_q),
      .bist_ue_o   (bist_ue_q),
      .bist_data_o (bist_data_q)
  );

  // ------------------------------------------------------------------------------------------
  // Results reported once, for the delivery the return buffer keeps
  // ------------------------------------------------------------------------------------------
  localparam int unsigned REL_DEPTH = CFG.replay_depth + 4;
  localparam int unsigned REL_IW = $clog2(REL_DEPTH);

  logic rel_push;
  logic [REL_IW-1:0] rel_push_idx;
  logic rel_valid;
  logic [REL_IW-1:0] rel_idx;
  logic rel_drop_all;
  logic rep_scrub;
  logic rep_ce;
  logic rep_ue;

  elb_ecc_rel #(
      .DEPTH (REL_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_rel (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_valid_i (dec_valid_o),
      .fill_scrub_i (dec_o.src == elb_pkg::ELB_SRC_SCRUB),
      .fill_ce_i    (dec_ce),
      .fill_ue_i    (dec_ue),
      .fill_log_i   (dec_log),
      .dec_valid_i  (dec_valid_i),
      .s1_valid_i   (dec_s1_valid),
      .rd_leave_i   (rd_leave_i),
      .rp_drive_i   (rp_drive_i),
      .rp_active_i  (rp_active_i),
      .stop_i       (safety_stop_i),
      .init_start_i (init_start_i),
      .flt_ce_o     (flt_ce_o),
      .flt_ue_o     (flt_ue_o),
      .log_o        (ecc_log_o),
      .scrub_valid_o(rep_scrub),
      .scrub_ce_o   (rep_ce),
      .scrub_ue_o   (rep_ue),
      .push_o       (rel_push),
      .push_idx_o   (rel_push_idx),
      .rel_valid_o  (rel_valid),
      .rel_idx_o    (rel_idx),
      .drop_all_o   (rel_drop_all)
  );

  always_comb begin
    rep_o = '0;
    rep_o.src = elb_pkg::ELB_SRC_SCRUB;
    rep_o.ce = rep_ce;
    rep_o.ue = rep_ue;
  end
  assign rep_valid_o = rep_scrub;

  // ------------------------------------------------------------------------------------------
  // Read-modify-write merge of decoded RMW reads into their write's slot
  // ------------------------------------------------------------------------------------------
  elb_ecc_rmw #(
      .CFG      (CFG),
      .rd_fill_t(rd_fill_t)
  ) u_rmw (
      .clk             (clk),
      .rst_n           (rst_n),
      .arm_valid_i     (rmw_arm_valid_i),
      .arm_slot_i      (rmw_arm_slot_i),
      .lost_valid_i    (rmw_lost_valid_i),
      .lost_slot_i     (rmw_lost_slot_i),
      .retry_valid_o   (rmw_retry_valid_o),
      .retry_slot_o    (rmw_retry_slot_o),
      .fill_valid_i    (dec_valid_o),
      .fill_i          (dec_o),
      .mrd_valid_o     (mrd_valid_o),
      .mrd_slot_o      (mrd_slot_o),
      .mrd_ready_i     (mrd_ready_i),
      .mrd_data_valid_i(mrd_data_valid_i),
      .mrd_poison_i    (mrd_poison_i),
      .mrd_strb_i      (mrd_strb_i),
      .mrd_data_i      (mrd_data_i),
      .mrd_perr_i      (mrd_perr_i),
      .mwr_valid_o     (mwr_valid_o),
      .mwr_slot_o      (mwr_slot_o),
      .mwr_poison_o    (mwr_poison_o),
      .mwr_strb_o      (mwr_strb_o),
      .mwr_data_o      (mwr_data_o),
      .done_valid_o    (rmw_done_valid_o),
      .done_slot_o     (rmw_done_slot_o),
      .done_ue_o       (rmw_done_ue_o)
  );

  // ------------------------------------------------------------------------------------------
  // Write-back capture of corrected port and scrub reads
  // ------------------------------------------------------------------------------------------
  elb_ecc_wb #(
      .CFG        (CFG),
      .rd_fill_t  (rd_fill_t),
      .dram_addr_t(dram_addr_t),
      .col_issue_t(col_issue_t),
      .wd_t       (wd_t),
      .REL_DEPTH  (REL_DEPTH)
  ) u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr_i       (csr_i),
      .col_issue_i (col_issue_i),
      .rd_pop_i    (rd_pop_i),
      .rd_flush_i  (rd_flush_i),
      .dec_valid_i (dec_valid_i),
      .dec_addr_i  (dec_i.addr),
      .s1_valid_i  (dec_s1_valid),
      .s1_addr_i   (dec_s1_addr),
      .fill_valid_i(dec_valid_o),
      .fill_i      (dec_o),
      .fill_addr_i (dec_addr),
      .rel_push_i  (rel_push),
      .rel_idx_i   (rel_push_idx),
      .rel_valid_i (rel_valid),
      .rel_done_i  (rel_idx),
      .rel_drop_i  (rel_drop_all),
      .slot_req_o  (wb_slot_req_o),
      .slot_gnt_i  (wb_slot_gnt_i),
      .slot_idx_i  (wb_slot_idx_i),
      .wd_valid_o  (wb_wd_valid_o),
      .wd_o        (wb_wd_o),
      .wd_ready_i  (wb_wd_ready_i),
      .wb_valid_o  (wb_valid_o),
      .wb_addr_o   (wb_addr_o),
      .wb_port_o   (wb_port_o),
      .wb_slot_o   (wb_slot_o),
      .wb_stale_o  (wb_stale_o),
      .wb_ready_i  (wb_ready_i),
      .lost_o      (wb_lost_o),
      .pend_o      (wb_pend_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_enc_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enc_valid_i && !enc_i.perr) |-> (&enc_i.strb))
  else $error("elb_ecc: a granule with strobes not all set reaches the encoder");

  a_bist_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bist_active |-> !enc_valid_i && !dec_valid_i)
  else $error("elb_ecc: traffic during the boot self-test");

  a_enc_latency :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid_i |=> enc_valid_o)
  else $error("elb_ecc: enc_valid_o missing one cycle after enc_valid_i");

  a_enc_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !enc_valid_i |=> !enc_valid_o)
  else $error("elb_ecc: enc_valid_o without enc_valid_i");
`endif

endmodule : elb_ecc
