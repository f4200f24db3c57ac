// elb_dfi_rd: DFI read path of Elbe-DDRC.
// Function: for each RD/RDA on col_issue_i (cycle c) dfi_rddata_en is high at positions
//   col_phase + rddata_en .. +3 (nCK from phase 0 of c), and the read's destination (port,
//   buf_idx, addr) enters the in-flight FIFO in issue order. Returning data is taken from every
//   phase with dfi_rddata_valid, one word (two beats, even beat in the lower half) per phase, in
//   arrival order at any phase and with any gaps; every fourth word completes a burst, which
//   leaves on dec_o with the FIFO head as its destination (source, port, buf_idx, addr), and the
//   head is popped. Words after the completing one start the next burst in three hold registers
//   (at most one burst completes per cycle: at most 3 held words plus R <= 4 new ones).
//   Discard: a completing burst whose in-flight count (head included) is at most rd_discard_i
//   is one of the youngest rd_discard_i reads in flight; it is popped without dec_valid_o (the
//   safety monitor discards the data of reads inside a CA parity alert window). pop_o pulses for
//   every completed burst, discarded or not. rd_flush_i (a read declared lost by the safety
//   monitor's watchdog) empties the in-flight FIFO and the hold registers; words arriving
//   meanwhile are dropped. Training reads (train_i with the command: the init unit's MPR
//   reads) carry a tag in the FIFO; their burst leaves on train_valid_o (data on dec_o.data)
//   without dec_valid_o and without pop_o.
// Latency: dec_valid_o one cycle after the cycle of the burst's fourth word (one pulse).
// Handshakes: none (no backpressure on dec_o). A word while no read is in flight is dropped
//   (assertion). Supported: col_phase + rddata_en <= 60; 32 reads in flight.
`include "elb_typedefs.svh"

module elb_dfi_rd #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type col_issue_t = logic,
    parameter type rd_raw_t = logic,
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG)
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Register outputs (csr.dfi)
    input  elb_pkg::elb_csr_t                       csr_i,
    // Issued column command
    input  col_issue_t                              col_issue_i,
    input  logic                                    train_i,
    // Reads in flight to discard (the youngest rd_discard_i), completed bursts
    input  logic              [    5:0]             rd_discard_i,
    input  logic                                    rd_flush_i,
    output logic                                    pop_o,
    // DFI read data interface, per phase
    output logic              [NPH-1:0]             dfi_rddata_en,
    input  logic              [NPH-1:0][DFI_DW-1:0] dfi_rddata,
    input  logic              [NPH-1:0]             dfi_rddata_valid,
    // Raw burst with its destination, to the ECC decoder
    output logic                                    dec_valid_o,
    output rd_raw_t                                 dec_o,
    // Training read burst (data on dec_o.data)
    output logic                                    train_valid_o,
    // Read in flight (for the idle indication)
    output logic                                    busy_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and constants
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CP = CFG.col_phase;
  localparam int unsigned SLOTS = 64;  // event line positions (nCK)
  localparam int unsigned BURST_WORDS = elb_pkg::ELB_BURST_LEN / 2;  // DFI words per burst
  localparam int unsigned HOLD = BURST_WORDS - 1;
  localparam int unsigned IF_DEPTH = 32;
  localparam int unsigned BURST_W = elb_pkg::burst_w(CFG);
  localparam int unsigned DEST_W = $bits(rd_raw_t) - BURST_W;
  localparam int unsigned CNT_W = 3;  // held words plus new words, 0..7
  localparam int unsigned POS_W = 10;

  typedef logic [DEST_W-1:0] dest_t;
  // In-flight entry: the destination and the training tag.
  typedef struct packed {
    logic  train;
    dest_t dest;
  } inflight_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [DFI_DW-1:0] word_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_dfi_rd: configuration outside the supported bounds");
  end
  if ((BURST_WORDS * DFI_DW != BURST_W) || (NPH > BURST_WORDS)) begin : g_chk_burst
    $error("elb_dfi_rd: a burst must be four DFI words and R at most four");
  end
  localparam int unsigned REQ_DEST_W = $bits(
      {col_issue_i.req.src, col_issue_i.req.port, col_issue_i.req.buf_idx, col_issue_i.req.addr}
  );
  if (DEST_W != REQ_DEST_W) begin : g_chk_dest
    $error("elb_dfi_rd: rd_raw_t is not {src, port, buf_idx, addr, data}");
  end

  // ------------------------------------------------------------------------------------------
  // Read enable
  // ------------------------------------------------------------------------------------------
  logic rd_issue;
  logic [SLOTS-1:0] en_mask_q;
  logic lat_ok_q;
  logic [POS_W-1:0] en_pos;
  logic en_busy;

  assign rd_issue = col_issue_i.valid && ((col_issue_i.cmd == elb_pkg::ELB_CMD_RD)
                                       || (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA));
  assign en_pos = POS_W'(CP) + POS_W'(csr_i.dfi.rddata_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_mask_q <= '0;
      lat_ok_q  <= 1'b0;
    end else begin
      en_mask_q <= {{(SLOTS - BURST_WORDS) {1'b0}}, {BURST_WORDS{1'b1}}} << en_pos;
      lat_ok_q  <= (en_pos <= POS_W'(SLOTS - BURST_WORDS));
    end
  end

  elb_dfi_timeline #(
      .R            (NPH),
      .SLOTS        (SLOTS),
      .CHECK_OVERLAP(1'b1)
  ) u_en_line (
      .clk   (clk),
      .rst_n (rst_n),
      .ins_i (rd_issue ? en_mask_q : '0),
      .now_o (dfi_rddata_en),
      .busy_o(en_busy)
  );

  // ------------------------------------------------------------------------------------------
  // In-flight FIFO: destinations in issue order
  // ------------------------------------------------------------------------------------------
  inflight_t if_in;
  inflight_t if_head;
  dest_t dest_head;
  logic if_in_ready;
  logic if_valid;
  logic if_pop;
  logic [$clog2(IF_DEPTH+1)-1:0] if_count;

  // rd_raw_t is {src, port, buf_idx, addr, data} (elb_typedefs.svh): the destination is its
  // upper part; a_dec_fields checks the layout on every output.
  assign if_in.dest = {
    col_issue_i.req.src, col_issue_i.req.port, col_issue_i.req.buf_idx, col_issue_i.req.addr
  };
  assign if_in.train = train_i;
  assign dest_head = if_head.dest;

  elb_fifo_sync #(
      .T           (inflight_t),
      .DEPTH       (IF_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_inflight_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (rd_flush_i),
      .in_valid_i (rd_issue),
      .in_ready_o (if_in_ready),
      .in_data_i  (if_in),
      .out_valid_o(if_valid),
      .out_ready_i(if_pop),
      .out_data_o (if_head),
      .count_o    (if_count)
  );

  // ------------------------------------------------------------------------------------------
  // Burst assembly
  // ------------------------------------------------------------------------------------------
  logic [NPH-1:0] word_valid;
  cnt_t [NPH-1:0] word_pos;  // position of each arriving word from the current burst's start
  cnt_t held_q;  // words of the current burst already held
  cnt_t held_d;
  cnt_t total;
  logic done;
  word_t [HOLD-1:0] hold_q;
  word_t [HOLD-1:0] hold_d;
  word_t [BURST_WORDS-1:0] burst;

  // Words while no read is in flight are dropped.
  assign word_valid = dfi_rddata_valid & {NPH{if_valid && !rd_flush_i}};

  always_comb begin
    cnt_t acc;
    acc = held_q;
    for (int unsigned ph = 0; ph < NPH; ph++) begin
      word_pos[ph] = acc;
      acc = acc + cnt_t'(word_valid[ph]);
    end
    total = acc;
  end

  assign done = (total >= cnt_t'(BURST_WORDS));

  // Word s of the completing burst: held (s < held_q), or the arriving word at position s.
  word_t [BURST_WORDS-1:0] hold_ext;

  assign hold_ext = {word_t'('0), hold_q};

  always_comb begin
    for (int unsigned s = 0; s < BURST_WORDS; s++) begin
      burst[s] = '0;
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        if (word_valid[ph] && (word_pos[ph] == cnt_t'(s))) burst[s] = dfi_rddata[ph];
      end
      if (cnt_t'(s) < held_q) burst[s] = hold_ext[s];
    end
  end

  // Hold registers: the words after a completed burst, or the burst in progress.
  always_comb begin
    for (int unsigned i = 0; i < HOLD; i++) begin
      hold_d[i] = done ? '0 : hold_q[i];
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        if (word_valid[ph] && (word_pos[ph] == cnt_t'(done ? i + BURST_WORDS : i))) begin
          hold_d[i] = dfi_rddata[ph];
        end
      end
    end
    held_d = done ? total - cnt_t'(BURST_WORDS) : total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (rd_flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid != '0) hold_q <= hold_d;
  end

  // ------------------------------------------------------------------------------------------
  // Output register
  // ------------------------------------------------------------------------------------------
  logic dec_valid_q;
  logic train_valid_q;
  dest_t dec_dest_q;
  logic [BURST_W-1:0] dec_data_q;

  logic discard;

  assign if_pop  = done && if_valid;
  assign discard = (7'(if_count) <= 7'(rd_discard_i));
  // A training burst is not in the safety monitor's count of bursts (pop_o).
  assign pop_o   = if_pop && !if_head.train;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q   <= 1'b0;
      train_valid_q <= 1'b0;
    end else begin
      dec_valid_q   <= if_pop && !discard && !if_head.train;
      train_valid_q <= if_pop && if_head.train;
    end
  end

  always_ff @(posedge clk) begin
    if (if_pop) begin
      dec_dest_q <= dest_head;
      dec_data_q <= burst;
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign train_valid_o = train_valid_q;
  assign dec_o = rd_raw_t'({dec_dest_q, dec_data_q});
  assign busy_o = if_valid || (held_q != '0) || dec_valid_q || train_valid_q || en_busy;

  // Fields of the inputs that the read path does not use.
  logic unused_inputs;
  assign unused_inputs = ^{col_issue_i, csr_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> lat_ok_q)
  else $error("elb_dfi_rd: col_phase + rddata_en above %0d", SLOTS - BURST_WORDS);
  a_inflight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> if_in_ready)
  else $error("elb_dfi_rd: more than %0d reads in flight", IF_DEPTH);
  a_rd_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dfi_rddata_valid != '0) && !rd_flush_i |-> if_valid)
  else $error("elb_dfi_rd: read data with no read in flight");
  // Words beyond the completing burst belong to the next read, which must be in flight too.
  a_next_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (total > cnt_t'(BURST_WORDS)) |-> (if_count >= 2))
  else $error("elb_dfi_rd: read data beyond the reads in flight");
  a_dec_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_o |-> (dec_o.data == dec_data_q)
      && ({dec_o.src, dec_o.port, dec_o.buf_idx, dec_o.addr} == dec_dest_q))
  else $error("elb_dfi_rd: rd_raw_t layout differs from {src, port, buf_idx, addr, data}");
  a_train_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) train_i |-> rd_issue)
  else $error("elb_dfi_rd: training tag without a read");
  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_q < cnt_t'(BURST_WORDS))
  else $error("elb_dfi_rd: hold count out of range");
`endif

endmodule : elb_dfi_rd
