// elb_rhm: activation counting against row hammer (doc/units/rhm.rst).
// Function: takes every issued ACT (row_issue_i, maintenance ACTs of a replay included, victim
//   ACTs excluded) into an event register while RHM_CTRL.EN; one elb_rhm_bank per bank counts
//   the rows (Misra-Gries table of CFG.rhm_k entries and a spillover count) and mitigates a row
//   that reaches the threshold: victim refresh through the bank machine (vic_req_o / vic_row_o /
//   vic_done_i) or an extra REF through the refresh unit (xref_req_o / xref_done_i). The tables
//   of a rank are reset every RHM_WINDOW interval expiries of that rank (refi_tick_i). Status,
//   counters, last aggressor and the alarm interrupt for the register block.
// Latency: event issued in i -> event register (S1 compare) in i + 1 -> table update, trigger,
//   queue push and status at the end of i + 2, counters one cycle later -> vic_req_o from i + 4
//   (empty queue); sts_o.irq in i + 4.
// Handshakes: at most one event per cycle (one row-slot command per cycle), taken at once: there
//   is no event queue. vic_req_o / xref_req_o are levels held until their done pulses.
`include "elb_typedefs.svh"

module elb_rhm #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned ROW_W = CFG.row_w
) (
    // Clock and reset
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Programmed values: activation-counting fields, CA parity and alert window
    input  elb_pkg::elb_rhm_cfg_t                     rhm_i,
    input  elb_pkg::elb_csr_t                         csr_i,
    input  logic                                      cnt_clr_i,
    input  logic                                      init_start_i,
    // Issued row-slot commands of the command scheduler
    input  row_issue_t                                row_issue_i,
    // Refresh unit: interval expiries per rank, extra REF requests and their grants
    input  logic                  [NR-1:0]            refi_tick_i,
    output logic                  [NR-1:0]            xref_req_o,
    input  logic                  [NR-1:0]            xref_done_i,
    // Safety monitor: CA parity replay in progress
    input  logic                                      replay_active_i,
    // Bank machines: victim refresh per bank
    output logic                  [NB-1:0]            vic_req_o,
    output logic                  [NB-1:0][ROW_W-1:0] vic_row_o,
    input  logic                  [NB-1:0]            vic_done_i,
    // Power-state manager: a request of the rank is queued or running
    output logic                  [NR-1:0]            pend_o,
    // Status, with the interrupt level (sts_o.irq)
    output elb_pkg::elb_rhm_sts_t                     sts_o
);

  localparam int unsigned CNT_W = elb_pkg::ELB_RHM_CNT_W;
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned BPR = CFG.num_bg * CFG.banks_per_bg;
  localparam int unsigned HOLD_W = 9;
  localparam int unsigned WIN_W = elb_pkg::ELB_RHM_WIN_W;
  localparam int unsigned HOLD_MARGIN = 4;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_rhm: configuration outside the supported bounds");
  end
  if ((ROW_W > elb_pkg::ELB_MAX_ROW_W) || (NB > elb_pkg::ELB_MAX_BANKS)) begin : g_chk_size
    $error("elb_rhm: row or bank count beyond the register layout");
  end

  typedef logic [CNT_W-1:0] cnt_t;

  // ------------------------------------------------------------------------------------------
  // Programmed values, registered once (they are not timing-critical and change rarely)
  // ------------------------------------------------------------------------------------------
  cnt_t thr_m1_q;
  logic two_q;
  logic [HOLD_W-1:0] hold_q;
  logic [WIN_W-1:0] win_last_q;  // window length - 1, in interval expiries

  always_ff @(posedge clk) begin
    thr_m1_q <= (rhm_i.threshold == '0) ? '0 : cnt_t'(rhm_i.threshold) - cnt_t'(1);
    two_q <= rhm_i.blast[1];
    hold_q <= csr_i.dfi.parity_en ? HOLD_W'(csr_i.safety.alert_window) + HOLD_W'(HOLD_MARGIN) : '0;
    win_last_q <= (rhm_i.window == '0) ? '0 : rhm_i.window - 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // ACT event register (S1) and the S2 copy of bank and row
  // ------------------------------------------------------------------------------------------
  logic ev_act;
  logic ev_valid_q;
  logic [BANK_W-1:0] ev_bank_q;
  logic [ROW_W-1:0] ev_row_q;
  logic s2_valid_q;
  logic [BANK_W-1:0] s2_bank_q;
  logic [ROW_W-1:0] s2_row_q;

  assign ev_act = row_issue_i.valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_ACT)
               && !row_issue_i.vic && rhm_i.en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_act && !init_start_i;
      s2_valid_q <= ev_valid_q && !init_start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_act) begin
      ev_bank_q <= row_issue_i.bank;
      ev_row_q  <= row_issue_i.a[ROW_W-1:0];
    end
    if (ev_valid_q) begin
      s2_bank_q <= ev_bank_q;
      s2_row_q  <= ev_row_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Windows per rank, counted in interval expiries of the refresh unit
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] win_end;
  logic [NR-1:0][WIN_W-1:0] win_cnt_q;

  for (genvar r = 0; r < NR; r++) begin : g_win
    logic win_end_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_cnt_q[r] <= '0;
        win_end_q    <= 1'b0;
      end else if (init_start_i) begin
        win_cnt_q[r] <= '0;
        win_end_q    <= 1'b0;
      end else begin
        win_end_q <= 1'b0;
        if (refi_tick_i[r]) begin
          if (win_cnt_q[r] >= win_last_q) begin
            win_cnt_q[r] <= '0;
            win_end_q    <= 1'b1;
          end else begin
            win_cnt_q[r] <= win_cnt_q[r] + 1'b1;
          end
        end
      end
    end

    assign win_end[r] = win_end_q;
  end

  // A replay ends when the safety monitor's replay flag falls; the end is registered before it
  // fans out to every bank.
  logic replay_q;
  logic replay_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q   <= 1'b0;
      replay_end <= 1'b0;
    end else begin
      replay_q   <= replay_active_i;
      replay_end <= replay_q && !replay_active_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] trig;
  logic [NB-1:0] merge;
  logic [NB-1:0] pair;
  logic [NB-1:0] pend;
  logic [NB-1:0] xref_req;
  logic [NB-1:0] xref_pop;
  cnt_t [NB-1:0] act_cnt;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam int unsigned RANK_IDX = b / BPR;

    elb_rhm_bank #(
        .CFG (CFG),
        .BANK(b)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .clr_i       (init_start_i),
        .win_end_i   (win_end[RANK_IDX]),
        .thr_m1_i    (thr_m1_q),
        .mode_i      (rhm_i.mode),
        .two_i       (two_q),
        .hold_i      (hold_q),
        .replay_end_i(replay_end),
        .ev_i        (ev_valid_q && (ev_bank_q == BANK_W'(b))),
        .ev_row_i    (ev_row_q),
        .s2_row_i    (s2_row_q),
        .trig_o      (trig[b]),
        .merge_o     (merge[b]),
        .pair_o      (pair[b]),
        .vic_req_o   (vic_req_o[b]),
        .vic_row_o   (vic_row_o[b]),
        .vic_done_i  (vic_done_i[b]),
        .xref_req_o  (xref_req[b]),
        .xref_pop_i  (xref_pop[b]),
        .pend_o      (pend[b]),
        .act_cnt_o   (act_cnt[b])
    );
  end

  // Extra REF per rank: requested while a bank of the rank has a mode-1 head; a grant completes
  // the lowest-index such bank.
  for (genvar r = 0; r < NR; r++) begin : g_xref
    logic [BPR-1:0] req_r;
    logic [BPR-1:0] pop_r;

    assign req_r = xref_req[r*BPR+:BPR];

    always_comb begin
      pop_r = '0;
      for (int i = BPR - 1; i >= 0; i--) begin
        if (req_r[i]) pop_r = BPR'(1) << i;
      end
      pop_r &= {BPR{xref_done_i[r]}};
    end

    assign xref_pop[r*BPR+:BPR] = pop_r;
    assign xref_req_o[r] = |req_r;
    assign pend_o[r] = |pend[r*BPR+:BPR];
  end

  // ------------------------------------------------------------------------------------------
  // Status, counters, last aggressor, interrupt
  // ------------------------------------------------------------------------------------------
  logic trig_valid;  // a trigger in S2 (names of the verification signals in doc/units/rhm.rst)
  logic trig_merge;
  logic [BANK_W-1:0] trig_bank;
  logic [ROW_W-1:0] trig_row;
  logic [$clog2(NB+1)-1:0] pair_n;

  assign trig_valid = |trig;
  assign trig_merge = |merge;
  assign trig_bank  = s2_bank_q;
  assign trig_row   = s2_row_q;

  // The counters add the pulses one cycle later: the trigger comes at the end of S2, and a 32-bit
  // add behind it would not fit the cycle.
  logic trig_q;
  logic merge_q;
  logic [NB-1:0] pair_q;
  logic [NR-1:0] xref_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_q      <= 1'b0;
      merge_q     <= 1'b0;
      pair_q      <= '0;
      xref_done_q <= '0;
    end else begin
      trig_q      <= trig_valid;
      merge_q     <= trig_merge;
      pair_q      <= pair;
      xref_done_q <= xref_done_i;
    end
  end

  assign pair_n = $bits(pair_n)'($countones(pair_q));

  function automatic logic [31:0] sat_add(logic [31:0] v, logic [31:0] n);
    logic [32:0] s;
    s = {1'b0, v} + {1'b0, n};
    return s[32] ? '1 : s[31:0];
  endfunction

  logic alarm_q;
  logic [31:0] alarm_cnt_q;
  logic [31:0] merge_cnt_q;
  logic [31:0] vic_cnt_q;
  logic [NR-1:0][31:0] xref_cnt_q;
  logic last_valid_q;
  logic [ROW_W-1:0] last_row_q;
  logic [BANK_W-1:0] last_bank_q;
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_q      <= 1'b0;
      alarm_cnt_q  <= '0;
      merge_cnt_q  <= '0;
      vic_cnt_q    <= '0;
      xref_cnt_q   <= '0;
      last_valid_q <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (trig_valid) begin
        alarm_q <= 1'b1;
      end else if (rhm_i.alarm_clr) begin
        alarm_q <= 1'b0;
      end
      irq_q <= alarm_q && rhm_i.irq_en;
      if (cnt_clr_i) begin
        alarm_cnt_q  <= '0;
        merge_cnt_q  <= '0;
        vic_cnt_q    <= '0;
        xref_cnt_q   <= '0;
        last_valid_q <= 1'b0;
      end else begin
        alarm_cnt_q <= sat_add(alarm_cnt_q, 32'(trig_q));
        merge_cnt_q <= sat_add(merge_cnt_q, 32'(merge_q));
        vic_cnt_q   <= sat_add(vic_cnt_q, 32'(pair_n));
        for (int unsigned r = 0; r < NR; r++) begin
          xref_cnt_q[r] <= sat_add(xref_cnt_q[r], 32'(xref_done_q[r]));
        end
        if (trig_valid) begin
          last_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trig_valid) begin
      last_row_q  <= trig_row;
      last_bank_q <= trig_bank;
    end
  end

  localparam int unsigned LRANK_W = $bits(sts_o.last_rank);
  logic [LRANK_W-1:0] last_rank;
  if (NR > 1) begin : g_last_rank
    assign last_rank = LRANK_W'(last_bank_q[BANK_W-1:BG_W+BA_W]);
  end else begin : g_last_rank_one
    assign last_rank = '0;
  end

  always_comb begin
    sts_o = '0;
    sts_o.alarm = alarm_q;
    sts_o.irq = irq_q;
    sts_o.pend[NR-1:0] = pend_o;
    sts_o.alarm_cnt = alarm_cnt_q;
    sts_o.merge_cnt = merge_cnt_q;
    sts_o.vic_cnt = vic_cnt_q;
    for (int unsigned r = 0; r < NR; r++) begin
      sts_o.xref_cnt[r] = xref_cnt_q[r];
    end
    sts_o.last_valid = last_valid_q;
    sts_o.last_row[ROW_W-1:0] = last_row_q;
    sts_o.last_ba[BA_W-1:0] = last_bank_q[BA_W-1:0];
    sts_o.last_bg[BG_W-1:0] = last_bank_q[BA_W+:BG_W];
    sts_o.last_rank = last_rank;
    for (int unsigned b = 0; b < NB; b++) begin
      sts_o.act_cnt[b] = act_cnt[b];
    end
  end

  // csr_i carries every programmed value; this unit reads csr.dfi.parity_en and
  // csr.safety.alert_window. row_issue_i is read for valid, cmd, vic, bank and row.
  logic unused_inputs;
  assign unused_inputs = ^{csr_i, row_issue_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(trig))
  else $error("elb_rhm: two triggers in one cycle");
  a_trigger_in_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> s2_valid_q)
  else $error("elb_rhm: trigger without an event in S2");
  a_trigger_bank :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> trig[s2_bank_q])
  else $error("elb_rhm: trigger of another bank than the event's");
  // One grant completes one request of its rank; grants of two ranks in one cycle complete one
  // request each.
  for (genvar r = 0; r < NR; r++) begin : g_chk_xref
    a_xref_pop_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(xref_pop[r*BPR+:BPR]))
    else $error("elb_rhm: two extra REF requests of rank %0d completed by one REF", r);
  end
  a_xref_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) ((xref_done_i & ~xref_req_o) == '0))
  else $error("elb_rhm: extra REF granted without a request");
  a_event_act :
  assert property (@(posedge clk) disable iff (!rst_n) ev_act |-> ((row_issue_i.a >> ROW_W) == '0))
  else $error("elb_rhm: ACT row beyond the configured row bits");
`endif

endmodule : elb_rhm
