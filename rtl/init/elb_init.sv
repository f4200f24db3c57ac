// elb_init: DDR4 power-up and training sequencer: DFI init, reset, CKE, MRS, ZQCL, training.
// Function: on start_i: DFI initialization (dfi_init_start held until dfi_init_complete),
//   RESET_n low for csr.init.reset_cycles, RESET_n high for csr.init.cke_cycles, CKE high for the
//   populated ranks, tXPR (csr.tm.xpr), then per populated rank MRS to MR3, MR6, MR5, MR4, MR2,
//   MR1, MR0 with the values of csr.init.mr only, ZQCL per rank, (csr.safety.bist_en) the ECC boot
//   self-test of elb_ecc, then (csr.init.skip_training = 0, a step enabled) the training steps
//   of elb_init_train on every populated rank, then done_o and train_done_o together. The
//   command scheduler enforces tMRD, tMOD and tZQinit after these maintenance commands.
//   maint_stop_o holds every rank stopped until done. ref_en_o: refresh owed, from the last ZQCL
//   grant; ref_hold_o: no refresh between ZQCL and done outside the training refresh windows.
//   A start in DONE or ERROR (traffic stopped by software) first waits STOP_CYCLES in STOP, so
//   that granted refresh and power commands reach the pins before RESET_n falls, then sends PREA
//   to the populated ranks with a bank not closed (rank_closed_i) and waits STOP again, so that
//   the bank machines and the transaction scheduler know every bank closed when RESET_n falls;
//   its DFI handshake waits for dfi_init_complete to fall and rise again.
// Latency: start_i -> dfi_init_start_o 1 cycle (from DONE or ERROR STOP_CYCLES + 1); a wait of N
//   cycles lasts N + 1; an MRS or ZQCL takes its grant cycle; done_o rises the cycle after the
//   last ZQCL grant, the self-test's done or the training sequencer's pass.
// Handshakes: maint_valid_o / maint_ready_i valid/ready, payload stable until the grant; a
//   request is never withdrawn, a timeout included. Errors: a grant missing for
//   csr.init.timeout_cycles (0: none) or a training fault: flt_init_o pulse, ABORT (request held
//   until its grant), ERROR; a failed self-test: ERROR. dfi_init_complete: the INIT watchdog.
module elb_init
  import elb_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type maint_req_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NL = elb_pkg::num_lanes(CFG),
    localparam int unsigned TAP_W = elb_pkg::ELB_TAP_W,
    localparam int unsigned BURST_W = elb_pkg::burst_w(CFG)
) (
    // Clock and reset
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Programmed values and control
    input  elb_csr_t                                        csr_i,
    input  logic                                            start_i,
    output logic                                            busy_o,
    output logic                                            done_o,
    output logic                                            train_done_o,
    // Refresh obligation and training refresh windows (elb_refresh)
    output logic                                            ref_en_o,
    output logic                                            ref_hold_o,
    input  logic                                            ref_owed_i,
    input  logic                                            ref_busy_i,
    // DFI status interface
    output logic                                            dfi_init_start_o,
    input  logic                                            dfi_init_complete_i,
    // DRAM reset and clock enable levels (to the DFI interface)
    output logic                                            ctl_reset_n_o,
    output logic           [     NR-1:0]                    ctl_cke_o,
    // Maintenance port of the command scheduler
    output logic                                            maint_valid_o,
    output maint_req_t                                      maint_o,
    input  logic                                            maint_ready_i,
    output logic           [     NR-1:0]                    maint_stop_o,
    // Every bank of the rank closed, precharge complete (elb_bank_ctrl rank_closed_o)
    input  logic           [     NR-1:0]                    rank_closed_i,
    // ECC boot self-test (elb_ecc)
    output logic                                            bist_start_o,
    input  logic                                            bist_done_i,
    input  logic                                            bist_fail_i,
    // Fault pulse (ELB_FLT_INIT)
    output logic                                            flt_init_o,
    // CA parity alert sequence and uncorrectable stop (safety monitor); training in progress
    input  logic                                            alert_i,
    input  logic                                            safety_stop_i,
    output logic                                            training_o,
    // DFI training interface (subset) and PHY delay taps per rank and lane
    output logic           [     NL-1:0]                    dfi_wrlvl_en_o,
    output logic           [     NL-1:0]                    dfi_wrlvl_strobe_o,
    input  logic           [     NL-1:0]                    dfi_wrlvl_resp_i,
    output logic           [     NL-1:0]                    dfi_rdlvl_gate_en_o,
    output logic           [     NL-1:0]                    dfi_rdlvl_en_o,
    output logic           [     NR-1:0][NL-1:0][TAP_W-1:0] phy_wrlvl_delay_o,
    output logic           [     NR-1:0][NL-1:0][TAP_W-1:0] phy_rdgate_delay_o,
    output logic           [     NR-1:0][NL-1:0][TAP_W-1:0] phy_rdeye_delay_o,
    // MPR read bursts from the DFI read path
    input  logic                                            train_rd_valid_i,
    input  logic           [BURST_W-1:0]                    train_rd_data_i,
    // Training status and tap write-back (register block)
    output elb_train_sts_t                                  train_sts_o
);

  localparam int unsigned WAIT_W = 24;
  // STOP at a second start: ref_en_o and done_o fall in the cycle after the start, so the last
  // maintenance grant of the refresh or power unit is in the start cycle or the one after
  // (registered valids) and on the DFI pins two cycles after its grant (command scheduler,
  // "Timing model"). RESET_n and CKE hold their levels through STOP; 8 cycles leave margin for
  // the DFI output register.
  localparam int unsigned STOP_CYCLES = 8;
  localparam int unsigned TO_W = $bits(csr_i.init.timeout_cycles);
  localparam int unsigned RANK_W = idx_w(NR);
  localparam int unsigned MR_IDX_W = 3;
  localparam int unsigned BG_W = bg_w(CFG);
  localparam int unsigned ZQCL_A10 = 10;
  localparam int unsigned PREA_A10 = 10;

  if (!elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_init: configuration outside the supported bounds");
  end
  if (ELB_MR_COUNT != 7) begin : g_chk_mr
    $error("elb_init: the DDR4 order covers MR0 to MR6");
  end

  // MR programming order of the DDR4 standard, by position.
  function automatic logic [MR_IDX_W-1:0] mr_order(logic [MR_IDX_W-1:0] pos);
    case (pos)
      3'd0: return 3'd3;
      3'd1: return 3'd6;
      3'd2: return 3'd5;
      3'd3: return 3'd4;
      3'd4: return 3'd2;
      3'd5: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DFI_INIT,
    ST_RESET_LOW,
    ST_CKE_WAIT,
    ST_XPR,
    ST_MRS,
    ST_ZQCL,
    ST_BIST,
    ST_TRAIN,
    ST_ABORT,  // a timeout or training fail: the raised request held until its grant
    ST_DONE,
    ST_ERROR,
    ST_STOP,  // second start: wait until no granted command is still on its way to the pins
    ST_PREA  // second start: PREA to the ranks with a bank not closed (after STOP, then STOP)
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [WAIT_W-1:0] wait_q;
  logic [RANK_W-1:0] rank_q;
  logic [MR_IDX_W-1:0] pos_q;
  logic [NR-1:0] rank_en;
  logic wait_zero;
  logic timeout;
  logic granted;
  logic rank_last;
  logic rank_first_ok;
  logic [RANK_W-1:0] rank_first;
  logic [RANK_W-1:0] rank_next;
  logic entering;
  logic dfi_start_q;
  logic wait_fall_q;  // re-run: dfi_init_complete of the previous run not yet seen low
  logic train_run;  // training follows ZQCL and the self-test
  logic train_start_q;
  logic train_pass;
  logic train_fail;
  state_e after_zq;  // the state after the last ZQCL and the self-test
  state_e req_state;  // the state whose request the port shows (ABORT: the held one's)
  state_e held_q;  // ABORT: the state it was entered from (MRS, ZQCL, TRAIN or PREA)
  logic [NR-1:0] prea_cs_q;  // second start: the ranks of the PREA
  logic prea_done_q;  // second start: the PREA step is behind (granted or not needed)
  logic [NR-1:0] open_ranks;  // populated ranks with a bank not closed

  assign rank_en = csr_i.init.rank_en[NR-1:0];
  assign open_ranks = rank_en & ~rank_closed_i;
  assign wait_zero = (wait_q == '0);
  assign granted = maint_valid_o && maint_ready_i;
  assign train_run = !csr_i.init.skip_training
                  && (csr_i.train.wrlvl_en || csr_i.train.rdgate_en || csr_i.train.rdeye_en);
  assign after_zq = train_run ? ST_TRAIN : ST_DONE;

  // First populated rank, and the next populated rank after rank_q (rank_last: none left).
  always_comb begin
    rank_first_ok = 1'b0;
    rank_first = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_en[r]) begin
        rank_first_ok = 1'b1;
        rank_first = RANK_W'(r);
      end
    end
  end

  always_comb begin
    rank_last = 1'b1;
    rank_next = rank_q;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_en[r] && (RANK_W'(r) > rank_q)) begin
        rank_last = 1'b0;
        rank_next = RANK_W'(r);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_DFI_INIT;
        end
      end
      ST_DONE, ST_ERROR: begin
        if (start_i) begin
          state_d = ST_STOP;
        end
      end
      // A start after an uncorrectable stop (or any start with a bank left open): the bank
      // machines still have the banks open at the stop, and with ACT and column commands
      // stopped no PRE comes for a bank whose queued requests hit its row, so the MRS step would
      // wait for an idle rank forever. The PREA is granted under the command scheduler's rules
      // (tRAS, tRTP, write recovery) and seen by every unit that tracks open rows; the second
      // STOP puts it on the pins before the DFI handshake and RESET_n, which waits until the
      // bank machines have seen it and its tRP has elapsed.
      ST_STOP: begin
        if (wait_zero && (open_ranks == '0)) begin
          state_d = ST_DFI_INIT;
        end else if (wait_zero && !prea_done_q) begin
          state_d = ST_PREA;
        end
      end
      ST_PREA: begin
        if (granted) begin
          state_d = ST_STOP;
        end else if (timeout) begin
          state_d = ST_ABORT;
        end
      end
      ST_DFI_INIT: begin
        // No timeout: the safety monitor's INIT watchdog is the one detector of a late
        // dfi_init_complete.
        if (dfi_init_complete_i && dfi_start_q && !wait_fall_q) begin
          state_d = ST_RESET_LOW;
        end
      end
      ST_RESET_LOW: begin
        if (wait_zero) begin
          state_d = ST_CKE_WAIT;
        end
      end
      ST_CKE_WAIT: begin
        if (wait_zero) begin
          state_d = ST_XPR;
        end
      end
      ST_XPR: begin
        if (wait_zero) begin
          state_d = rank_first_ok ? ST_MRS : ST_DONE;
        end
      end
      ST_MRS: begin
        if (granted && (pos_q == 3'd6) && rank_last) begin
          state_d = ST_ZQCL;
        end else if (!granted && timeout) begin
          state_d = ST_ABORT;
        end
      end
      ST_ZQCL: begin
        if (granted && rank_last) begin
          state_d = csr_i.safety.bist_en ? ST_BIST : after_zq;
        end else if (!granted && timeout) begin
          state_d = ST_ABORT;
        end
      end
      ST_BIST: begin
        // The done level of an earlier run is ignored in the cycle of the start pulse.
        if (bist_done_i && !bist_start_o) begin
          state_d = bist_fail_i ? ST_ERROR : after_zq;
        end
      end
      ST_TRAIN: begin
        // The sequencer's pass or fail level of an earlier run is ignored with the start pulse;
        // its own timeouts end in its fail.
        if (train_pass && !train_start_q) begin
          state_d = ST_DONE;
        end else if (train_fail && !train_start_q) begin
          state_d = ST_ABORT;
        end
      end
      // The request raised at the timeout (valid/ready) is issued when granted; nothing
      // follows it. The training sequencer holds its own timed-out request the same way.
      ST_ABORT: begin
        if (!maint_valid_o || granted) begin
          state_d = ST_ERROR;
        end
      end
      default: state_d = ST_ERROR;
    endcase
  end

  assign entering = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // The state of the held request: rank, MR position and training request stay as they were.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= ST_IDLE;
    end else if (entering && (state_d == ST_ABORT)) begin
      held_q <= state_q;
    end
  end

  assign req_state = (state_q == ST_ABORT) ? held_q : state_q;

  // Second start: the PREA's ranks (held with the request) and the step done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prea_cs_q   <= '0;
      prea_done_q <= 1'b0;
    end else begin
      if (entering && (state_d == ST_STOP) && (state_q != ST_PREA)) begin
        prea_done_q <= 1'b0;
      end else if (granted && (state_q == ST_PREA)) begin
        prea_done_q <= 1'b1;
      end
      if (entering && (state_d == ST_PREA)) begin
        prea_cs_q <= open_ranks;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Wait counter: loaded when a waiting state is entered, counts down to zero.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (entering) begin
      case (state_d)
        ST_RESET_LOW: wait_q <= csr_i.init.reset_cycles;
        ST_CKE_WAIT: wait_q <= csr_i.init.cke_cycles;
        ST_XPR: wait_q <= WAIT_W'(csr_i.tm.xpr);
        ST_STOP: wait_q <= WAIT_W'(STOP_CYCLES - 1);
        default: wait_q <= '0;
      endcase
    end else if (!wait_zero) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // Timeout counter: reloaded from csr.init.timeout_cycles with every state and every granted
  // command; it expires that many cycles after the reload (0: off until the next reload).
  elb_init_tmo #(
      .W(TO_W)
  ) u_tmo (
      .clk      (clk),
      .rst_n    (rst_n),
      .reload_i (entering || granted),
      .value_i  (csr_i.init.timeout_cycles),
      .expired_o(timeout)
  );

  // ------------------------------------------------------------------------------------------
  // Rank and MR position: MRS walks the seven positions of one rank, then the next rank; ZQCL
  // walks the ranks again.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= '0;
      pos_q  <= '0;
    end else if (entering && ((state_d == ST_MRS) || (state_d == ST_ZQCL))) begin
      rank_q <= rank_first;
      pos_q  <= '0;
    end else if (granted && (state_q == ST_MRS)) begin
      if (pos_q == 3'd6) begin
        pos_q  <= '0;
        rank_q <= rank_next;
      end else begin
        pos_q <= pos_q + 1'b1;
      end
    end else if (granted && (state_q == ST_ZQCL)) begin
      rank_q <= rank_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  // DFI: dfi_init_start rises on entry and falls the cycle after dfi_init_complete is seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_start_q <= 1'b0;
    end else begin
      dfi_start_q <= (state_d == ST_DFI_INIT);
    end
  end

  assign dfi_init_start_o = dfi_start_q;

  // A re-run (start in DONE or ERROR) finds dfi_init_complete still high from the previous run
  // until the PHY answers the new dfi_init_start by lowering it; that stale level must not end
  // the handshake, or the power-up sequence would issue commands while the PHY initializes. Only
  // the first start after reset may pass on a level that is already high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_fall_q <= 1'b0;
    end else if (entering && (state_d == ST_DFI_INIT)) begin
      wait_fall_q <= (state_q != ST_IDLE);
    end else if (!dfi_init_complete_i) begin
      wait_fall_q <= 1'b0;
    end
  end

  // RESET_n is released at CKE_WAIT and stays high until the next start; CKE rises at XPR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_reset_n_o <= 1'b0;
      ctl_cke_o <= '0;
    end else begin
      case (state_d)
        ST_DFI_INIT, ST_RESET_LOW: begin
          ctl_reset_n_o <= 1'b0;
          ctl_cke_o <= '0;
        end
        ST_CKE_WAIT: begin
          ctl_reset_n_o <= 1'b1;
          ctl_cke_o <= '0;
        end
        ST_XPR, ST_MRS, ST_ZQCL, ST_BIST, ST_TRAIN, ST_ABORT, ST_DONE: begin
          ctl_reset_n_o <= 1'b1;
          ctl_cke_o <= rank_en;
        end
        default: begin
          ctl_reset_n_o <= ctl_reset_n_o;
          ctl_cke_o <= ctl_cke_o;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_o <= 1'b0;
      done_o <= 1'b0;
      ref_en_o <= 1'b0;
      maint_stop_o <= '1;
      flt_init_o <= 1'b0;
      bist_start_o <= 1'b0;
      train_start_q <= 1'b0;
      training_o <= 1'b0;
    end else begin
      busy_o <= !((state_d == ST_IDLE) || (state_d == ST_DONE) || (state_d == ST_ERROR));
      done_o <= (state_d == ST_DONE);
      // The DRAM owes refreshes from its ZQCL on: the states after the last ZQCL grant (ABORT
      // keeps the level it was entered with).
      ref_en_o <= (state_d inside {ST_BIST, ST_TRAIN, ST_DONE})
               || ((state_d == ST_ABORT) && ref_en_o);
      maint_stop_o <= (state_d == ST_DONE) ? '0 : '1;
      flt_init_o <= entering && (state_d == ST_ABORT);
      bist_start_o <= entering && (state_d == ST_BIST);
      train_start_q <= entering && (state_d == ST_TRAIN);
      training_o <= (state_d == ST_TRAIN);
    end
  end

  // DONE follows every enabled training step passing (or training skipped), so training-done is
  // the done level itself.
  assign train_done_o = done_o;

  // Between ZQCL and done the refresh unit waits for a window of the training sequencer, so that
  // no REF falls into write-leveling or MPR mode.
  logic train_ref_win;

  assign ref_hold_o = ref_en_o && !done_o && !train_ref_win;

  // ------------------------------------------------------------------------------------------
  // Training sequencer: its requests use this unit's maintenance port in TRAIN
  // ------------------------------------------------------------------------------------------
  logic train_valid;
  maint_req_t train_req;

  elb_init_train #(
      .CFG        (CFG),
      .maint_req_t(maint_req_t)
  ) u_train (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_i              (csr_i),
      .clear_i            (start_i && !busy_o),
      .start_i            (train_start_q),
      .ranks_i            (rank_en),
      .pass_o             (train_pass),
      .fail_o             (train_fail),
      .alert_i            (alert_i),
      .stop_i             (safety_stop_i),
      .ref_owed_i         (ref_owed_i),
      .ref_busy_i         (ref_busy_i),
      .ref_win_o          (train_ref_win),
      .maint_valid_o      (train_valid),
      .maint_o            (train_req),
      .maint_ready_i      (maint_ready_i && (req_state == ST_TRAIN)),
      .dfi_wrlvl_en_o     (dfi_wrlvl_en_o),
      .dfi_wrlvl_strobe_o (dfi_wrlvl_strobe_o),
      .dfi_wrlvl_resp_i   (dfi_wrlvl_resp_i),
      .dfi_rdlvl_gate_en_o(dfi_rdlvl_gate_en_o),
      .dfi_rdlvl_en_o     (dfi_rdlvl_en_o),
      .phy_wrlvl_delay_o  (phy_wrlvl_delay_o),
      .phy_rdgate_delay_o (phy_rdgate_delay_o),
      .phy_rdeye_delay_o  (phy_rdeye_delay_o),
      .train_rd_valid_i   (train_rd_valid_i),
      .train_rd_data_i    (train_rd_data_i),
      .sts_o              (train_sts_o)
  );

  // Maintenance request, decoded from registered state: stable while waiting for the grant.
  logic [MR_IDX_W-1:0] mr_num;

  assign mr_num = mr_order(pos_q);
  assign maint_valid_o = (req_state == ST_MRS) || (req_state == ST_ZQCL)
                      || (req_state == ST_PREA) || ((req_state == ST_TRAIN) && train_valid);

  always_comb begin
    maint_o = '0;
    maint_o.cs = NR'(1) << rank_q;
    if (req_state == ST_TRAIN) begin
      maint_o = train_req;
    end else if (req_state == ST_PREA) begin
      maint_o.cmd = ELB_CMD_PREA;
      maint_o.cs = prea_cs_q;
      maint_o.a[PREA_A10] = 1'b1;
    end else if (req_state == ST_ZQCL) begin
      maint_o.cmd = ELB_CMD_ZQCL;
      maint_o.a[ZQCL_A10] = 1'b1;
    end else begin
      // MR number on {BG0, BA1, BA0}; BG1 stays 0 (the DDR4 MR select).
      maint_o.cmd = ELB_CMD_MRS;
      maint_o.ba  = mr_num[1:0];
      maint_o.bg  = BG_W'(mr_num[2]);
      maint_o.a   = csr_i.init.mr[rank_q][mr_num];
    end
  end

  // csr_i carries every programmed value; this unit reads csr.init, csr.tm.xpr,
  // csr.safety.bist_en and csr.train only.
  logic unused_inputs;
  assign unused_inputs = ^csr_i;

`ifndef SYNTHESIS
  // Request waiting for its grant: held with its payload, a timeout included.
  logic maint_wait;
  assign maint_wait = maint_valid_o && !maint_ready_i;

  a_maint_hold :
  assert property (@(posedge clk) disable iff (!rst_n) maint_wait |=> maint_valid_o)
  else $error("elb_init: maintenance request dropped before its grant");
  a_maint_stable :
  assert property (@(posedge clk) disable iff (!rst_n) maint_wait |=> $stable(maint_o))
  else $error("elb_init: maintenance request changed before its grant");
  a_cs_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_valid_o && (req_state != ST_PREA)) |-> $onehot(
      maint_o.cs
  ))
  else $error("elb_init: maintenance request to more than one rank");
  a_prea_cs :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_valid_o && (req_state == ST_PREA)) |-> (maint_o.cs != '0))
  else $error("elb_init: PREA to no rank");
  // RESET_n falls only with no bank of a populated rank believed open (the PREA of a second
  // start has been seen by the bank machines).
  a_reset_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entering && (state_d == ST_DFI_INIT) && (state_q == ST_STOP)) |-> (open_ranks == '0))
  else $error("elb_init: RESET_n falls with a bank believed open");
  a_cs_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_valid_o |-> ((maint_o.cs & ~rank_en) == '0))
  else $error("elb_init: maintenance request to a rank that is not populated");
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |=> !start_i)
  else $error("elb_init: start_i longer than one cycle");
  a_flt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_init_o |=> !flt_init_o)
  else $error("elb_init: flt_init_o longer than one cycle");
  a_busy_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(busy_o && done_o))
  else $error("elb_init: busy and done together");
  a_dfi_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_init_start_o |-> (state_q == ST_DFI_INIT))
  else $error("elb_init: dfi_init_start outside the DFI initialization");
  // The only ways into ABORT are an expired grant timeout and a training fail, into ERROR
  // ABORT and a failed self-test; never the DFI initialization handshake.
  a_abort_on_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entering && (state_d == ST_ABORT)) |-> (((state_q inside {ST_MRS, ST_ZQCL, ST_PREA})
                                              && timeout)
                                             || (state_q == ST_TRAIN && train_fail)))
  else $error("elb_init: ABORT entered without a timeout or a training fail");
  a_error_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entering && (state_d == ST_ERROR)) |-> ((state_q == ST_ABORT)
                                             || (state_q == ST_BIST && bist_fail_i)))
  else $error("elb_init: ERROR entered without ABORT or a failed self-test");
  // STOP holds RESET_n and CKE and lasts STOP_CYCLES cycles, entered only from DONE or ERROR
  // and after the PREA of a second start.
  a_stop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (state_d == ST_STOP) |=> ($stable(
      ctl_reset_n_o
  ) && $stable(
      ctl_cke_o
  )))
  else $error("elb_init: RESET_n or CKE changed in STOP");
  a_stop_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entering && (state_d == ST_STOP)) |-> (state_q inside {ST_DONE, ST_ERROR, ST_PREA}))
  else $error("elb_init: STOP entered other than from DONE or ERROR");
  // ABORT leaves only once its held request is granted (or none is raised).
  a_abort_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == ST_ABORT) && maint_valid_o && !maint_ready_i) |=> (state_q == ST_ABORT))
  else $error("elb_init: ABORT left with its request not granted");
  // Training requests reach the port only in TRAIN (and held in ABORT entered from it).
  a_train_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid |-> (req_state == ST_TRAIN))
  else $error("elb_init: training request outside the training state");
  // A timeout of 0 never expires.
  a_timeout_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((entering || granted) && (csr_i.init.timeout_cycles == '0)) |=> !timeout)
  else $error("elb_init: timeout expired after a reload with 0");
`endif

endmodule : elb_init
