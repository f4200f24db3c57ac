// elb_refresh: refresh and ZQ unit: per-rank refresh with postponement and pull-in, ZQCS,
//   DFI controller-update windows and PHY update requests (doc/units/refresh.rst).
// Function: one elb_refresh_rank per rank keeps the owed count and flags; one sequencer issues
//   one operation at a time through the maintenance port ELB_MAINT_REFRESH: a normal refresh
//   waits for a write drain run to end, blocks ACTs to its rank and drains the writes until the
//   rank is idle or quiet (FLUSH_MAX cycles at most), stops the rank, requests PREA if a bank is
//   open, then REF; urgent refreshes, ZQCS, pull-ins and extra REFs (xref_req_i, activation
//   counting: owed count untouched, xref_done_o at the grant) start at the stop. Every REF
//   passes its rank's window limit (elb_refresh_rank); a REF handed back by the safety monitor
//   (ref_back_i) is owed again. elb_refresh_upd runs the update windows. Nothing is requested
//   for a rank in self-refresh. Refresh and ZQCS count from ref_en_i, update windows from
//   init_done_i; while ref_hold_i no operation starts (training, paced by ref_owed_o /
//   ref_busy_o). During an alert sequence (seq_i) only urgent refreshes and PHY updates start;
//   another operation whose request is not yet raised is given up. Bounds: doc/units/refresh.rst.
// Latency: a choice in IDLE starts its operation the next cycle; the stop decodes the state
//   register; each request is held from its state's first cycle to its grant.
// Handshakes: maint_valid_o / maint_ready_i valid/ready, payload stable until the grant; a new
//   initialization (ref_en_i falling) withdraws the request.
module elb_refresh
  import elb_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type maint_req_t = logic,
    parameter type col_issue_t = logic,
    localparam int unsigned NR = CFG.num_ranks
) (
    // Clock and reset
    input  logic                  clk,
    input  logic                  rst_n,
    // Programmed values and control
    input  elb_csr_t              csr_i,
    input  logic                  init_done_i,
    input  logic                  ref_en_i,
    input  logic                  ref_hold_i,
    output logic                  ref_owed_o,
    output logic                  ref_busy_o,
    input  logic                  cnt_clr_i,
    // Maintenance port of the command scheduler
    output logic                  maint_valid_o,
    output maint_req_t            maint_o,
    input  logic                  maint_ready_i,
    output logic         [NR-1:0] maint_stop_o,
    output logic         [NR-1:0] act_block_o,
    // Channel state
    input  logic         [NR-1:0] rank_idle_i,
    input  logic                  txn_empty_i,
    input  col_issue_t            col_issue_i,
    input  logic                  dfi_idle_i,
    // Write drain coordination with the transaction scheduler
    input  logic                  drain_run_i,
    output logic                  drain_req_o,
    // Power-state manager
    input  logic         [NR-1:0] rank_sr_i,
    // Safety monitor: a REF granted to rank r was not done by the device (one pulse per REF);
    // an alert sequence runs (from the cycle after its alert to its resume)
    input  logic         [NR-1:0] ref_back_i,
    input  logic                  seq_i,
    output logic         [NR-1:0] ref_due_o,
    // Safety monitor: a rank passed its refresh deadline (the DFI update timeouts are the safety
    // monitor's own watchdogs)
    output logic                  flt_ref_deadline_o,
    // DFI update interface
    output logic                  dfi_ctrlupd_req,
    input  logic                  dfi_ctrlupd_ack,
    input  logic                  dfi_phyupd_req,
    output logic                  dfi_phyupd_ack,
    // Status
    output elb_ref_sts_t          sts_o,
    // Activation counting: interval expiries (window time base), extra REF requests and grants
    output logic         [NR-1:0] refi_tick_o,
    input  logic         [NR-1:0] xref_req_i,
    output logic         [NR-1:0] xref_done_o
);

  localparam int unsigned RANK_W = idx_w(NR);
  localparam int unsigned NR_SHIFT = $clog2(NR);
  localparam int unsigned QUIET_CYCLES = 8;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned FLUSH_MAX = 4 * (CFG.rd_pool + CFG.wr_pool);
  localparam int unsigned FLUSH_W = $clog2(FLUSH_MAX + 1);
  localparam int unsigned PREA_A10 = 10;
  // Cycles every rank stays idle (no command granted, banks closed) before an update window
  // opens: covers a power-down entry already requested by the power manager, tCKE and its exit.
  localparam int unsigned UPD_SETTLE = 16;
  localparam int unsigned SETTLE_W = $clog2(UPD_SETTLE + 1);

  if (!elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_refresh: configuration outside the supported bounds");
  end
  if (NR > ELB_MAX_RANKS || (NR & (NR - 1)) != 0) begin : g_chk_ranks
    $error("elb_refresh: the rank count must be a power of two up to ELB_MAX_RANKS");
  end

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN_WAIT,
    S_FLUSH,
    S_STOP,
    S_PREA,
    S_CMD,
    S_UPD,
    S_UPD_PREA
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_d;
  logic [RANK_W-1:0] rank_q;
  logic [RANK_W-1:0] rank_d;
  logic zq_q;
  logic zq_d;
  logic xref_q;  // the operation is an extra REF
  logic xref_d;
  logic granted;
  logic [NR-1:0] xref_cmd_q;  // S_CMD of an extra REF, per rank (decoded from the next state)
  logic [NR-1:0] rank_en;
  logic run;

  assign rank_en = csr_i.init.rank_en[NR-1:0];
  assign run = ref_en_i && csr_i.maint.ref_en;
  assign granted = maint_valid_o && maint_ready_i;

  // ------------------------------------------------------------------------------------------
  // Per-rank bookkeeping
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] normal;
  logic [NR-1:0] urgent;
  logic [NR-1:0] pullin;
  logic [NR-1:0] zq_owed;
  logic [NR-1:0] deadline;
  logic [NR-1:0] flt_deadline;
  logic [NR-1:0] ref_gnt;
  logic [NR-1:0] zq_gnt;
  logic [NR-1:0][ELB_REF_OWED_W-1:0] owed;
  logic [NR-1:0][31:0] ref_cnt;
  logic [NR-1:0][31:0] postpone_cnt;
  logic [NR-1:0][31:0] pullin_cnt;

  // REF window limit of each rank (elb_refresh_rank): any REF, and pull-ins and extra REFs.
  logic [NR-1:0] ref_ok;
  logic [NR-1:0] opt_ok;

  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic [15:0] first_extra;

    // Rank r's first interval is longer by r / NR of an interval: the ranks' normal refreshes
    // come due apart (urgency is taken on the device's intervals, elb_refresh_rank).
    assign first_extra = 16'(r) * (csr_i.tm.refi >> NR_SHIFT);
    assign ref_gnt[r] = granted && (state_q == S_CMD) && !zq_q && !xref_q && (rank_q == RANK_W'(r));
    // The grant reaches xref_done_o through one gate: maint_ready_i comes late in the cycle.
    assign xref_done_o[r] = xref_cmd_q[r] && ref_en_i && maint_ready_i;
    assign zq_gnt[r] = granted && (state_q == S_CMD) && zq_q && (rank_q == RANK_W'(r));

    elb_refresh_rank u_rank (
        .clk            (clk),
        .rst_n          (rst_n),
        .run_i          (run && rank_en[r]),
        .sr_i           (rank_sr_i[r]),
        .cnt_clr_i      (cnt_clr_i),
        .refi_i         (csr_i.tm.refi),
        .first_extra_i  (first_extra),
        .postpone_i     (csr_i.maint.ref_postpone),
        .pullin_i       (csr_i.maint.ref_pullin),
        .pullin_idle_i  (csr_i.maint.ref_pullin_idle),
        .zqcs_interval_i(csr_i.maint.zqcs_interval),
        .rank_idle_i    (rank_idle_i[r]),
        .txn_empty_i    (txn_empty_i),
        .ref_gnt_i      (ref_gnt[r]),
        .ref_back_i     (ref_back_i[r]),
        .xref_gnt_i     (xref_done_o[r]),
        .zq_gnt_i       (zq_gnt[r]),
        .owed_o         (owed[r]),
        .normal_o       (normal[r]),
        .urgent_o       (urgent[r]),
        .pullin_o       (pullin[r]),
        .deadline_o     (deadline[r]),
        .zq_owed_o      (zq_owed[r]),
        .flt_deadline_o (flt_deadline[r]),
        .expire_o       (refi_tick_o[r]),
        .ref_ok_o       (ref_ok[r]),
        .opt_ok_o       (opt_ok[r]),
        .ref_cnt_o      (ref_cnt[r]),
        .postpone_cnt_o (postpone_cnt[r]),
        .pullin_cnt_o   (pullin_cnt[r])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Update windows
  // ------------------------------------------------------------------------------------------
  logic upd_want;
  logic upd_phy;
  logic upd_go;
  logic upd_active;
  logic upd_closing;
  logic upd_quiet;
  logic [15:0] ctrlupd_cnt;
  logic [15:0] phyupd_cnt;

  elb_refresh_upd u_upd (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_i             (init_done_i),
      .cnt_clr_i         (cnt_clr_i),
      .ctrlupd_interval_i(csr_i.maint.ctrlupd_interval),
      .ctrlupd_min_i     (csr_i.maint.ctrlupd_min),
      .ctrlupd_max_i     (csr_i.maint.ctrlupd_max),
      .want_o            (upd_want),
      .phy_o             (upd_phy),
      .go_i              (upd_go),
      .active_o          (upd_active),
      .closing_o         (upd_closing),
      .quiet_i           (upd_quiet),
      .dfi_ctrlupd_req   (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack   (dfi_ctrlupd_ack),
      .dfi_phyupd_req    (dfi_phyupd_req),
      .dfi_phyupd_ack    (dfi_phyupd_ack),
      .ctrlupd_cnt_o     (ctrlupd_cnt),
      .phyupd_cnt_o      (phyupd_cnt)
  );

  // Ranks not idle (populated, not in self-refresh), and those of them that still need the
  // update's PREA: one PREA per rank and update (a PREA itself keeps the rank busy for tRP).
  logic [NR-1:0] upd_busy;
  logic [NR-1:0] upd_open;
  logic [NR-1:0] upd_closed_q;
  logic upd_open_any;
  logic [RANK_W-1:0] upd_open_rank;

  assign upd_busy = rank_en & ~rank_idle_i & ~rank_sr_i;
  assign upd_open = upd_busy & ~upd_closed_q;
  assign upd_open_any = |upd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_closed_q <= '0;
    end else if ((state_q != S_UPD) && (state_q != S_UPD_PREA)) begin
      upd_closed_q <= '0;
    end else if ((state_q == S_UPD_PREA) && granted) begin
      upd_closed_q <= upd_closed_q | (NR'(1) << rank_q);
    end
  end
  logic [SETTLE_W-1:0] settle_q;
  logic settle_ok;

  assign settle_ok = (state_q == S_UPD) && upd_closing && (upd_busy == '0) && dfi_idle_i;
  assign upd_quiet = settle_ok && (settle_q == SETTLE_W'(UPD_SETTLE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settle_ok) begin
      settle_q <= '0;
    end else if (!upd_quiet) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_comb begin
    upd_open_rank = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (upd_open[r]) upd_open_rank = RANK_W'(r);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Choice of the next operation (lowest rank first within a class)
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] act_urgent;
  logic [NR-1:0] act_xref;
  logic [NR-1:0] act_zq;
  logic [NR-1:0] act_normal;
  logic [NR-1:0] act_pullin;
  logic [RANK_W-1:0] pick_urgent;
  logic [RANK_W-1:0] pick_xref;
  logic [RANK_W-1:0] pick_zq;
  logic [RANK_W-1:0] pick_normal;
  logic [RANK_W-1:0] pick_pullin;

  // The window limit is applied at the choice: the operation then runs to its grant (no other
  // REF of the rank in between, so the count it was chosen on still bounds it). During an alert
  // sequence only urgent refreshes start: the sequence shows this unit's requests in its
  // refresh windows only while a rank is at its limit, and an operation chosen for another
  // reason would be served there first (one operation at a time) and delay the urgent ones.
  logic opt_run;

  assign opt_run = !seq_i;
  assign act_urgent = urgent & ref_ok & ~rank_sr_i;
  assign act_xref = xref_req_i & opt_ok & rank_en & ~rank_sr_i & {NR{run && opt_run}};
  assign act_zq = zq_owed & ~rank_sr_i & {NR{opt_run}};
  assign act_normal = normal & ref_ok & ~rank_sr_i & {NR{opt_run}};
  assign act_pullin = pullin & opt_ok & ~rank_sr_i & {NR{opt_run}};

  always_comb begin
    pick_urgent = '0;
    pick_xref = '0;
    pick_zq = '0;
    pick_normal = '0;
    pick_pullin = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (act_urgent[r]) pick_urgent = RANK_W'(r);
      if (act_xref[r]) pick_xref = RANK_W'(r);
      if (act_zq[r]) pick_zq = RANK_W'(r);
      if (act_normal[r]) pick_normal = RANK_W'(r);
      if (act_pullin[r]) pick_pullin = RANK_W'(r);
    end
  end

  // Quiet test of the operation's rank: no column command to it for QUIET_CYCLES cycles.
  logic [QUIET_W-1:0] quiet_q;
  logic col_to_rank;
  logic quiet;

  if (NR > 1) begin : g_col_rank
    assign col_to_rank = col_issue_i.valid && (col_issue_i.req.addr.rank == rank_q);
  end else begin : g_col_one
    assign col_to_rank = col_issue_i.valid;
  end
  assign quiet = (quiet_q == QUIET_W'(QUIET_CYCLES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if ((state_q != S_FLUSH) || col_to_rank) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Flush limit: row hits that keep arriving for rows open in other banks of the rank can keep it
  // from ever falling quiet, and the ACT block would then hold back every row miss of the rank
  // until the refresh turned urgent (up to the postponement limit of intervals). FLUSH therefore
  // ends after FLUSH_MAX cycles at most: time for one column command of every pool entry at a
  // tCCD_L of up to four core cycles.
  logic [FLUSH_W-1:0] flush_q;
  logic flush_long;

  assign flush_long = (flush_q == FLUSH_W'(FLUSH_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else if (state_q != S_FLUSH) begin
      flush_q <= '0;
    end else if (!flush_long) begin
      flush_q <= flush_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------
  logic op_urgent;
  logic op_abandon;
  logic op_drop;

  assign op_urgent = act_urgent[rank_q] && !zq_q;
  // An operation other than an urgent refresh that an alert sequence finds before its request
  // is raised (RUN_WAIT, FLUSH, STOP) is given up, and the choice is made again among the
  // urgent refreshes; its ZQCS, refresh or extra-REF request stays owed. A raised request is
  // held until its grant (the command scheduler's valid/ready, also for a request the safety
  // monitor has not shown yet), so at most one such operation comes before the urgent ones.
  assign op_drop   = seq_i && (zq_q || xref_q || !urgent[rank_q]);
  // A normal refresh not yet requested gives way to a PHY update, to an urgent refresh of
  // another rank (which would otherwise wait for this rank's drain run) or to a rank state
  // change.
  logic other_urgent;

  assign other_urgent = (act_urgent & ~(NR'(1) << rank_q)) != '0;
  assign op_abandon = (upd_want && upd_phy) || other_urgent || !run || rank_sr_i[rank_q] || op_drop;

  always_comb begin
    state_d = state_q;
    rank_d = rank_q;
    zq_d = zq_q;
    xref_d = xref_q;
    upd_go = 1'b0;
    case (state_q)
      // While held (initialization between ZQCL and done, outside a training window) no
      // operation starts; the owed counts keep counting.
      S_IDLE: begin
        if (ref_hold_i) begin
          state_d = S_IDLE;
        end else if (upd_want && (upd_phy || ((act_urgent == '0) && opt_run))) begin
          upd_go  = 1'b1;
          state_d = S_UPD;
        end else if (act_urgent != '0) begin
          state_d = S_STOP;
          rank_d  = pick_urgent;
          zq_d    = 1'b0;
          xref_d  = 1'b0;
        end else if (act_xref != '0) begin
          state_d = S_STOP;
          rank_d  = pick_xref;
          zq_d    = 1'b0;
          xref_d  = 1'b1;
        end else if (act_zq != '0) begin
          state_d = S_STOP;
          rank_d  = pick_zq;
          zq_d    = 1'b1;
          xref_d  = 1'b0;
        end else if (act_normal != '0) begin
          state_d = S_RUN_WAIT;
          rank_d  = pick_normal;
          zq_d    = 1'b0;
          xref_d  = 1'b0;
        end else if (act_pullin != '0) begin
          state_d = S_STOP;
          rank_d  = pick_pullin;
          zq_d    = 1'b0;
          xref_d  = 1'b0;
        end
      end
      S_RUN_WAIT: begin
        if (op_abandon) begin
          state_d = S_IDLE;
        end else if (op_urgent) begin
          state_d = S_STOP;
        end else if (!drain_run_i || txn_empty_i || !init_done_i) begin
          // A drain forced by another unit (quiesce) may stay on with nothing left to drain.
          // Before init done (training after a recovery start) no queued write can issue, so a
          // drain run cannot end: the refresh does not wait for it.
          state_d = S_FLUSH;
        end
      end
      S_FLUSH: begin
        if (op_abandon) begin
          state_d = S_IDLE;
        end else if (op_urgent || rank_idle_i[rank_q] || quiet || flush_long) begin
          state_d = S_STOP;
        end
      end
      S_STOP: begin
        if (!run || rank_sr_i[rank_q] || op_drop) begin
          state_d = S_IDLE;
        end else begin
          state_d = rank_idle_i[rank_q] ? S_CMD : S_PREA;
        end
      end
      // A new initialization (ref_en_i falls) withdraws a request: RESET_n goes low.
      S_PREA: begin
        if (!ref_en_i) begin
          state_d = S_IDLE;
        end else if (granted) begin
          state_d = S_CMD;
        end
      end
      S_CMD: if (granted || !ref_en_i) state_d = S_IDLE;
      S_UPD: begin
        if (!upd_active) begin
          state_d = S_IDLE;
        end else if (upd_closing && upd_open_any) begin
          state_d = S_UPD_PREA;
          rank_d  = upd_open_rank;
        end
      end
      S_UPD_PREA: if (granted || !ref_en_i) state_d = S_UPD;
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      rank_q  <= '0;
      zq_q    <= 1'b0;
      xref_q  <= 1'b0;
      xref_cmd_q <= '0;
    end else begin
      state_q <= state_d;
      rank_q  <= rank_d;
      zq_q    <= zq_d;
      xref_q  <= xref_d;
      for (int unsigned r = 0; r < NR; r++) begin
        xref_cmd_q[r] <= (state_d == S_CMD) && xref_d && (rank_d == RANK_W'(r));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  logic op_stop;
  logic op_pend;
  logic op_busy;
  logic all_stop;

  assign op_stop  = (state_q == S_STOP) || (state_q == S_PREA) || (state_q == S_CMD);
  assign op_pend  = (state_q == S_RUN_WAIT) || (state_q == S_FLUSH);
  assign op_busy  = op_stop || op_pend;
  assign all_stop = (state_q == S_UPD) || (state_q == S_UPD_PREA);

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      maint_stop_o[r] = all_stop || (op_stop && (rank_q == RANK_W'(r)));
      // No block while waiting for a drain run to end: the run may need ACTs to this rank.
      act_block_o[r] = maint_stop_o[r] || ((state_q == S_FLUSH) && (rank_q == RANK_W'(r)));
      ref_due_o[r] = ((normal[r] || urgent[r] || zq_owed[r] || xref_req_i[r]) && !rank_sr_i[r])
                  || (op_busy && (rank_q == RANK_W'(r))) || upd_active;
    end
  end

  assign drain_req_o = (state_q == S_FLUSH);
  // For the training windows: a refresh is owed or urgent (opens a window), or an operation runs
  // or may start (keeps it open); both from registers.
  assign ref_owed_o = ((act_normal | act_urgent) != '0);
  assign ref_busy_o = (state_q != S_IDLE)
                   || ((act_urgent | act_xref | act_zq | act_normal | act_pullin) != '0);
  assign flt_ref_deadline_o = |flt_deadline;

  assign maint_valid_o = ref_en_i &&
                         ((state_q == S_PREA) || (state_q == S_CMD) || (state_q == S_UPD_PREA));

  always_comb begin
    maint_o = '0;
    maint_o.cs = NR'(1) << rank_q;
    if (state_q == S_CMD) begin
      maint_o.cmd = zq_q ? ELB_CMD_ZQCS : ELB_CMD_REF;
    end else begin
      maint_o.cmd = ELB_CMD_PREA;
      maint_o.a[PREA_A10] = 1'b1;
    end
  end

  always_comb begin
    sts_o = '0;
    for (int unsigned r = 0; r < NR; r++) begin
      sts_o.ref_cnt[r] = ref_cnt[r];
      sts_o.postpone_cnt[r] = postpone_cnt[r];
      sts_o.pullin_cnt[r] = pullin_cnt[r];
      sts_o.owed[r] = owed[r];
      sts_o.deadline[r] = deadline[r];
      sts_o.zqcs_owed[r] = zq_owed[r];
    end
    sts_o.ctrlupd_cnt = ctrlupd_cnt;
    sts_o.phyupd_cnt  = phyupd_cnt;
  end

  // csr_i carries every programmed value; this unit reads csr.maint, csr.tm.refi and
  // csr.init.rank_en. col_issue_i is read for its valid bit and rank only.
  logic unused_inputs;
  assign unused_inputs = ^{csr_i, col_issue_i};

`ifndef SYNTHESIS
  a_xref_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    xref_cmd_q == ((state_q == S_CMD && xref_q) ? (NR'(1) << rank_q) : '0))
  else $error("elb_refresh: extra-REF command decode differs from the state");

  logic maint_wait;
  assign maint_wait = maint_valid_o && !maint_ready_i && ref_en_i;

  // A request is held until its grant, except that a new initialization (ref_en_i falling)
  // withdraws it (the unit header's rule).
  a_maint_hold :
  assert property (@(posedge clk) disable iff (!rst_n) maint_wait |=> (maint_valid_o || !ref_en_i))
  else $error("elb_refresh: maintenance request dropped before its grant");
  a_maint_stable :
  assert property (@(posedge clk) disable iff (!rst_n) maint_wait |=> ($stable(
      maint_o
  ) || !ref_en_i))
  else $error("elb_refresh: maintenance request changed before its grant");
  // During an alert sequence no request is raised but an urgent refresh's (or an update's).
  logic op_rank_urgent;
  assign op_rank_urgent = urgent[rank_q];

  a_seq_urgent_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == S_STOP) && (state_d != S_IDLE) && seq_i) |-> (!zq_q && !xref_q && op_rank_urgent))
  else $error("elb_refresh: request other than an urgent refresh raised in an alert sequence");
  a_cs_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) maint_valid_o |-> $onehot(maint_o.cs))
  else $error("elb_refresh: maintenance request to more than one rank");
  a_cs_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_valid_o |-> ((maint_o.cs & ~rank_en) == '0))
  else $error("elb_refresh: maintenance request to a rank that is not populated");
  a_cs_awake :
  assert property (@(posedge clk) disable iff (!rst_n) (maint_valid_o && !$past(
      maint_valid_o
  )) |-> ((maint_o.cs & rank_sr_i) == '0))
  else $error("elb_refresh: maintenance request to a rank in self-refresh");
  a_stop_with_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_valid_o |-> ((maint_o.cs & ~maint_stop_o) == '0))
  else $error("elb_refresh: request to a rank that is not stopped");
  a_stop_in_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_ctrlupd_req || dfi_phyupd_ack) |-> (&maint_stop_o))
  else $error("elb_refresh: update window with a rank not stopped");
  a_ref_from_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_valid_o && (maint_o.cmd != ELB_CMD_PREA)) |-> (state_q == S_CMD))
  else $error("elb_refresh: REF or ZQCS outside the command state");
  a_go_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) upd_go |-> (state_q == S_IDLE))
  else $error("elb_refresh: update started during an operation");
  a_xref_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_valid_o && (state_q == S_CMD) && xref_q) |-> ((maint_o.cmd == ELB_CMD_REF)
      && xref_req_i[rank_q]))
  else $error("elb_refresh: extra REF without its request");
  // A REF is chosen only within its rank's window limit; an extra REF or a pull-in (a REF that
  // starts at the stop without being urgent) only within the limit kept for them.
  logic ref_chosen;
  assign ref_chosen = (state_q == S_IDLE) && (state_d != S_IDLE) && (state_d != S_UPD) && !zq_d;

  a_ref_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) ref_chosen |-> ref_ok[rank_d])
  else $error("elb_refresh: REF to rank %0d chosen beyond its window limit", rank_d);
  a_opt_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_chosen && (state_d == S_STOP) && (xref_d || !urgent[rank_d])) |-> opt_ok[rank_d])
  else $error("elb_refresh: pull-in or extra REF to rank %0d beyond its window limit", rank_d);
  a_flt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_ref_deadline_o |=> !flt_ref_deadline_o)
  else $error("elb_refresh: deadline pulse longer than one cycle");
`endif

endmodule : elb_refresh
