// tb_safety_alert: unit test of the CA parity alert sequencer elb_safety_replay in dashcam_lite
// (doc/units/safety.rst, "Replay sequence", "Refresh hand-back", "Refresh window", "Contracts
// with other units" and, for a lost read, "Watchdogs and handshake timeouts"), written from that
// specification. A replay buffer model of random column and REF entries, random timing fields,
// a random grant delay on the maintenance port and a foreign REF of the refresh unit granted
// during the wait after the PREA. Checks, in every core cycle from the release of reset:
// - no mux drive, stop, activity, request or command before the first alert;
// - stop from the cycle after the alert until the resume;
// - PREA to the populated ranks; the MR5 write at least tm.rp + 3 cycles after the PREA grant
//   and at least tRFC + tRP + tMOD + 6 cycles after the foreign REF; the first replayed command
//   at least tm.mod + 3 cycles after the MRS grant;
// - every column entry replayed in order: ACT of its bank and row, the column command with
//   auto-precharge tm.rcd + 1 cycles later, the next step gap_col + 2 cycles after it; a REF
//   entry sends nothing and puts the next step 2 cycles later (the refresh unit issues the REF
//   again); no REF replayed; the mux driven while replayed commands are shown; one capture
//   pulse per sequence that goes on from its wait (step 2) to a replay, on first sequences,
//   restarts and in training, none on the uncorrectable path; each capture after the alert has
//   ended and no later than the sequence's first request (PREA, in training the MR5 write);
// - one CA_PAR_CE pulse, the buffer released one entry per cycle, the stop falling, one attempt
//   and the replayed length in the status;
// - the refresh window (rfw_o) opens only while rfw_want_i, stays open while rfw_want_i or
//   foreign_pend_i, shows no request of the sequence and no replayed command; no window and no
//   request while the hand-back pulses (back_busy_i) run;
// - with REPLAY_CTRL.EN = 0 a second alert ends in CA_PAR_UE, the release with the reads lost,
//   issue stopped until the init start;
// - with RETRY_MAX = 1 an alert in the first replay restarts it from the PREA and the buffer's
//   head, one in the second ends in CA_PAR_UE, reads lost; in training no PREA, MR5 first;
// - a lost read (rd_lost_i) in the wait after the PREA, in a replay step, in the wait after the
//   last step, and while the PREA or the MR5 write request waits for its grant, with the DFI
//   interface busy until rd_flush_o: the sequence ends in the hold (a raised request held
//   unchanged until its grant, no request or replayed command after it), rd_flush_o, one
//   CA_PAR_UE once the interface is idle, the buffer released with its reads lost, no capture,
//   issue stopped (stopped_o) until the init start, which ends it;
// - the first refresh window, after the capture and before the PREA: with rfw_want_i high at
//   the capture, or raised only in the last hand-back cycle, and back_busy_i high for 2 to 7
//   cycles after the capture, no window or request while back_busy_i, the window open within the
//   hand-back wait (1 + K cycles) even while the wait for a foreign REF issued in the hold runs,
//   a REF of the refresh unit issued in it, the PREA requested only after the window has closed
//   and tRFC + tRP + tMOD + 6 cycles after each foreign REF; with no refresh wanted, no window
//   and the PREA after the hand-back wait; each sequence then runs to CA_PAR_CE.
// Reads +SEED=<n>; a cycle watchdog fails a hang; after a failed phase that leaves the sequencer
// busy, a reset brings it back for the next phase; ends with one PASS or FAIL line.
`include "elb_typedefs.svh"

module tb_safety_alert;
  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_DASHCAM_LITE;
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned DEPTH = CFG.replay_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned MAX_CYCLES = 60000;
  localparam int unsigned MR5 = 5;

  `ELB_TYPEDEFS(CFG)

  typedef struct packed {
    elb_pkg::elb_cmd_e cmd;
    logic [NR-1:0] cs;
    logic [ELB_BG_W-1:0] bg;
    logic [ELB_BA_W-1:0] ba;
    logic [elb_pkg::ELB_DFI_ADDR_W-1:0] a;
    logic [ELB_GCOL_W-1:0] col;
    elb_pkg::elb_src_e src;
    logic [ELB_PORT_W-1:0] port;
    logic [ELB_BUF_W-1:0] buf_idx;
  } entry_t;

  // ----------------------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  elb_pkg::elb_csr_t csr;
  logic alert;
  logic foreign_pend;
  logic foreign_issue;
  elb_pkg::elb_cmd_e foreign_cmd;
  logic dfi_idle;
  logic init_start;
  logic train;
  logic [CNT_W-1:0] rb_count;
  entry_t rb_entry;
  logic [PTR_W-1:0] rb_idx;
  logic rb_count_en;
  logic rb_flush;
  logic rb_flush_err;
  logic rb_rd_chk;
  logic stop;
  logic maint_valid;
  elb_maint_req_t maint;
  logic maint_ready;
  elb_row_issue_t row;
  elb_col_issue_t col;
  logic drive;
  logic [5:0] rd_discard;
  logic rd_flush;
  logic flt_ce;
  logic flt_ue;
  logic active;
  logic stopped;
  logic [3:0] attempts;
  logic [7:0] last_len;
  logic capture;
  logic rd_lost;
  logic rfw_want;
  logic back_busy;
  logic rfw;

  always #1250 clk = !clk;

  elb_safety_replay #(
      .CFG        (CFG),
      .entry_t    (entry_t),
      .row_issue_t(elb_row_issue_t),
      .col_issue_t(elb_col_issue_t),
      .maint_req_t(elb_maint_req_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_i          (csr),
      .alert_i        (alert),
      // Every alert of this bench is a CA parity pulse: the classifier (elb_safety_alert) marks
      // it while ALERT_n is low, so the sequence ends with CA_PAR_CE.
      .par_evt_i      (alert),
      // No write-CRC pulse and the write-CRC retry off in this bench (the inputs were left
      // unconnected before, so their random initial values made some seeds end the first alert
      // as uncorrectable).
      .crc_evt_i      (2'b00),
      .ret_on_i       (1'b0),
      .rd_lost_i      (rd_lost),
      .foreign_pend_i (foreign_pend),
      .foreign_issue_i(foreign_issue),
      .rfw_want_i     (rfw_want),
      .back_busy_i    (back_busy),
      // No DFI update in this bench (the top-level wr_crc_race test races them).
      .upd_busy_i     (1'b0),
      .pwr_quiet_i    (1'b1),
      .lp_open_o      (),
      .foreign_cmd_i  (foreign_cmd),
      .dfi_idle_i     (dfi_idle),
      .init_start_i   (init_start),
      // Training (no PREA, step 3) only in the phase "An alert during training".
      .train_i        (train),
      .rb_count_i     (rb_count),
      .rb_rd_pending_i('0),
      .rb_entry_i     (rb_entry),
      .rb_idx_o       (rb_idx),
      .rb_count_en_o  (rb_count_en),
      .rb_flush_o     (rb_flush),
      .rb_flush_err_o (rb_flush_err),
      .rb_rd_chk_o    (rb_rd_chk),
      .capture_o      (capture),
      .stop_o         (stop),
      .maint_valid_o  (maint_valid),
      .maint_o        (maint),
      .maint_ready_i  (maint_ready),
      .row_o          (row),
      .col_o          (col),
      .drive_o        (drive),
      .rfw_o          (rfw),
      .upd_hold_o     (),
      .rd_discard_o   (rd_discard),
      .rd_flush_o     (rd_flush),
      .flt_ce_o       (flt_ce),
      .flt_ue_o       (flt_ue),
      .active_o       (active),
      .stopped_o      (stopped),
      .attempts_o     (attempts),
      .last_len_o     (last_len)
  );

  // ----------------------------------------------------------------------------------------
  // Replay buffer model: the entries of the window, read by index; one release per flush cycle
  // ----------------------------------------------------------------------------------------
  entry_t ents[DEPTH];
  int unsigned n_ent;

  assign rb_entry = ents[rb_idx];

  // ----------------------------------------------------------------------------------------
  // Checks
  // ----------------------------------------------------------------------------------------
  int unsigned cyc = 0;
  int unsigned n_cap = 0;  // capture pulses seen
  int unsigned n_check = 0;
  int unsigned trace_to;  // +TRACE_TO=<cycle>: a line per cycle up to it
  initial if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 0;
  int unsigned n_fail = 0;

  task automatic check(input bit ok, input string what);
    n_check++;
    if (!ok) begin
      n_fail++;
      // The first 100 failures are shown; the closing line counts them all.
      if (n_fail <= 100) $display("safety_alert: ERROR cycle %0d: %s", cyc, what);
    end
  endtask

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned gap_col();
    int unsigned g;
    g = max2(csr.tm.rda_act, csr.tm.wra_act);
    g = max2(g, max2(csr.tm.rc, csr.tm.faw));
    g = max2(g, max2(csr.tm.rtw, csr.tm.wtr_l));
    g = max2(g, max2(csr.tm.ccd_l, csr.tm.rd_rd_rank));
    g = max2(g, max2(csr.tm.wr_wr_rank, csr.tm.rd_wr_rank));
    return max2(g, csr.tm.wr_rd_rank);
  endfunction

  function automatic bit is_col(input elb_pkg::elb_cmd_e c);
    return c inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA, elb_pkg::ELB_CMD_WR,
                     elb_pkg::ELB_CMD_WRA};
  endfunction

  function automatic bit is_wr(input elb_pkg::elb_cmd_e c);
    return c inside {elb_pkg::ELB_CMD_WR, elb_pkg::ELB_CMD_WRA};
  endfunction

  // Outputs seen in the cycle (sampled at the falling edge; inputs change there too).
  task automatic next_cycle();
    @(negedge clk);
    cyc++;
    if (cyc > MAX_CYCLES) begin
      $display("safety_alert: FAIL cycle watchdog (%0d cycles)", MAX_CYCLES);
      $fatal(1, "safety_alert: cycle watchdog");
    end
    check(!(row.valid || col.valid) || drive, "replayed command without the mux driven");
    check(!(row.valid && col.valid), "row and column command in one cycle");
    check(!(row.valid && row.cmd == elb_pkg::ELB_CMD_REF), "REF replayed");
    if (cyc <= trace_to)
      $display(
          "safety_alert: trace %0d: alert %0b idle %0b mreq %0b %s rdy %0b row %0b %s col %0b \
%s stop %0b act %0b ce %0b ue %0b stopped %0b flush %0b cap %0b",
          cyc,
          alert,
          dfi_idle,
          maint_valid,
          maint.cmd.name(),
          maint_ready,
          row.valid,
          row.cmd.name(),
          col.valid,
          col.cmd.name(),
          stop,
          active,
          flt_ce,
          flt_ue,
          stopped,
          rb_flush,
          capture
      );
  endtask

  // Capture pulses, counted at the clock edge (the bench's inputs change at the falling edge,
  // so a pulse that an input change raises is not seen at the falling-edge sample).
  // c_cap: the bench cycle of the last capture pulse.
  int unsigned c_cap = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      n_cap <= n_cap + 32'(capture);
      if (capture) c_cap <= cyc;
    end
  end

  // Refresh window ("Refresh window"), checked at the clock edge, where the inputs of the cycle
  // and the outputs they give are both stable:
  // - the window opens only while an urgent refresh or a PHY update is wanted (rfw_want_i in
  //   the cycle or the one before);
  // - it stays open while rfw_want_i or a shown request (foreign_pend_i) is pending: it may close
  //   only once both have been low for a cycle;
  // - in the window no request of the sequence's own and no replayed command;
  // - while the REFs handed back at the capture pulse (back_busy_i) no window and no request.
  // c_bb_last: the last cycle of back_busy_i; c_rfw_open / c_rfw_close: the last opening and
  // the last closing cycle of the window (the first cycle with rfw_o low).
  logic rfw_q = 1'b0;
  logic want_q = 1'b0;
  logic pend_q = 1'b0;
  int unsigned c_bb_last = 0;
  int unsigned c_rfw_open = 0;
  int unsigned c_rfw_close = 0;
  int unsigned n_rfw_open = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (rfw && !rfw_q) begin
        check(rfw_want || want_q, "refresh window opened with no refresh or PHY update wanted");
        c_rfw_open <= cyc;
        n_rfw_open <= n_rfw_open + 1;
      end
      if (rfw_q && !rfw) begin
        check(!(rfw_want || foreign_pend) || !(want_q || pend_q), $sformatf(
              "refresh window closed with rfw_want_i %0b / %0b, foreign_pend_i %0b / %0b (this \
cycle / the one before)", rfw_want, want_q, foreign_pend, pend_q));
        c_rfw_close <= cyc;
      end
      if (rfw)
        check(!maint_valid && !row.valid && !col.valid,
              "own maintenance request or replayed command in the refresh window");
      if (back_busy) begin
        check(!rfw && !maint_valid, $sformatf(
              "refresh window %0b or maintenance request %0b while the hand-back pulses run",
              rfw,
              maint_valid
              ));
        c_bb_last <= cyc;
      end
    end
    rfw_q  <= rfw && rst_n;
    want_q <= rfw_want;
    pend_q <= foreign_pend;
  end

  // The capture of the sequence whose alert ended in cycle c_end and whose first request came
  // in cycle c_first: the n-th pulse, between the two ("Refresh hand-back", "Capture": the hold
  // ends before the sequence's PREA).
  task automatic check_capture(input int unsigned n, input int unsigned c_end,
                               input int unsigned c_first, input string what);
    check(n_cap == n, $sformatf("%s: %0d capture pulses, %0d expected", what, n_cap, n));
    check(c_cap >= c_end && c_cap <= c_first, $sformatf(
          "%s: capture in cycle %0d, expected from the end of the alert (%0d) to the first \
request (%0d)", what, c_cap, c_end, c_first));
  endtask

  // The foreign REF: pending from before the alert, granted (on row_issue) in cycle f_at; c_f
  // records the cycle it issued in (0: not yet).
  int unsigned f_at = 0;
  int unsigned c_f = 0;

  task automatic drive_foreign();
    foreign_issue = (f_at != 0) && (cyc == f_at);
    if (foreign_issue) begin
      c_f = cyc;
      foreign_pend = 1'b0;
    end
  endtask

  // Waits for the next maintenance request and grants it after a random delay; returns the
  // cycle of the request, the cycle of the grant and the request as granted.
  task automatic grant_maint(output int unsigned c_req, output int unsigned c_gnt,
                             output elb_maint_req_t req);
    int unsigned dly;
    while (!maint_valid) begin
      drive_foreign();
      next_cycle();
    end
    c_req = cyc;
    req   = maint;
    dly   = $urandom_range(3);
    repeat (dly) begin
      drive_foreign();
      next_cycle();
      check(maint_valid && maint == req, "maintenance request dropped or changed before its grant");
    end
    maint_ready = 1'b1;
    c_gnt = cyc;
    drive_foreign();
    next_cycle();
    maint_ready   = 1'b0;
    foreign_issue = 1'b0;
  endtask

  // A qualified alert of n cycles (the DFI interface stays idle).
  task automatic pulse_alert(input int unsigned n);
    alert = 1'b1;
    repeat (n) begin
      drive_foreign();
      next_cycle();
    end
    alert = 1'b0;
  endtask

  // Runs the sequence under way to its resume: grants every maintenance request, takes the
  // buffer's releases; checks one CA_PAR_CE, no CA_PAR_UE, no read lost, the buffer released,
  // the stop fallen after it.
  task automatic finish_replay(input string what);
    int unsigned c_req;
    int unsigned c_gnt;
    int unsigned n_ce;
    int unsigned c0;
    elb_maint_req_t req;
    n_ce = 0;
    c0   = cyc;
    while (n_ce == 0 && cyc < c0 + 4000) begin
      if (maint_valid) begin
        grant_maint(c_req, c_gnt, req);
      end else begin
        n_ce += flt_ce;
        check(!flt_ue, $sformatf("%s: CA_PAR_UE", what));
        if (rb_flush && rb_count != '0) begin
          check(!rb_flush_err, $sformatf("%s: reads released as lost", what));
          rb_count = rb_count - 1'b1;
        end
        next_cycle();
      end
    end
    check(n_ce == 1, $sformatf("%s: no CA_PAR_CE", what));
    check(rb_count == '0, $sformatf("%s: buffer not released before CA_PAR_CE", what));
    repeat (8) begin
      check(!flt_ce && !flt_ue, $sformatf("%s: a second fault pulse after the resume", what));
      next_cycle();
    end
    check(!stop && !active && !drive, $sformatf("%s: stop or activity after the resume", what));
  endtask

  // After a check failed the sequencer may be left in any state: a reset brings it back, so the
  // phases after it still run (the failure is already counted).
  task automatic resync(input string what);
    if (stop || active || stopped || maint_valid) begin
      $display("safety_alert: %s: sequencer not idle, reset before the next phase", what);
      n_fail++;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      next_cycle();
    end
  endtask

  // A lost read (rd_lost_i, the RDDATA watchdog) in a state of a running sequence ("Watchdogs
  // and handshake timeouts": the sequence leaves any step for the hold, a PREA or MRS request
  // already raised first held until its grant; the hold flushes the DFI read path and, once the
  // DFI interface is idle, takes the uncorrectable path of "Replay sequence", step 7). The DFI
  // interface stays busy from the loss until rd_flush_o has been high. Checks: the held request
  // unchanged until its grant and no request after it, no replayed command, the stop, rd_flush_o,
  // one CA_PAR_UE after the interface is idle (and after the held request's grant), no
  // CA_PAR_CE, the buffer released with its reads lost, no capture, issue stopped until the init
  // start, which ends the stop.
  typedef enum int {
    L_WAIT,  // in the wait after the PREA grant
    L_STEP,  // in a replay step (between its ACT and its column command)
    L_END,   // in the wait after the last replay step
    L_PREA,  // while the PREA request waits for its grant
    L_MRS    // while the MR5 write request waits for its grant
  } lost_at_e;

  task automatic lost_case(input lost_at_e at);
    string what;
    int unsigned c_req;
    int unsigned c_gnt;
    elb_maint_req_t req;
    int unsigned c_lost;
    int unsigned c_rdf;
    int unsigned c_idle;
    int unsigned c_ue;
    int unsigned c_hgnt;
    int unsigned n_ue;
    int unsigned n_cap0;
    int unsigned n_col;
    int unsigned dly;
    bit held;
    bit ok;
    elb_maint_req_t held_req;
    what = $sformatf("lost read %s", at.name());
    rb_count = CNT_W'(n_ent);
    next_cycle();
    pulse_alert(4);
    ok = 1'b1;
    // Lead the sequence to the state of the loss.
    if (at != L_PREA) begin
      grant_maint(c_req, c_gnt, req);
      ok = (req.cmd == elb_pkg::ELB_CMD_PREA);
    end
    case (at)
      L_WAIT:  repeat ($urandom_range(1, 3)) next_cycle();
      L_STEP: begin
        grant_maint(c_req, c_gnt, req);
        ok = ok && (req.cmd == elb_pkg::ELB_CMD_MRS);
        c_req = cyc;
        while (!row.valid && cyc < c_req + 400) next_cycle();
        ok = ok && row.valid && (row.cmd == elb_pkg::ELB_CMD_ACT);
        next_cycle();
      end
      L_END: begin
        grant_maint(c_req, c_gnt, req);
        ok = ok && (req.cmd == elb_pkg::ELB_CMD_MRS);
        n_col = 0;
        for (int unsigned i = 0; i < n_ent; i++) n_col += (ents[i].cmd != elb_pkg::ELB_CMD_REF);
        c_req = cyc;
        // The replayed reads keep the DFI interface busy from the first column command on.
        while (n_col != 0 && cyc < c_req + 2000) begin
          if (col.valid) begin
            n_col--;
            dfi_idle = 1'b0;
          end
          next_cycle();
        end
        ok = ok && (n_col == 0);
        repeat (gap_col() + 2 + $urandom_range(1, 32'(csr.safety.alert_window))) next_cycle();
      end
      L_PREA: begin
        c_req = cyc;
        while (!maint_valid && cyc < c_req + 400) next_cycle();
        ok = maint_valid && (maint.cmd == elb_pkg::ELB_CMD_PREA);
        repeat ($urandom_range(0, 2)) next_cycle();
      end
      L_MRS: begin
        c_req = cyc;
        while (!maint_valid && cyc < c_req + 400) next_cycle();
        ok = ok && maint_valid && (maint.cmd == elb_pkg::ELB_CMD_MRS);
        repeat ($urandom_range(0, 2)) next_cycle();
      end
      default: ;
    endcase
    check(ok, $sformatf("%s: the sequence did not reach the state of the loss", what));
    check(stop && !stopped, $sformatf("%s: no sequence running at the loss", what));
    // The loss: one pulse; the DFI interface busy until rd_flush_o.
    held     = maint_valid;
    held_req = maint;
    check((at inside {L_PREA, L_MRS}) == held, $sformatf(
          "%s: request raised %0b at the loss", what, held));
    rd_lost  = 1'b1;
    dfi_idle = 1'b0;
    c_lost   = cyc;
    n_cap0   = n_cap;
    next_cycle();
    rd_lost = 1'b0;
    c_rdf = 0;
    c_idle = 0;
    c_ue = 0;
    c_hgnt = 0;
    n_ue = 0;
    dly = $urandom_range(0, 3);
    while (cyc < c_lost + 600 && !(n_ue != 0 && rb_count == '0 && cyc >= c_ue + 8)) begin
      check(stop, $sformatf("%s: stop fell", what));
      check(!row.valid && !col.valid, $sformatf("%s: replayed command after the loss", what));
      check(!flt_ce, $sformatf("%s: CA_PAR_CE", what));
      if (held) begin
        check(maint_valid && maint == held_req, $sformatf(
              "%s: the request raised before the loss dropped or changed before its grant", what));
      end else begin
        check(!maint_valid, $sformatf("%s: %s requested after the loss", what, maint.cmd.name()));
      end
      if (rd_flush && c_rdf == 0) c_rdf = cyc;
      if (flt_ue) begin
        n_ue++;
        c_ue = cyc;
        check(c_idle != 0, $sformatf("%s: CA_PAR_UE before the DFI interface is idle", what));
        check(!held, $sformatf("%s: CA_PAR_UE before the held request's grant", what));
      end
      if (rb_flush && rb_count != '0) begin
        check(rb_flush_err, $sformatf("%s: buffer released without the reads lost", what));
        check(c_idle != 0, $sformatf("%s: buffer released before the DFI interface is idle", what));
        rb_count = rb_count - 1'b1;
      end
      // The interface goes idle some cycles after the flush; the held request is granted a
      // few cycles after the loss.
      if (c_rdf != 0 && c_idle == 0 && cyc >= c_rdf + dly) begin
        dfi_idle = 1'b1;
        c_idle   = cyc;
      end
      maint_ready = held && (cyc >= c_lost + 2);
      if (maint_ready) c_hgnt = cyc;
      next_cycle();
      if (maint_ready) held = 1'b0;
      maint_ready = 1'b0;
    end
    $display("safety_alert: %s: loss in cycle %0d, rd_flush_o %0d, DFI idle %0d, held grant %0d, \
CA_PAR_UE %0d",
             what, c_lost, c_rdf, c_idle, c_hgnt, c_ue);
    check(c_rdf != 0, $sformatf("%s: DFI read path not flushed (rd_flush_o)", what));
    check(n_ue == 1, $sformatf("%s: CA_PAR_UE pulsed %0d cycles", what, n_ue));
    check(rb_count == '0, $sformatf("%s: %0d entries not released", what, rb_count));
    check(n_cap == n_cap0, $sformatf("%s: a capture after the loss", what));
    dfi_idle = 1'b1;
    for (int unsigned i = 0; i < 20; i++) begin
      check(stop && stopped, $sformatf("%s: issue not stopped before the init start", what));
      check(!maint_valid && !row.valid && !col.valid && !flt_ue && !flt_ce, $sformatf(
            "%s: request, command or fault while stopped", what));
      next_cycle();
    end
    init_start = 1'b1;
    next_cycle();
    init_start = 1'b0;
    repeat (4) next_cycle();
    check(!stopped && !stop && !active, $sformatf("%s: still stopped after the init start", what));
    resync(what);
  endtask

  // Refresh window at the capture ("Replay sequence", step 3; "Refresh hand-back", "Capture";
  // "Refresh window"). want: rfw_want_i high from the end of the alert (at the capture), or
  // raised only in the last hand-back cycle (a REF handed back makes the refresh urgent), or not
  // at all. fg: a foreign REF shown before the alert and issued in the hold, so the wait for its
  // time still runs at the capture. back_busy_i is high for nb cycles from the cycle after the
  // capture. Checks (besides the window checks of every cycle above): no window and no request
  // while the hand-back pulses; the window open within the hand-back wait of 1 + K cycles and
  // while the foreign REF's time still runs; a REF of the refresh unit shown and issued in the
  // window; the PREA requested only after the window has closed and tRFC + tRP + tMOD + 6 cycles
  // after each foreign REF; without a wish, no window and the PREA after the hand-back; then the
  // sequence to its resume.
  typedef enum int {
    W_AT_CAPTURE,  // rfw_want_i high at the capture
    W_BY_BACK,     // rfw_want_i raised in the last hand-back cycle
    W_NONE         // no refresh wanted
  } want_e;

  task automatic window_case(input want_e want);
    string what;
    int unsigned nb;
    int unsigned n_cap0;
    int unsigned c_capt;
    int unsigned c_f0;
    int unsigned c_f1;
    int unsigned c_req;
    int unsigned c_gnt;
    int unsigned c0;
    int unsigned n_open0;
    int unsigned fwait;
    elb_maint_req_t req;
    what = $sformatf("window %s", want.name());
    fwait = 32'(csr.tm.rfc) + 32'(csr.tm.rp) + 32'(csr.tm.mod) + 6;
    nb = $urandom_range(2, 7);
    rb_count = CNT_W'(n_ent);
    n_open0 = n_rfw_open;
    c_f = 0;
    f_at = 0;
    if (want != W_NONE) begin
      // A refresh request shown before the alert, issued in the hold.
      foreign_pend = 1'b1;
      next_cycle();
    end
    next_cycle();
    if (want != W_NONE) f_at = cyc + 1 + $urandom_range(1, 3);
    n_cap0 = n_cap;
    pulse_alert(6);
    if (want == W_AT_CAPTURE) rfw_want = 1'b1;
    c0 = cyc;
    while (n_cap == n_cap0 && cyc < c0 + 400) begin
      check(!maint_valid && !rfw, $sformatf("%s: request or window before the capture", what));
      drive_foreign();
      next_cycle();
    end
    foreign_issue = 1'b0;
    check(n_cap == n_cap0 + 1, $sformatf("%s: no capture", what));
    c_capt = c_cap;
    c_f0   = c_f;
    if (want != W_NONE)
      check(c_f0 != 0 && c_f0 < c_capt, $sformatf("%s: foreign REF not issued in the hold", what));
    // The hand-back pulses, from the cycle after the capture.
    check(cyc == c_capt + 1, $sformatf("%s: capture seen late (%0d, %0d)", what, c_capt, cyc));
    back_busy = 1'b1;
    for (int unsigned i = 0; i < nb; i++) begin
      if (want == W_BY_BACK && i == nb - 1) rfw_want = 1'b1;
      next_cycle();
    end
    back_busy = 1'b0;
    if (want == W_NONE) begin
      c0 = cyc;
      while (!maint_valid && cyc < c0 + 400) next_cycle();
      check(maint_valid && maint.cmd == elb_pkg::ELB_CMD_PREA, $sformatf(
            "%s: no PREA after the hand-back", what));
      check(cyc <= c_capt + 1 + nb + 1, $sformatf(
            "%s: PREA requested %0d cycles after the capture, hand-back wait 1 + %0d",
            what,
            cyc - c_capt,
            nb
            ));
      check(n_rfw_open == n_open0, $sformatf("%s: a window opened with nothing wanted", what));
      $display("safety_alert: %s: capture %0d, hand-back %0d cycles, PREA request %0d", what,
               c_capt, nb, cyc);
      finish_replay(what);
      return;
    end
    // The window: the hand-back wait lasts 1 + K cycles after the capture (K the hand-back
    // pulses, here nb), so the window is open in the cycle after it at the latest, while the
    // foreign REF's wait still runs.
    c0 = cyc;
    while (!rfw && !maint_valid && cyc < c0 + 400) next_cycle();
    check(rfw, $sformatf(
          "%s: no refresh window before the PREA (request %0b %s)",
          what,
          maint_valid,
          maint.cmd.name()
          ));
    if (!rfw) begin
      rfw_want = 1'b0;
      finish_replay(what);
      return;
    end
    check(c_rfw_open <= c_capt + 1 + nb + 1, $sformatf(
          "%s: window opened %0d cycles after the capture, hand-back wait 1 + %0d",
          what,
          c_rfw_open - c_capt,
          nb
          ));
    check(c_rfw_open < c_f0 + fwait, $sformatf(
          "%s: window opened only %0d cycles after the foreign REF of the hold (its wait %0d)",
          what,
          c_rfw_open - c_f0,
          fwait
          ));
    // The refresh unit's REF, shown 0 to 2 cycles into the window, granted 1 to 4 cycles later
    // and issued two cycles after its grant. At the capture, the urgency falls with the grant
    // (the show keeps the window open); raised by the hand-back, a second urgent rank keeps it
    // open three cycles after the REF has issued.
    repeat ($urandom_range(0, 2)) next_cycle();
    foreign_pend = 1'b1;
    repeat ($urandom_range(1, 4)) next_cycle();
    f_at = cyc + 2;
    if (want == W_AT_CAPTURE) rfw_want = 1'b0;
    c_f = 0;
    while (c_f == 0 && cyc < f_at + 4) begin
      drive_foreign();
      next_cycle();
    end
    foreign_issue = 1'b0;
    c_f1 = c_f;
    check(c_f1 != 0, $sformatf("%s: the REF of the window not issued", what));
    if (want == W_BY_BACK) begin
      repeat (3) begin
        check(rfw, $sformatf("%s: window closed while rfw_want_i is high", what));
        next_cycle();
      end
      rfw_want = 1'b0;
    end
    c0 = cyc;
    while (!maint_valid && cyc < c0 + 400) next_cycle();
    check(maint_valid && maint.cmd == elb_pkg::ELB_CMD_PREA, $sformatf(
          "%s: no PREA after the window", what));
    check(!rfw && c_rfw_close > c_rfw_open && c_rfw_close <= c0 + 1, $sformatf(
          "%s: window open %0b, closed in cycle %0d, rfw_want_i and foreign_pend_i low from %0d",
          what,
          rfw,
          c_rfw_close,
          c0
          ));
    check(cyc >= c_f1 + fwait && cyc >= c_f0 + fwait, $sformatf(
          "%s: PREA requested %0d cycles after the REF of the window, %0d after the one of the \
hold, tRFC + tRP + tMOD + 6 = %0d", what, cyc - c_f1, cyc - c_f0, fwait));
    $display("safety_alert: %s: capture %0d, hand-back %0d cycles, foreign REF %0d, window %0d to \
%0d, its REF %0d, PREA request %0d",
             what, c_capt, nb, c_f0, c_rfw_open, c_rfw_close, c_f1, cyc);
    check(n_rfw_open == n_open0 + 1, $sformatf(
          "%s: %0d windows before the PREA", what, n_rfw_open - n_open0));
    finish_replay(what);
  endtask

  // ----------------------------------------------------------------------------------------
  // Stimulus and the sequence checks
  // ----------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned c_alert;
    int unsigned c_req;
    int unsigned c_gnt;
    elb_maint_req_t req;
    int unsigned c_last;
    int unsigned next_min;
    int unsigned n_ce;
    int unsigned gap;
    bit is_ref;
    bit first;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("safety_alert: seed %0d", seed);

    // Timing and safety registers, random within the fields' practical ranges.
    csr = '0;
    csr.tm.rcd = 8'($urandom_range(4, 12));
    csr.tm.rp = 8'($urandom_range(4, 12));
    csr.tm.rc = 8'($urandom_range(12, 30));
    csr.tm.rda_act = 8'($urandom_range(8, 20));
    csr.tm.wra_act = 8'($urandom_range(10, 28));
    csr.tm.faw = 8'($urandom_range(8, 24));
    csr.tm.rtw = 8'($urandom_range(2, 10));
    csr.tm.wtr_l = 8'($urandom_range(4, 14));
    csr.tm.ccd_l = 8'($urandom_range(2, 4));
    csr.tm.rd_rd_rank = 8'($urandom_range(2, 6));
    csr.tm.wr_wr_rank = 8'($urandom_range(2, 6));
    csr.tm.rd_wr_rank = 8'($urandom_range(2, 10));
    csr.tm.wr_rd_rank = 8'($urandom_range(1, 8));
    csr.tm.mod = 8'($urandom_range(6, 12));
    csr.tm.mrd = 8'($urandom_range(2, 4));
    csr.tm.rfc = 16'($urandom_range(40, 90));
    csr.safety.replay_en = 1'b1;
    csr.safety.retry_max = 4'd3;
    csr.safety.alert_window = 8'($urandom_range(8, 20));
    // ALERT_n low for more than ALERT_TIMEOUT.VALUE cycles is uncorrectable ("Replay sequence",
    // step 2): the reset value, far above the bench's alerts of 4 and 6 cycles.
    csr.safety.alert_timeout = 16'd1024;
    csr.init.rank_en = '0;
    csr.init.rank_en[0] = 1'b1;
    csr.init.mr[0][MR5] = elb_pkg::ELB_MR_W'($urandom() & 32'h3_FFEF);  // A4 = 0

    // Buffer: 2 to 6 entries, column commands and one REF at a random place.
    n_ent = $urandom_range(2, 6);
    for (int unsigned i = 0; i < DEPTH; i++) ents[i] = '0;
    for (int unsigned i = 0; i < n_ent; i++) begin
      ents[i].cmd = elb_pkg::elb_cmd_e'($urandom_range(4, 7));
      ents[i].cs = NR'(1);
      ents[i].bg = ELB_BG_W'($urandom());
      ents[i].ba = ELB_BA_W'($urandom());
      ents[i].a = elb_pkg::ELB_DFI_ADDR_W'($urandom() & ((32'd1 << ELB_ROW_W) - 1));
      ents[i].col = ELB_GCOL_W'($urandom());
      ents[i].src = elb_pkg::ELB_SRC_PORT;
      ents[i].port = ELB_PORT_W'($urandom());
      ents[i].buf_idx = ELB_BUF_W'($urandom());
    end
    ents[$urandom_range(n_ent-1)].cmd = elb_pkg::ELB_CMD_REF;
    rb_count = CNT_W'(n_ent);

    alert = 1'b0;
    foreign_pend = 1'b0;
    foreign_issue = 1'b0;
    foreign_cmd = elb_pkg::ELB_CMD_REF;
    dfi_idle = 1'b1;
    init_start = 1'b0;
    train = 1'b0;
    maint_ready = 1'b0;
    rd_lost = 1'b0;
    rfw_want = 1'b0;
    back_busy = 1'b0;

    // Reset, released just after a rising edge: the first sample follows the release before
    // any edge has loaded the registers, so a register's reset value is what is seen there.
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned i = 0; i < 20; i++) begin
      next_cycle();
      check(!drive, "command mux driven by the replay before any alert");
      check(!stop && !active && !maint_valid, "stop, activity or request before any alert");
      check(!row.valid && !col.valid, "replayed command before any alert");
      check(!flt_ce && !flt_ue && !stopped, "fault or stopped before any alert");
      check(rb_count_en, "buffer not recording before any alert");
    end

    // A refresh request shown before the alert; the alert for 6 cycles, the DFI busy for 4.
    foreign_pend = 1'b1;
    next_cycle();
    alert = 1'b1;
    dfi_idle = 1'b0;
    c_alert = cyc;
    for (int unsigned i = 0; i < 6; i++) begin
      next_cycle();
      if (i == 3) dfi_idle = 1'b1;
      check(stop, "no stop from the cycle after the alert");
      check(!maint_valid, "maintenance request while ALERT_n is low");
    end
    alert  = 1'b0;
    c_last = cyc;

    // Step 3: PREA; the foreign REF granted 1 to 4 cycles after the PREA grant.
    grant_maint(c_req, c_gnt, req);
    check_capture(1, c_last, c_req, "first sequence");
    check(req.cmd == elb_pkg::ELB_CMD_PREA, $sformatf("first request %s, not PREA", req.cmd.name()
          ));
    check(req.cs == NR'(csr.init.rank_en), "PREA not to the populated ranks");
    check(req.a[10], "PREA without A10");
    begin
      int unsigned g_prea;
      g_prea = c_gnt;
      f_at   = g_prea + $urandom_range(1, 4);
      // Step 4: MRS of MR5.
      grant_maint(c_req, c_gnt, req);
      check(c_f != 0, "the foreign REF was not granted before the MR5 write");
      check(req.cmd == elb_pkg::ELB_CMD_MRS, "second request not MRS");
      check(req.ba == ELB_BA_W'(MR5 & 3) && req.bg == ELB_BG_W'(MR5 >> 2), "MRS not to MR5");
      check(req.a == elb_pkg::ELB_DFI_ADDR_W'(csr.init.mr[0][MR5]),
            "MR5 value not the programmed one");
      check(c_req >= g_prea + csr.tm.rp + 3, $sformatf(
            "MR5 write %0d cycles after the PREA grant, tm.rp + 3 = %0d",
            c_req - g_prea,
            csr.tm.rp + 3
            ));
      check(c_req >= c_f + csr.tm.rfc + csr.tm.rp + csr.tm.mod + 6, $sformatf(
            "MR5 write %0d cycles after the foreign REF, tRFC + tRP + tMOD + 6 = %0d",
            c_req - c_f,
            csr.tm.rfc + csr.tm.rp + csr.tm.mod + 6
            ));
    end
    next_min = c_gnt + csr.tm.mod + 3;

    // Step 5: every entry in order; a REF entry sends nothing and takes 2 cycles.
    gap = gap_col();
    first = 1'b1;
    for (int unsigned i = 0; i < n_ent; i++) begin
      is_ref = (ents[i].cmd == elb_pkg::ELB_CMD_REF);
      if (is_ref) begin
        next_min = next_min + 2;
        continue;
      end
      while (!row.valid) begin
        check(!col.valid, $sformatf("column command before the ACT of entry %0d", i));
        next_cycle();
      end
      check(cyc >= next_min, $sformatf("entry %0d replayed %0d cycles early", i, next_min - cyc));
      if (!first)
        check(cyc == next_min, $sformatf("entry %0d %0d cycles after its minimum", i, cyc - next_min
              ));
      first = 1'b0;
      begin
        check(row.cmd == elb_pkg::ELB_CMD_ACT, $sformatf(
              "entry %0d: %s before its column command", i, row.cmd.name()));
        check(row.bg == ents[i].bg && row.ba == ents[i].ba, $sformatf("entry %0d: ACT bank", i));
        check(row.a == ents[i].a, $sformatf("entry %0d: ACT row", i));
        c_last = cyc;
        next_cycle();
        while (!col.valid && cyc < c_last + 64) begin
          check(!row.valid, $sformatf("row command between the ACT and column of entry %0d", i));
          next_cycle();
        end
        check(cyc == c_last + csr.tm.rcd + 1, $sformatf(
              "entry %0d: column command %0d cycles after its ACT, tm.rcd + 1 = %0d",
              i,
              cyc - c_last,
              csr.tm.rcd + 1
              ));
        check(col.cmd == (is_wr(ents[i].cmd) ? elb_pkg::ELB_CMD_WRA : elb_pkg::ELB_CMD_RDA),
              $sformatf("entry %0d (%s) replayed as %s", i, ents[i].cmd.name(), col.cmd.name()));
        check(
            col.req.addr.bg == ents[i].bg && col.req.addr.ba == ents[i].ba &&
              col.req.addr.row == ents[i].a[ELB_ROW_W-1:0] && col.req.addr.col == ents[i].col,
            $sformatf("entry %0d: column address", i));
        check(
            col.req.port == ents[i].port && col.req.buf_idx == ents[i].buf_idx &&
              col.req.write == is_wr(
            ents[i].cmd), $sformatf("entry %0d: column request", i));
        next_min = cyc + gap + 2;
        next_cycle();
      end
    end

    // Step 6: resume after the last gap, W + 3 and an idle DFI; one release per cycle.
    n_ce = 0;
    while (!flt_ce && cyc < next_min + 400) begin
      check(!row.valid && !col.valid, "a command after the last replayed entry");
      check(stop, "stop fell before the resume");
      if (rb_flush) begin
        check(cyc >= next_min + csr.safety.alert_window + 3, "buffer released before the window");
        rb_count = rb_count - 1'b1;
      end
      next_cycle();
    end
    check(flt_ce, "no CA_PAR_CE after the replay");
    check(rb_count == '0, $sformatf("%0d entries not released before CA_PAR_CE", rb_count));
    check(!rb_flush_err, "reads released as lost after a successful replay");
    check(attempts == 4'd1, $sformatf("ATTEMPTS %0d after one replay", attempts));
    check(last_len == 8'(n_ent), $sformatf("LAST_LEN %0d, replayed %0d", last_len, n_ent));
    check(n_cap == 1, $sformatf("%0d capture pulses for one replay", n_cap));
    for (int unsigned i = 0; i < 8; i++) begin
      n_ce += flt_ce;
      check(!flt_ue, "CA_PAR_UE after a successful replay");
      next_cycle();
    end
    check(n_ce == 1, $sformatf("CA_PAR_CE pulsed %0d cycles", n_ce));
    check(!stop && !drive && !active, "stop, mux or activity after the resume");
    check(rb_count_en, "buffer not recording after the resume");

    // REPLAY_CTRL.EN = 0: the next alert is uncorrectable.
    csr.safety.replay_en = 1'b0;
    rb_count = CNT_W'(n_ent);
    next_cycle();
    alert = 1'b1;
    repeat (4) next_cycle();
    alert  = 1'b0;
    n_ce   = 0;
    c_last = cyc;
    while (!stopped && cyc < c_last + 100) begin
      check(!maint_valid && !row.valid && !col.valid, "request or command with the replay off");
      next_cycle();
    end
    check(stopped, "not stopped after an alert with the replay off");
    for (int unsigned i = 0; i < 40; i++) begin
      n_ce += flt_ue;
      check(!flt_ce, "CA_PAR_CE with the replay off");
      check(stop && stopped, "issue not stopped after the uncorrectable alert");
      if (rb_flush && rb_count != '0) begin
        check(rb_flush_err, "buffer released without the reads lost");
        rb_count = rb_count - 1'b1;
      end
      next_cycle();
    end
    check(n_ce == 1, $sformatf("CA_PAR_UE pulsed %0d cycles", n_ce));
    check(rb_count == '0, "buffer not released after the uncorrectable alert");
    check(n_cap == 1, $sformatf("%0d capture pulses with the replay off (1 before)", n_cap));
    init_start = 1'b1;
    next_cycle();
    init_start = 1'b0;
    repeat (4) next_cycle();
    check(!stopped && !stop, "still stopped after the init start");

    // Retry and limit, REPLAY_CTRL.RETRY_MAX = 1: an alert while the first replay shows its first
    // entry restarts the sequence (a PREA again, then the MR5 write, then the buffer from its
    // head); an alert in the second replay comes after RETRY_MAX restarts: CA_PAR_UE, the reads
    // released as lost, issue stopped until the init start.
    csr.safety.replay_en = 1'b1;
    csr.safety.retry_max = 4'd1;
    rb_count = CNT_W'(n_ent);
    next_cycle();
    alert = 1'b1;
    repeat (4) next_cycle();
    alert = 1'b0;
    for (int unsigned k = 0; k < 2; k++) begin
      automatic int unsigned c_end = cyc;
      // Steps 3 and 4 of replay k + 1, then its first replayed command.
      c_last = cyc;
      while (!maint_valid && cyc < c_last + 400) next_cycle();
      check(maint_valid && maint.cmd == elb_pkg::ELB_CMD_PREA, $sformatf(
            "replay %0d: no PREA after the alert", k + 1));
      check_capture(2 + k, c_end, cyc, $sformatf("replay %0d", k + 1));
      if (!maint_valid) break;
      grant_maint(c_req, c_gnt, req);
      c_last = cyc;
      while (!maint_valid && cyc < c_last + 400) next_cycle();
      check(maint_valid && maint.cmd == elb_pkg::ELB_CMD_MRS, $sformatf(
            "replay %0d: no MR5 write after the PREA", k + 1));
      if (!maint_valid) break;
      grant_maint(c_req, c_gnt, req);
      c_last = cyc;
      while (!row.valid && cyc < c_last + 400) next_cycle();
      // The first column entry of the buffer (a REF at the head sends nothing).
      begin
        int unsigned h;
        h = (ents[0].cmd == elb_pkg::ELB_CMD_REF) ? 1 : 0;
        check(
            row.valid && row.cmd == elb_pkg::ELB_CMD_ACT && row.bg == ents[h].bg &&
                row.ba == ents[h].ba,
            $sformatf("replay %0d does not start at the head of the buffer", k + 1));
      end
      check(n_cap == 2 + k, $sformatf(
            "replay %0d: %0d capture pulses, %0d expected", k + 1, n_cap, 2 + k));
      // The alert of this replay: a restart in the first, past the limit in the second.
      alert = 1'b1;
      repeat (4) next_cycle();
      alert = 1'b0;
    end
    n_ce   = 0;
    c_last = cyc;
    for (int unsigned i = 0; i < 400 && !(stopped && rb_count == '0); i++) begin
      n_ce += flt_ue;
      check(!flt_ce, "CA_PAR_CE after an alert past the retry limit");
      if (rb_flush && rb_count != '0) begin
        check(rb_flush_err, "buffer released without the reads lost past the retry limit");
        rb_count = rb_count - 1'b1;
      end
      next_cycle();
    end
    for (int unsigned i = 0; i < 8; i++) begin
      n_ce += flt_ue;
      next_cycle();
    end
    check(stopped && stop, "issue not stopped after an alert past the retry limit");
    check(n_ce == 1, $sformatf("CA_PAR_UE pulsed %0d cycles past the retry limit", n_ce));
    check(rb_count == '0, "buffer not released after an alert past the retry limit");
    check(n_cap == 3, $sformatf(
          "%0d capture pulses after an alert past the retry limit (3 before)", n_cap));
    init_start = 1'b1;
    next_cycle();
    init_start = 1'b0;
    repeat (4) next_cycle();
    check(!stopped && !stop, "still stopped after the init start");

    // An alert during training (train_i high): no PREA, the MR5 write first, then the replay
    // and the resume with CA_PAR_CE ("Replay sequence", step 3; "Alert during training").
    csr.safety.retry_max = 4'd3;
    rb_count = CNT_W'(n_ent);
    train = 1'b1;
    next_cycle();
    alert = 1'b1;
    repeat (4) next_cycle();
    alert  = 1'b0;
    c_last = cyc;
    while (!maint_valid && cyc < c_last + 400) next_cycle();
    check(maint_valid && maint.cmd == elb_pkg::ELB_CMD_MRS, $sformatf(
          "training: first request %s, not the MR5 write", maint.cmd.name()));
    check_capture(4, c_last, cyc, "training");
    n_ce   = 0;
    c_last = cyc;
    for (int unsigned i = 0; i < 4000 && n_ce == 0; i++) begin
      if (maint_valid) begin
        check(maint.cmd != elb_pkg::ELB_CMD_PREA, "training: PREA requested");
        grant_maint(c_req, c_gnt, req);
      end else begin
        n_ce += flt_ce;
        check(!flt_ue, "training: CA_PAR_UE after a replay");
        if (rb_flush && rb_count != '0) rb_count = rb_count - 1'b1;
        next_cycle();
      end
    end
    check(n_ce == 1, "training: no CA_PAR_CE after the replay");
    check(rb_count == '0, "training: buffer not released after the replay");
    repeat (8) next_cycle();
    check(!stop && !active, "training: stop or activity after the resume");
    train = 1'b0;

    // A lost read in each state of a running sequence: the hold, the DFI read path flushed,
    // CA_PAR_UE, stopped until the init start.
    csr.safety.retry_max = 4'd3;
    for (int k = 0; k < 5; k++) lost_case(lost_at_e'(k));

    // The refresh window after the capture, before the PREA.
    window_case(W_AT_CAPTURE);
    window_case(W_BY_BACK);
    window_case(W_NONE);

    if (n_fail != 0 || n_check == 0) begin
      $display("safety_alert: FAIL %0d failures, %0d checks", n_fail, n_check);
      $fatal(1, "safety_alert: FAILED");
    end
    $display("safety_alert: PASS %0d checks", n_check);
    $finish;
  end
endmodule : tb_safety_alert
