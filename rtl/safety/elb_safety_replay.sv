// elb_safety_replay: CA parity alert and write-CRC retry sequencer of the safety monitor
//   (doc/units/safety.rst, "Replay sequence", "Refresh window", "Retry sequence").
// Function: on alert_i stops issue, waits for ALERT_n high, an idle DFI interface, no DFI
//   update (upd_busy_i) and every rank awake with the power unit quiet (its commands shown in
//   the hold, lp_open_o); ends the hold in the capture (capture_o: kept REFs handed back) and a
//   wait while back_busy_i; then PREA (not in training) and MR5 per populated rank through the
//   maintenance port, the list replayed through the mux (ACT, column command with
//   auto-precharge; MRS as recorded, REF not sent), MR5 again with the retry on, the window,
//   release and resume (flt_ce_o, crc_ce_o). Before the PREA, each MR5 write and each replay
//   step it waits in ST_RFW while rfw_want_i (the refresh unit's requests shown, DFI updates
//   allowed); elsewhere up to the resume upd_hold_o holds the updates off. An alert restarts
//   it; past the limits, on the ALERT_n timeout, a lost read (rd_lost_i, in any state: the
//   DFI read path is flushed from the hold to the init start), a foreign ACT or power command,
//   or with replay_en = 0 it pulses flt_ue_o or crc_ue_o, releases with reads lost and stops
//   issue (stopped_o) until init_start_i and the release's end. Foreign requests shown before
//   the alert (foreign_pend_i) are waited for and their time covered (foreign_issue_i).
// Latency: alert_i in cycle a -> stop_o and upd_hold_o from a + 1 (registered state). Replayed
//   commands are registered (row_o, col_o valid for one cycle each).
// Handshakes: maintenance port valid/ready (valid and payload held until ready).
`include "elb_typedefs.svh"

module elb_safety_replay #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type entry_t = logic,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    parameter type maint_req_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    // The replay list: retention FIFO and replay buffer, each CFG.replay_depth entries.
    localparam int unsigned PTR_W = $clog2(2 * CFG.replay_depth),
    localparam int unsigned CNT_W = $clog2(2 * CFG.replay_depth + 1),
    localparam int unsigned RCNT_W = $clog2(CFG.replay_depth + 1)
) (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Register outputs (csr.tm, csr.safety, csr.init)
    input  elb_pkg::elb_csr_t              csr_i,
    // ALERT_n low on any phase (registered), DFI interface idle, software init start
    input  logic                           alert_i,
    // A pulse of the sequence classified as CA parity (elb_safety_alert)
    input  logic                           par_evt_i,
    // Write-CRC pulses ended (elb_safety_alert); write-CRC retry on
    input  logic              [       1:0] crc_evt_i,
    input  logic                           ret_on_i,
    input  logic                           rd_lost_i,
    input  logic                           foreign_pend_i,
    input  logic                           foreign_issue_i,
    input  logic                           rfw_want_i,
    // REFs handed back at the capture still on their way to the refresh unit
    input  logic                           back_busy_i,
    // A DFI update handshake runs (dfi_ctrlupd_req, dfi_ctrlupd_ack or dfi_phyupd_ack high)
    input  logic                           upd_busy_i,
    // Power unit: every rank active, no command requested, none granted in the last two cycles;
    // its requests are shown to the command scheduler while lp_open_o
    input  logic                           pwr_quiet_i,
    output logic                           lp_open_o,
    input  elb_pkg::elb_cmd_e              foreign_cmd_i,
    input  logic                           dfi_idle_i,
    input  logic                           init_start_i,
    input  logic                           train_i,
    // Replay buffer
    input  logic              [ CNT_W-1:0] rb_count_i,
    input  logic              [RCNT_W-1:0] rb_rd_pending_i,
    input  entry_t                         rb_entry_i,
    output logic              [ PTR_W-1:0] rb_idx_o,
    output logic                           rb_count_en_o,
    output logic                           rb_flush_o,
    output logic                           rb_flush_err_o,
    output logic                           rb_rd_chk_o,
    // The hold ends and the replay starts (the kept REFs are handed back then)
    output logic                           capture_o,
    // Issue stop (every rank) and maintenance port
    output logic                           stop_o,
    output logic                           maint_valid_o,
    output maint_req_t                     maint_o,
    input  logic                           maint_ready_i,
    // Replayed commands into the command mux
    output row_issue_t                     row_o,
    output col_issue_t                     col_o,
    output logic                           drive_o,
    // Refresh window: the refresh unit's requests may be shown to the command scheduler
    output logic                           rfw_o,
    // DFI update handshakes held off (to the DFI interface's idle for the refresh unit)
    output logic                           upd_hold_o,
    // Reads in flight to discard (DFI read path): the youngest rd_discard_o
    output logic              [       5:0] rd_discard_o,
    output logic                           rd_flush_o,
    // Fault pulses and status
    output logic                           flt_ce_o,
    output logic                           flt_ue_o,
    // Write-CRC retry: succeeded, passed its limit, a replay starts; the last retry's window
    output logic                           crc_ce_o,
    output logic                           crc_ue_o,
    output logic                           crc_retry_o,
    output logic              [      31:0] win_first_o,
    output logic              [      31:0] win_last_o,
    output logic                           active_o,
    output logic                           stopped_o,
    output logic              [       3:0] attempts_o,
    output logic              [       7:0] last_len_o
);

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned TMR_W = 16;
  localparam int unsigned HOLD_MIN = 3;  // stop to the last issued command on the DFI pins
  localparam int unsigned MR5 = 5;
  localparam int unsigned A10 = 10;

  typedef logic [TMR_W-1:0] tmr_t;

  typedef enum logic [3:0] {
    ST_IDLE,   // normal issue
    ST_HOLD,   // stopped: wait for ALERT_n high and the DFI interface idle
    ST_PREA,   // PREA through the maintenance port
    ST_MRS,    // MRS of MR5 per populated rank through the maintenance port
    ST_WAIT,   // timer after a maintenance command
    ST_ROW,    // replay step: row-slot command
    ST_COL,    // replay step: column command after tRCD
    ST_GAP,    // replay step: spacing to the next step
    ST_END,    // window and DFI drain after the last step
    ST_FLUSH,  // release the buffer, then resume
    ST_FAIL,   // uncorrectable: release with reads lost, issue stopped until init start
    ST_RFW     // refresh window before the PREA, an MR5 write or a replay step
  } state_e;

  if (CFG.replay_depth > 255) begin : g_chk_depth
    $error("elb_safety_replay: replay depth above the 8-bit status fields");
  end

  function automatic logic is_col(input elb_pkg::elb_cmd_e cmd);
    return cmd inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA, elb_pkg::ELB_CMD_WR,
                         elb_pkg::ELB_CMD_WRA};
  endfunction

  function automatic logic is_wr(input elb_pkg::elb_cmd_e cmd);
    return cmd inside {elb_pkg::ELB_CMD_WR, elb_pkg::ELB_CMD_WRA};
  endfunction

  function automatic logic [7:0] max2(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a : b;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Spacing after a replayed column command (registered: csr changes only when quiesced)
  // ------------------------------------------------------------------------------------------
  // The maximum of eleven timing fields as a balanced tree of four compare levels; a chain of
  // compares here was the slowest core_clk path of the design after synthesis.
  tmr_t gap_col_q;
  tmr_t gap_col;
  logic [4:0][7:0] gap_l1;
  logic [2:0][7:0] gap_l2;
  logic [7:0] gap_l3;

  always_comb begin
    gap_l1[0] = max2(csr_i.tm.rda_act, csr_i.tm.wra_act);
    gap_l1[1] = max2(csr_i.tm.rc, csr_i.tm.faw);
    gap_l1[2] = max2(csr_i.tm.rtw, csr_i.tm.wtr_l);
    gap_l1[3] = max2(csr_i.tm.ccd_l, csr_i.tm.rd_rd_rank);
    gap_l1[4] = max2(csr_i.tm.wr_wr_rank, csr_i.tm.rd_wr_rank);
    gap_l2[0] = max2(gap_l1[0], gap_l1[1]);
    gap_l2[1] = max2(gap_l1[2], gap_l1[3]);
    gap_l2[2] = max2(gap_l1[4], csr_i.tm.wr_rd_rank);
    gap_l3 = max2(gap_l2[0], gap_l2[1]);
    gap_col = tmr_t'(max2(gap_l3, gap_l2[2]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_col_q <= '1;
    end else begin
      gap_col_q <= gap_col;
    end
  end

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  state_e state_q;
  state_e state_d;
  state_e after_wait_q;  // state after ST_WAIT
  tmr_t tmr_q;
  tmr_t alert_cnt_q;
  logic [3:0] restarts_q;
  logic [3:0] attempts_q;
  logic in_replay_q;  // an alert now restarts the replay (steps after the stop)
  logic ue_q;  // the hold ends in the uncorrectable release
  logic alert_pend_q;  // alert seen while a maintenance request had to be held
  logic discard_all_q;  // an alert during the replay: every read in flight is a replayed one
  logic lost_q;  // the hold follows a lost read: flush the DFI read path
  logic fg_fail_q;  // a foreign power-down, self-refresh or ACT came during the sequence
  logic [PTR_W-1:0] idx_q;
  logic [CNT_W-1:0] len_q;
  logic [NR-1:0] ranks;
  logic [NR-1:0] mrs_rank_q;  // one-hot rank of the MR5 write
  logic post_q;  // the MR5 writes after the replay (write-CRC retry)
  logic [4:0] n_crc_q;  // write-CRC pulses of the sequence (saturating)
  logic [4:0] n_par_q;  // CA parity pulses of the sequence (saturating)
  logic [1:0] alert_lo_q;  // cycles since the qualified alert fell (saturating)
  logic classified;  // every pulse of the sequence has its class
  logic crc_over;  // more write-CRC pulses than CRC_CTRL.RETRY_MAX + 1
  logic par_over;  // more CA parity pulses than REPLAY_CTRL.RETRY_MAX + 1
  logic cnt_fail;  // retry on: a class passed its limit
  logic [7:0] win_end;  // the larger window at the end of a retry

  logic alert_tmo;
  logic restart;
  logic lost_new;
  logic lost_idle;  // a read lost in ST_IDLE, now or pending from ST_FLUSH
  logic lost_pend_q;  // a read lost in ST_FLUSH, taken in ST_IDLE
  logic start_pend_q;  // an init start while the uncorrectable release still runs
  logic replay_start;  // the hold ends in a replay (capture of the kept REFs)
  logic granted;
  logic tmr_done;
  logic last_step;
  logic [NR-1:0] mrs_next;

  assign ranks = csr_i.init.rank_en[NR-1:0];
  assign alert_tmo = alert_i && (csr_i.safety.alert_timeout != '0)
                  && (alert_cnt_q >= csr_i.safety.alert_timeout);
  assign granted = maint_valid_o && maint_ready_i;
  assign tmr_done = (tmr_q == '0);
  assign last_step = (CNT_W'(idx_q) + 1'b1 >= len_q);
  // A pulse's class comes one cycle after its end, registered in the counts one cycle later.
  assign classified = (alert_lo_q >= 2'd2);
  assign crc_over = (n_crc_q > (5'(csr_i.safety.crc_retry_max) + 5'd1));
  assign par_over = (n_par_q > (5'(csr_i.safety.retry_max) + 5'd1));
  assign cnt_fail = ret_on_i && (crc_over || par_over);
  assign win_end = max2(csr_i.safety.alert_window, csr_i.safety.crc_window);
  // Next populated rank above the current one (one-hot), zero when none.
  always_comb begin
    logic above;
    mrs_next = '0;
    above = 1'b0;
    for (int unsigned r = 0; r < NR; r++) begin
      if (above && ranks[r] && (mrs_next == '0)) mrs_next[r] = 1'b1;
      if (mrs_rank_q[r]) above = 1'b1;
    end
  end

  // An alert while the replay runs restarts it (past the restart limit the hold ends in the
  // uncorrectable release).
  assign restart   = in_replay_q && alert_i;
  // A read declared lost during a sequence (the first one is taken in ST_IDLE). In ST_FLUSH
  // the sequence has ended with the DFI interface idle and its buffer is being released: a loss
  // there is taken in ST_IDLE right after (lost_pend_q), so no release is cut short.
  assign lost_new  = rd_lost_i && !(state_q inside {ST_IDLE, ST_FLUSH, ST_FAIL});
  assign lost_idle = rd_lost_i || lost_pend_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: if (alert_i || lost_idle) state_d = ST_HOLD;
      // An update handshake that began before the hold took effect ends before the PREA: the
      // DFI command interface stays idle while it is acknowledged.
      ST_HOLD: begin
        if ((!alert_i || ue_q) && dfi_idle_i && (tmr_q == '0) && (!ret_on_i || ue_q || classified))
        begin
          // The replay starts: the wait before the PREA (during training, when no bank is
          // open, the first MR5 write) lets the hand-backs reach the refresh unit.
          // The uncorrectable stop waits for a foreign request shown before (its grant and
          // issue), so that no command issues once stopped.
          if (ue_q || fg_fail_q || cnt_fail) state_d = foreign_pend_i ? ST_HOLD : ST_FAIL;
          else if (!upd_busy_i && pwr_quiet_i) state_d = ST_WAIT;
        end
      end
      ST_PREA:
      if (granted) state_d = (alert_pend_q || alert_i || lost_q || lost_new) ? ST_HOLD : ST_WAIT;
      ST_MRS:
      if (granted) state_d = (alert_pend_q || alert_i || lost_q || lost_new) ? ST_HOLD : ST_WAIT;
      // The hold is on again from the first cycle here, so an update that began in the window
      // (or in its last cycle) shows on the pins before the wait ends, and ends first.
      // Before the PREA the wait also lets the REFs handed back at the capture reach the
      // refresh unit's counts, so rfw_want_i includes them when the window is decided. Until
      // the PREA every command went through the command scheduler, which keeps their timing, so
      // that window opens while the wait for a foreign command's time still runs.
      ST_WAIT:
      if (back_busy_i) begin
        state_d = ST_WAIT;
      end else if (tmr_done && (!(after_wait_q inside {ST_ROW, ST_END}) || !foreign_pend_i)) begin
        if (fg_fail_q) state_d = ST_HOLD;
        else if (rfw_want_i && (after_wait_q inside {ST_PREA, ST_MRS, ST_ROW})) state_d = ST_RFW;
        else if (!upd_busy_i) state_d = after_wait_q;
      end else if (rfw_want_i && (after_wait_q == ST_PREA) && !fg_fail_q) begin
        state_d = ST_RFW;
      end
      // The wait that follows covers the time of the commands granted here (the refresh unit's
      // PREA and REF) and makes sure none is still pending before the next step. The update
      // handshakes are not held off here: no replayed command's time runs, and the updater
      // closes the banks itself before its handshake.
      ST_RFW: if (!rfw_want_i && !foreign_pend_i) state_d = ST_WAIT;
      ST_ROW: state_d = is_col(rb_entry_i.cmd) ? ST_COL : ST_GAP;
      ST_COL: if (tmr_done) state_d = ST_GAP;
      // With the write-CRC retry the MR5 writes follow the last step.
      ST_GAP: begin
        if (tmr_done) begin
          state_d = last_step ? (ret_on_i ? ST_MRS : ST_END) : (rfw_want_i ? ST_RFW : ST_ROW);
        end
      end
      ST_END: if (tmr_done && dfi_idle_i) state_d = ST_FLUSH;
      ST_FLUSH: if (rb_count_i == '0) state_d = ST_IDLE;
      // The init start ends the stop once every entry is released (a start during the release
      // waits for its end, so no entry keeps its read's state past the start).
      ST_FAIL: if ((init_start_i || start_pend_q) && (rb_count_i == '0)) state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
    // A restart while the replay runs (a held maintenance request completes first). A read lost
    // in any state of a sequence ends it in the hold, which flushes the DFI read path (nothing
    // else would make the interface idle) and leaves for the uncorrectable release.
    if ((restart || lost_new) && !(state_q inside {ST_PREA, ST_MRS})) state_d = ST_HOLD;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Entry into the hold: mark the kind of alert and how the hold ends.
  logic enter_hold;

  assign enter_hold = (state_d == ST_HOLD) && (state_q != ST_HOLD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_q <= 1'b0;
      lost_q <= 1'b0;
      discard_all_q <= 1'b0;
      restarts_q <= '0;
      attempts_q <= '0;
      in_replay_q <= 1'b0;
      alert_pend_q <= 1'b0;
    end else begin
      if (state_q == ST_IDLE && (alert_i || lost_idle)) begin
        ue_q <= !csr_i.safety.replay_en || lost_idle;
        lost_q <= lost_idle;
        discard_all_q <= 1'b0;
        restarts_q <= '0;
        attempts_q <= '0;
      end else if (enter_hold) begin
        // With the write-CRC retry the limits are per class, decided at the end of the hold.
        ue_q <= ue_q || fg_fail_q || (!ret_on_i && (restarts_q >= csr_i.safety.retry_max));
        discard_all_q <= 1'b1;
        restarts_q <= restarts_q + 1'b1;
      end else if (alert_tmo) begin
        ue_q <= 1'b1;
      end
      if (lost_new) begin
        ue_q   <= 1'b1;
        lost_q <= 1'b1;
      end
      if (replay_start) begin
        attempts_q <= attempts_q + 1'b1;
      end
      in_replay_q <= (state_d inside {ST_PREA, ST_MRS, ST_WAIT, ST_RFW, ST_ROW, ST_COL, ST_GAP,
                                      ST_END});
      if (state_q inside {ST_PREA, ST_MRS}) begin
        alert_pend_q <= (alert_pend_q || alert_i) && !granted;
      end else begin
        alert_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_pend_q  <= 1'b0;
      start_pend_q <= 1'b0;
    end else begin
      if (state_q == ST_IDLE) begin
        lost_pend_q <= 1'b0;
      end else if ((state_q == ST_FLUSH) && rd_lost_i) begin
        lost_pend_q <= 1'b1;
      end
      start_pend_q <= (state_q == ST_FAIL) && (state_d == ST_FAIL) &&
          (init_start_i || start_pend_q);
    end
  end

  // Foreign maintenance commands granted during the sequence (requests presented before the
  // alert): the time they need before the replayed commands, or the uncorrectable path.
  tmr_t fg_gap;
  tmr_t fg_wait;
  logic fg_bad;

  assign fg_wait = fg_gap + tmr_t'(csr_i.tm.rp) + tmr_t'(csr_i.tm.mod) + tmr_t'(6);

  always_comb begin
    fg_gap = '0;
    fg_bad = 1'b0;
    case (foreign_cmd_i)
      elb_pkg::ELB_CMD_REF: fg_gap = tmr_t'(csr_i.tm.rfc);
      elb_pkg::ELB_CMD_ZQCS: fg_gap = tmr_t'(csr_i.tm.zqcs);
      elb_pkg::ELB_CMD_ZQCL: fg_gap = tmr_t'(csr_i.tm.zqoper);
      elb_pkg::ELB_CMD_MRS: fg_gap = tmr_t'(csr_i.tm.mod);
      elb_pkg::ELB_CMD_PRE, elb_pkg::ELB_CMD_PREA: fg_gap = tmr_t'(csr_i.tm.rp);
      // The power unit's exits and entries are shown only in the hold (lp_open_o); the PREA
      // that follows goes through the command scheduler, which keeps tCKE, tXP and tXS.
      elb_pkg::ELB_CMD_PDE, elb_pkg::ELB_CMD_PDX, elb_pkg::ELB_CMD_SRE, elb_pkg::ELB_CMD_SRX:
      fg_bad = (state_q != ST_HOLD);
      // The training MPR read: its burst goes to the training sequencer, which drops it.
      elb_pkg::ELB_CMD_RD: fg_gap = '0;
      default: fg_bad = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fg_fail_q <= 1'b0;
    end else if (state_q == ST_IDLE) begin
      fg_fail_q <= 1'b0;
    end else if (foreign_issue_i && fg_bad) begin
      fg_fail_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Timer, step index, MR5 rank
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_q <= '0;
      after_wait_q <= ST_IDLE;
      idx_q <= '0;
      len_q <= '0;
      mrs_rank_q <= '0;
      post_q <= 1'b0;
    end else begin
      if (!tmr_done) tmr_q <= tmr_q - 1'b1;
      case (state_q)
        ST_IDLE: begin
          if (state_d == ST_HOLD) tmr_q <= tmr_t'(HOLD_MIN);
        end
        ST_HOLD: begin
          idx_q <= '0;
          len_q <= rb_count_i;
          mrs_rank_q <= ranks & ~(ranks - NR'(1));
          post_q <= 1'b0;
          after_wait_q <= train_i ? ST_MRS : ST_PREA;
        end
        ST_PREA: begin
          if (granted) begin
            // tRP after the PREA, plus its issue cycle and the maintenance gap of 2 cycles.
            tmr_q <= tmr_t'(csr_i.tm.rp) + tmr_t'(3);
            after_wait_q <= ST_MRS;
          end
        end
        ST_MRS: begin
          if (granted) begin
            tmr_q <= tmr_t'(csr_i.tm.mod) + tmr_t'(3);
            // The last MR5 write after a retry's replay: the end waits the larger window too.
            if (post_q && (mrs_next == '0) &&
                (tmr_t'(win_end) + tmr_t'(HOLD_MIN) > tmr_t'(csr_i.tm.mod) + tmr_t'(3))) begin
              tmr_q <= tmr_t'(win_end) + tmr_t'(HOLD_MIN);
            end
            mrs_rank_q <= mrs_next;
            after_wait_q <= (mrs_next != '0) ? ST_MRS :
                ((post_q || (len_q == '0)) ? ST_END : ST_ROW);
          end
        end
        ST_ROW: begin
          // A REF entry is not sent (the refresh unit issues the REF again): no gap after it.
          if (is_col(rb_entry_i.cmd)) begin
            tmr_q <= tmr_t'(csr_i.tm.rcd);
          end else if (rb_entry_i.cmd == elb_pkg::ELB_CMD_REF) begin
            tmr_q <= '0;
          end else begin
            tmr_q <= tmr_t'(csr_i.tm.mod) + tmr_t'(csr_i.tm.mrd);
          end
        end
        ST_COL: begin
          if (tmr_done) tmr_q <= gap_col_q;
        end
        ST_GAP: begin
          if (tmr_done) begin
            if (last_step && ret_on_i) begin
              mrs_rank_q <= ranks & ~(ranks - NR'(1));
              post_q <= 1'b1;
            end else if (last_step) begin
              tmr_q <= tmr_t'(csr_i.safety.alert_window) + tmr_t'(HOLD_MIN);
            end else begin
              idx_q <= idx_q + 1'b1;
              after_wait_q <= ST_ROW;
            end
          end
        end
        default: ;
      endcase
      if (enter_hold && state_q != ST_IDLE) begin
        tmr_q  <= tmr_t'(HOLD_MIN);
        post_q <= 1'b0;
      end
      // A foreign command granted while waiting: the wait covers its time too, on top of any
      // wait this unit's own PREA or MRS may load in the same cycle.
      if (foreign_issue_i && (state_q inside {ST_PREA, ST_MRS, ST_WAIT, ST_RFW})
          && (tmr_q < fg_wait)) begin
        tmr_q <= fg_wait;
      end
    end
  end

  // Pulses of the sequence per class (the one that starts it included) and the time since the
  // qualified alert fell, for the write-CRC retry's limits.
  function automatic logic [4:0] sat_add(input logic [4:0] a, input logic [1:0] b);
    return (6'(a) + 6'(b) > 6'd31) ? 5'd31 : 5'(a + 5'(b));
  endfunction

  logic [1:0] crc_n;

  assign crc_n = 2'(crc_evt_i[0]) + 2'(crc_evt_i[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_crc_q <= '0;
      n_par_q <= '0;
      alert_lo_q <= '0;
    end else begin
      if (state_q == ST_IDLE) begin
        n_crc_q <= 5'(crc_n);
        n_par_q <= 5'(par_evt_i);
      end else begin
        n_crc_q <= sat_add(n_crc_q, crc_n);
        n_par_q <= sat_add(n_par_q, 2'(par_evt_i));
      end
      if (alert_i) begin
        alert_lo_q <= '0;
      end else if (alert_lo_q != '1) begin
        alert_lo_q <= alert_lo_q + 1'b1;
      end
    end
  end

  // ALERT_n low time for the timeout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_cnt_q <= '0;
    end else if (!alert_i) begin
      alert_cnt_q <= '0;
    end else if (alert_cnt_q != '1) begin
      alert_cnt_q <= alert_cnt_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Maintenance port: PREA, then MR5 per populated rank
  // ------------------------------------------------------------------------------------------
  always_comb begin
    maint_o = '0;
    maint_valid_o = (state_q == ST_PREA) || (state_q == ST_MRS);
    if (state_q == ST_PREA) begin
      maint_o.cmd = elb_pkg::ELB_CMD_PREA;
      maint_o.cs = ranks;
      maint_o.a[A10] = 1'b1;
    end else begin
      maint_o.cmd = elb_pkg::ELB_CMD_MRS;
      maint_o.cs  = mrs_rank_q;
      maint_o.ba  = ELB_BA_W'(MR5 & 3);
      maint_o.bg  = ELB_BG_W'(MR5 >> 2);
      for (int unsigned r = 0; r < NR; r++) begin
        if (mrs_rank_q[r]) maint_o.a = csr_i.init.mr[r][MR5];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Replayed commands (registered)
  // ------------------------------------------------------------------------------------------
  row_issue_t row_q;
  col_issue_t col_q;
  logic [ELB_RANK_W-1:0] e_rank;

  always_comb begin
    e_rank = '0;
    for (int r = int'(NR) - 1; r >= 0; r--) begin
      if (rb_entry_i.cs[r]) e_rank = ELB_RANK_W'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      col_q <= '0;
    end else begin
      row_q <= '0;
      col_q <= '0;
      // No replayed command follows a lost read (the DFI read path is flushed from the hold).
      if ((state_q == ST_ROW) && (rb_entry_i.cmd != elb_pkg::ELB_CMD_REF) && !lost_new) begin
        row_q.valid <= 1'b1;
        row_q.maint <= 1'b1;
        row_q.cs <= rb_entry_i.cs;
        row_q.bg <= rb_entry_i.bg;
        row_q.ba <= rb_entry_i.ba;
        row_q.bank <= ELB_BANK_W'({e_rank, rb_entry_i.bg, rb_entry_i.ba});
        row_q.a <= rb_entry_i.a;
        row_q.cmd <= is_col(rb_entry_i.cmd) ? elb_pkg::ELB_CMD_ACT : rb_entry_i.cmd;
      end
      if (state_q == ST_COL && tmr_done && !lost_new) begin
        col_q.valid <= 1'b1;
        col_q.cmd <= is_wr(rb_entry_i.cmd) ? elb_pkg::ELB_CMD_WRA : elb_pkg::ELB_CMD_RDA;
        col_q.req.write <= is_wr(rb_entry_i.cmd);
        col_q.req.src <= rb_entry_i.src;
        col_q.req.port <= rb_entry_i.port;
        col_q.req.buf_idx <= rb_entry_i.buf_idx;
        col_q.req.addr.rank <= e_rank;
        col_q.req.addr.bg <= rb_entry_i.bg;
        col_q.req.addr.ba <= rb_entry_i.ba;
        col_q.req.addr.row <= rb_entry_i.a[ELB_ROW_W-1:0];
        col_q.req.addr.col <= rb_entry_i.col;
      end
    end
  end

  assign row_o = row_q;
  assign col_o = col_q;
  // The mux takes the replayed commands from the first replay step to the end of the drain.
  assign drive_o = in_replay_q;
  assign rfw_o = (state_q == ST_RFW);
  // From the stop to the resume the DFI update handshakes are held off, except in the refresh
  // window (nothing replayed in flight; the updater closes the banks) and in the uncorrectable
  // stop (no command issues).
  assign upd_hold_o = !(state_q inside {ST_IDLE, ST_RFW, ST_FAIL});

  // ------------------------------------------------------------------------------------------
  // Buffer control, stop, discard, faults, status
  // ------------------------------------------------------------------------------------------
  logic stop_q;
  logic ce_q;
  logic par_seen_q;  // a pulse of this sequence was classified as CA parity

  // A sequence of write-CRC pulses only ends without CA_PAR_CE (they report WRITE_CRC).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_seen_q <= 1'b0;
    end else if (state_q == ST_IDLE) begin
      par_seen_q <= par_evt_i;
    end else if (par_evt_i) begin
      par_seen_q <= 1'b1;
    end
  end
  logic ue_pulse_q;
  logic crc_ce_q;
  logic crc_ue_q;
  logic crc_retry_q;
  logic [7:0] last_len_q;
  logic to_fail;
  logic crc_fail;  // the retry's failure is write CRC's alone

  assign to_fail = (state_q == ST_HOLD) && (state_d == ST_FAIL);
  assign crc_fail = ret_on_i && crc_over;
  assign replay_start = (state_q == ST_HOLD) && (state_d == ST_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
      ce_q <= 1'b0;
      ue_pulse_q <= 1'b0;
      crc_ce_q <= 1'b0;
      crc_ue_q <= 1'b0;
      crc_retry_q <= 1'b0;
      last_len_q <= '0;
    end else begin
      stop_q <= (state_d != ST_IDLE);
      ce_q <= (state_q == ST_FLUSH) && (state_d == ST_IDLE) && (par_seen_q || par_evt_i);
      ue_pulse_q <= to_fail && (!crc_fail || par_over || ue_q || fg_fail_q);
      crc_ce_q <= ret_on_i && (state_q == ST_FLUSH) && (state_d == ST_IDLE) &&
          ((n_crc_q != '0) || (crc_n != '0));
      crc_ue_q <= to_fail && crc_fail;
      crc_retry_q <= replay_start && ret_on_i && (n_crc_q != '0);
      if (replay_start && !train_i) last_len_q <= 8'(rb_count_i);
    end
  end

  // The last retry's window: first and last write re-issued by the replays of the last sequence
  // with a write-CRC pulse (every replay of a sequence re-issues the same list from its head).
  logic cap_q;
  logic cap_first_q;
  logic [31:0] win_first_q;
  logic [31:0] win_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= 1'b0;
      cap_first_q <= 1'b0;
      win_first_q <= '0;
      win_last_q <= '0;
    end else begin
      if (state_q == ST_IDLE) begin
        cap_q <= 1'b0;
      end else if (replay_start && ret_on_i && (n_crc_q != '0) && !cap_q) begin
        cap_q <= 1'b1;
        cap_first_q <= 1'b1;
        win_first_q <= '0;
        win_last_q <= '0;
      end
      if (cap_q && col_q.valid && col_q.req.write) begin
        if (cap_first_q) win_first_q <= 32'(col_q.req.addr);
        cap_first_q <= 1'b0;
        win_last_q  <= 32'(col_q.req.addr);
      end
    end
  end

  assign stop_o = stop_q;
  assign rb_idx_o = idx_q;
  assign rb_count_en_o = (state_q == ST_IDLE);
  assign rb_flush_o = (state_q == ST_FLUSH) || (state_q == ST_FAIL);
  assign rb_flush_err_o = (state_q == ST_FAIL);
  assign rb_rd_chk_o = (state_q == ST_ROW);
  assign capture_o = replay_start;
  assign rd_discard_o = (state_q != ST_HOLD) ? '0 : discard_all_q ? '1 : 6'(rb_rd_pending_i);
  // The flush lasts from the hold to the init start: data of reads still inside the PHY's read
  // latency when the interface shows idle is dropped too.
  assign rd_flush_o = lost_q && (state_q inside {ST_HOLD, ST_FAIL});
  assign flt_ce_o = ce_q;
  assign flt_ue_o = ue_pulse_q;
  assign crc_ce_o = crc_ce_q;
  assign crc_ue_o = crc_ue_q;
  assign crc_retry_o = crc_retry_q;
  assign win_first_o = win_first_q;
  assign win_last_o = win_last_q;
  assign active_o = (state_q != ST_IDLE) && (state_q != ST_FAIL);
  assign lp_open_o = (state_q == ST_HOLD);
  assign stopped_o = (state_q == ST_FAIL);
  assign attempts_o = attempts_q;
  assign last_len_o = last_len_q;

  // Register fields the sequencer does not use.
  logic unused_csr;
  assign unused_csr = ^csr_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_maint_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_valid_o && !maint_ready_i) |=> (maint_valid_o && $stable(
      maint_o
  )))
  else $error("elb_safety_replay: maintenance request dropped or changed before its grant");
  a_stop_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) (row_q.valid || col_q.valid) |-> stop_q)
  else $error("elb_safety_replay: replayed command without the issue stop");
  a_no_ref_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_q.valid |-> (row_q.cmd != elb_pkg::ELB_CMD_REF))
  else $error("elb_safety_replay: REF replayed (the refresh unit issues it again)");
  a_no_req_in_handback :
  assert property (@(posedge clk) disable iff (!rst_n) maint_valid_o |-> !back_busy_i)
  else $error("elb_safety_replay: PREA or MRS requested while handed-back REFs still pulse");
  a_no_replay_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lost_q && (state_q inside {ST_HOLD, ST_FAIL})) |-> !(row_q.valid || col_q.valid) || $past(
      state_q != ST_HOLD && state_q != ST_FAIL
  ))
  else $error("elb_safety_replay: replayed command after a lost read");
  a_one_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_q.valid && col_q.valid))
  else $error("elb_safety_replay: row and column command replayed in one cycle");
`endif

endmodule : elb_safety_replay
