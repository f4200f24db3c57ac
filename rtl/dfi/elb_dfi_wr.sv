// elb_dfi_wr: DFI write path of Elbe-DDRC.
// Function: for each WR/WRA on col_issue_i (cycle c, slip s), positions in nCK from phase 0 of c:
//   dfi_wrdata_en at E = col_phase + s + wrlat .. E+B-1; write data at D = E + wrdata .. D+B-1,
//   word w (beats 2w, 2w+1; even beat in the lower half) at position D+w; B = 4 (BL8), or 5 with
//   csr.dfi.wr_crc_en, whose word 4 carries the CRC-8 of each byte lane (UI 8) and ones (UI 9).
//   The write's slot, address and data phase wait in a request FIFO; the data request to
//   elb_dbuf leaves in cycle c + k - 3 with k = D >> log2 R, so the coded burst (ELB_WRD_LAT +
//   ELB_ENC_LAT = 3 cycles later) arrives exactly in cycle c + k. Its words inside that cycle
//   go to the pins at once; the rest (up to 4, the CRC word always) wait in a four-word phase
//   shifter. The CRC is an XOR tree from enc_i into the shifter's word registers (6 XOR levels).
// Latency: request FIFO falls through (k = 3: request in cycle c); pins combinational from
//   enc_i (data words) and the shifter. Supported: 3R <= col_phase + wrlat + wrdata <= 60 - R.
// Handshakes: none (fixed-latency pipeline); enc_valid_i must come exactly 3 cycles after each
//   request (assertion). csr.dfi latencies are registered each cycle and change only while idle.
`include "elb_typedefs.svh"

module elb_dfi_wr #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type col_issue_t = logic,
    parameter type wrd_req_t = logic,
    parameter type wrd_coded_t = logic,
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG),
    localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG)
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Register outputs (csr.dfi)
    input  elb_pkg::elb_csr_t                       csr_i,
    // Issued column command
    input  col_issue_t                              col_issue_i,
    // Write data request to the data buffers, coded burst from the ECC encoder
    output logic                                    wrd_req_valid_o,
    output wrd_req_t                                wrd_req_o,
    input  logic                                    enc_valid_i,
    input  wrd_coded_t                              enc_i,
    // DFI write data interface, per phase
    output logic              [NPH-1:0]             dfi_wrdata_en,
    output logic              [NPH-1:0][DFI_DW-1:0] dfi_wrdata,
    output logic              [NPH-1:0][DFI_MW-1:0] dfi_wrdata_mask,
    // Write CRC injection status (INJ_CRC_STATUS)
    output logic              [    7:0]             crc_inj_remain_o,
    output logic              [    7:0]             crc_inj_made_o,
    // Write data still pending (for the idle indication)
    output logic                                    busy_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and constants
  // ------------------------------------------------------------------------------------------
  localparam int unsigned L = elb_pkg::ratio_log2(CFG);
  localparam int unsigned CP = CFG.col_phase;
  localparam int unsigned SLOTS = 64;  // event line positions (nCK)
  localparam int unsigned TLC = SLOTS / NPH;  // the same span in core cycles
  localparam int unsigned BURST_WORDS = elb_pkg::ELB_BURST_LEN / 2;  // 4 nCK of data per BL8
  localparam int unsigned CRC_WORDS = elb_pkg::ELB_CRC_BURST_NCK;  // 5 nCK with write CRC
  localparam int unsigned HOLD = CRC_WORDS - 1;  // words a burst can leave for later cycles
  localparam int unsigned WIN = NPH + HOLD;  // positions of the current cycle plus the held
  localparam int unsigned PIPE_LAT = elb_pkg::ELB_WRD_LAT + elb_pkg::ELB_ENC_LAT;
  localparam int unsigned REQ_DEPTH = 16;
  localparam int unsigned WSLOT_W = elb_pkg::wslot_w(CFG);
  localparam int unsigned POS_W = 10;  // col_phase + wrlat + wrdata
  localparam int unsigned BEAT_W = elb_pkg::beat_w(CFG);
  localparam int unsigned LANES = elb_pkg::num_lanes(CFG);
  localparam int unsigned SLIP_W = elb_pkg::ELB_SLIP_W;

  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    logic [DFI_MW-1:0] mask;
    logic [DFI_DW-1:0] data;
  } word_t;

  // Request FIFO entry: the data request and the phase of the burst's first word.
  typedef struct packed {
    logic [L-1:0] phase;
    wrd_req_t     req;
  } req_ent_t;

  // DDR4 write CRC: CRC-8, x^8 + x^2 + x + 1, initial 0, over the 72-bit frame d sent d[71]
  // first; crc(d) = (sum of d[j] x^j) * x^8 mod the polynomial. TAPS[i] marks the frame bits of
  // CRC bit i: column j is the remainder of x^(j+8), computed at elaboration.
  typedef logic [71:0] frame_t;
  typedef logic [7:0][71:0] taps_t;

  function automatic taps_t crc_taps();
    taps_t t;
    logic [7:0] r;
    t = '0;
    r = 8'h07;  // x^8 mod (x^8 + x^2 + x + 1)
    for (int j = 0; j < 72; j++) begin
      for (int i = 0; i < 8; i++) t[i][j] = r[i];
      // Multiply by x: shift, and reduce the x^8 term by x^2 + x + 1.
      r = {r[6:0], 1'b0} ^ (r[7] ? 8'h07 : 8'h00);
    end
    return t;
  endfunction

  localparam taps_t TAPS = crc_taps();

  function automatic logic [7:0] crc8(input frame_t d);
    logic [7:0] c;
    for (int i = 0; i < 8; i++) c[i] = ^(d & TAPS[i]);
    return c;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_dfi_wr: configuration outside the supported bounds");
  end
  if ($bits(enc_i.data) != BURST_WORDS * DFI_DW) begin : g_chk_burst
    $error("elb_dfi_wr: coded burst is not four DFI words");
  end
  if ((BEAT_W != 8 * LANES) || (DFI_MW != 2 * LANES) || (LANES > elb_pkg::ELB_MAX_LANES)) begin
    : g_chk_lanes
    $error("elb_dfi_wr: a beat must be whole byte lanes with one mask bit each");
  end
  if ((NPH > 4) || ((1 << SLIP_W) < NPH)) begin : g_chk_slip
    $error("elb_dfi_wr: the slip field must cover the DFI ratio (at most 4)");
  end
  // The CRC word (position D + 4) must always fall after the burst's arrival cycle.
  if (BURST_WORDS < NPH) begin : g_chk_crc_pos
    $error("elb_dfi_wr: the CRC word would reach the pins in the arrival cycle");
  end
  if (PIPE_LAT >= TLC) begin : g_chk_lat
    $error("elb_dfi_wr: data pipeline longer than the event line");
  end

  // ------------------------------------------------------------------------------------------
  // Latency decode (registered from csr.dfi): the base D0 = col_phase + wrlat + wrdata of a
  // write with slip 0; a write's slip shifts the registered masks by up to R - 1 positions.
  // ------------------------------------------------------------------------------------------
  pos_t en_pos;
  pos_t dat_pos;
  pos_t dat_cyc;
  logic crc_en;
  logic [SLOTS-1:0] en_mask_q;
  logic [TLC-1:0] due_mask_q;
  logic [L-1:0] dat_phase_q;
  logic lat_ok_q;

  assign crc_en  = csr_i.dfi.wr_crc_en;
  assign en_pos  = pos_t'(CP) + pos_t'(csr_i.dfi.wrlat);
  assign dat_pos = en_pos + pos_t'(csr_i.dfi.wrdata);
  assign dat_cyc = dat_pos >> L;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_mask_q <= '0;
      due_mask_q <= '0;
      dat_phase_q <= '0;
      lat_ok_q <= 1'b0;
    end else begin
      en_mask_q <= (crc_en ? SLOTS'({CRC_WORDS{1'b1}}) : SLOTS'({BURST_WORDS{1'b1}})) << en_pos;
      due_mask_q <= (dat_cyc >= pos_t'(PIPE_LAT)) ? TLC'(1) << (dat_cyc - pos_t'(PIPE_LAT))
                                                 : TLC'(1);
      dat_phase_q <= dat_pos[L-1:0];
      lat_ok_q <= (dat_pos >= pos_t'(PIPE_LAT * NPH))
               && (dat_pos <= pos_t'(SLOTS - CRC_WORDS - (NPH - 1)));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write enable and request timing
  // ------------------------------------------------------------------------------------------
  logic wr_issue;
  logic [SLIP_W-1:0] slip;
  logic [L:0] slip_sum;  // data phase of the write plus its slip
  logic slip_carry;  // the slip moves the data request one cycle later
  logic [L-1:0] wr_phase;  // phase of the write's first data word
  logic due_now;
  logic due_busy;
  logic en_busy;
  logic [PIPE_LAT-1:0] enc_exp_q;  // request sent 1..PIPE_LAT cycles ago
  logic [PIPE_LAT-1:0][L-1:0] enc_ph_q;  // the data phase of those requests

  assign wr_issue = col_issue_i.valid && ((col_issue_i.cmd == elb_pkg::ELB_CMD_WR)
                                       || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA));
  assign slip = col_issue_i.slip;
  assign slip_sum = (L + 1)'(dat_phase_q) + (L + 1)'(slip);
  assign slip_carry = slip_sum[L];
  assign wr_phase = slip_sum[L-1:0];

  elb_dfi_timeline #(
      .R            (NPH),
      .SLOTS        (SLOTS),
      .CHECK_OVERLAP(1'b1)
  ) u_en_line (
      .clk   (clk),
      .rst_n (rst_n),
      .ins_i (wr_issue ? en_mask_q << slip : '0),
      .now_o (dfi_wrdata_en),
      .busy_o(en_busy)
  );

  elb_dfi_timeline #(
      .R            (1),
      .SLOTS        (TLC),
      .CHECK_OVERLAP(1'b1)
  ) u_due_line (
      .clk   (clk),
      .rst_n (rst_n),
      .ins_i (wr_issue ? due_mask_q << slip_carry : '0),
      .now_o (due_now),
      .busy_o(due_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Request FIFO: slot, address and data phase of each write until its request cycle
  // ------------------------------------------------------------------------------------------
  req_ent_t req_in;
  req_ent_t req_out;
  logic req_in_ready;
  logic req_out_valid;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_count;

  always_comb begin
    req_in = '0;
    req_in.req.slot = WSLOT_W'(col_issue_i.req.buf_idx);
    req_in.req.free = 1'b1;
    req_in.req.addr = col_issue_i.req.addr;
    req_in.phase = wr_phase;
  end

  elb_fifo_sync #(
      .T           (req_ent_t),
      .DEPTH       (REQ_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_req_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wr_issue),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_out_valid),
      .out_ready_i(due_now),
      .out_data_o (req_out),
      .count_o    (req_count)
  );

  assign wrd_req_valid_o = due_now;
  assign wrd_req_o = req_out.req;

  // The phase of each request travels with it to the coded burst, PIPE_LAT cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_exp_q <= '0;
    end else begin
      enc_exp_q <= {enc_exp_q[PIPE_LAT-2:0], due_now};
    end
  end

  always_ff @(posedge clk) begin
    if (due_now || (enc_exp_q != '0)) begin
      enc_ph_q <= {enc_ph_q[PIPE_LAT-2:0], req_out.phase};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write CRC of the arriving burst and its injection
  // ------------------------------------------------------------------------------------------
  logic [LANES-1:0][7:0] crc;
  logic [7:0] inj_cnt_q;
  logic [7:0] inj_made_q;
  logic inj_now;
  word_t crc_word;

  // Frame of lane l (the DDR4 standard's bit mapping): d[8i + b] = DQ i of the lane in beat
  // (UI) b, d[64 + b] = DM_n of the lane in beat b (mask 1 = DM_n low).
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      frame_t d;
      for (int unsigned b = 0; b < elb_pkg::ELB_BURST_LEN; b++) begin
        for (int unsigned i = 0; i < 8; i++) begin
          d[8*i+b] = enc_i.data[b*BEAT_W+8*l+i];
        end
        d[64+b] = !enc_i.mask[b*LANES+l];
      end
      crc[l] = crc8(d);
    end
  end

  assign inj_now = enc_valid_i && crc_en && (inj_cnt_q != '0);

  // Word 4: beat 8 the CRC of every lane (inverted in the injected lanes), beat 9 all ones;
  // DM_n high (mask 0) in both.
  always_comb begin
    crc_word = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      crc_word.data[8*l+:8] = crc[l] ^ {8{inj_now && csr_i.safety.inj_crc_lanes[l]}};
    end
    crc_word.data[BEAT_W+:BEAT_W] = '1;
  end

  // An arming loads the count (and wins over a consumption in the same cycle).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_cnt_q  <= '0;
      inj_made_q <= '0;
    end else begin
      if (csr_i.safety.inj_crc_arm) begin
        inj_cnt_q <= csr_i.safety.inj_crc_count;
      end else if (inj_now) begin
        inj_cnt_q <= inj_cnt_q - 8'd1;
      end
      if (inj_now) begin
        inj_made_q <= inj_made_q + 8'd1;
      end
    end
  end

  assign crc_inj_remain_o = inj_cnt_q;
  assign crc_inj_made_o   = inj_made_q;

  // ------------------------------------------------------------------------------------------
  // Phase shifter
  // ------------------------------------------------------------------------------------------
  word_t [CRC_WORDS-1:0] enc_words;
  logic [L-1:0] arr_phase;  // phase of the arriving burst's first word
  logic [2:0] arr_words;  // words of the arriving burst: 4, or 5 with CRC
  word_t [HOLD-1:0] hold_q;
  logic [HOLD-1:0] hold_valid_q;
  word_t [WIN-1:0] pos_word;
  logic [WIN-1:0] pos_valid;
  logic [WIN-1:0] collide;

  always_comb begin
    for (int unsigned w = 0; w < BURST_WORDS; w++) begin
      enc_words[w].data = enc_i.data[w*DFI_DW+:DFI_DW];
      enc_words[w].mask = enc_i.mask[w*DFI_MW+:DFI_MW];
    end
    enc_words[BURST_WORDS] = crc_word;
  end

  assign arr_phase = enc_ph_q[PIPE_LAT-1];
  assign arr_words = crc_en ? 3'(CRC_WORDS) : 3'(BURST_WORDS);

  // Held words extended to the window (positions at or above HOLD hold nothing).
  logic  [WIN-1:0] old_valid;
  word_t [WIN-1:0] old_word;

  assign old_valid = WIN'(hold_valid_q);

  always_comb begin
    old_word = '0;
    old_word[HOLD-1:0] = hold_q;
  end

  // Position j of the window: word w of the new burst where j = its phase + w, else the held
  // word j. The CRC word (w = 4) can only meet positions at or above R, the shifter's.
  always_comb begin
    for (int unsigned j = 0; j < WIN; j++) begin
      logic new_valid;
      new_valid   = 1'b0;
      pos_word[j] = old_word[j];
      for (int unsigned w = 0; w < CRC_WORDS; w++) begin
        if (enc_valid_i && (w < int'(arr_words)) && (j == int'(arr_phase) + w)) begin
          new_valid   = 1'b1;
          pos_word[j] = enc_words[w];
        end
      end
      pos_valid[j] = new_valid || old_valid[j];
      collide[j]   = new_valid && old_valid[j];
    end
  end

  always_comb begin
    for (int unsigned ph = 0; ph < NPH; ph++) begin
      dfi_wrdata[ph] = pos_valid[ph] ? pos_word[ph].data : '0;
      dfi_wrdata_mask[ph] = pos_valid[ph] ? pos_word[ph].mask : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= pos_valid[NPH+:HOLD];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < HOLD; i++) begin
      if (pos_valid[NPH+i]) hold_q[i] <= pos_word[NPH+i];
    end
  end

  assign busy_o = (req_count != '0) || due_busy || (enc_exp_q != '0) || (hold_valid_q != '0)
               || en_busy;

  // Fields of the inputs that the write path does not use.
  logic unused_inputs;
  assign unused_inputs = ^{col_issue_i, csr_i, req_out_valid, req_in_ready};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> lat_ok_q)
  else
    $error(
        "elb_dfi_wr: col_phase + wrlat + wrdata outside [%0d, %0d]",
        PIPE_LAT * NPH,
        SLOTS - CRC_WORDS - (NPH - 1)
    );
  a_slip_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> (int'(slip) < int'(NPH)))
  else $error("elb_dfi_wr: write slip not below the DFI ratio");
  a_slip_crc :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_issue && !crc_en) |-> (slip == '0))
  else $error("elb_dfi_wr: write slip with write CRC off");
  a_req_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> req_in_ready)
  else $error("elb_dfi_wr: write request FIFO overflow");
  a_req_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) due_now |-> req_out_valid)
  else $error("elb_dfi_wr: write request due with no write pending");
  a_enc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid_i |-> enc_exp_q[PIPE_LAT-1])
  else $error("elb_dfi_wr: coded burst without a request %0d cycles before", PIPE_LAT);
  a_enc_arrives :
  assert property (@(posedge clk) disable iff (!rst_n) enc_exp_q[PIPE_LAT-1] |-> enc_valid_i)
  else $error("elb_dfi_wr: coded burst missing %0d cycles after its request", PIPE_LAT);
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) collide == '0)
  else $error("elb_dfi_wr: write data of two bursts on one phase");
`endif

endmodule : elb_dfi_wr
