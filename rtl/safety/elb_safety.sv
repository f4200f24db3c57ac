// elb_safety: safety monitor of Elbe-DDRC (doc/units/safety.rst).
// Function: fault reporting for every fault class (elb_safety_flt: status, counters, fault_ce_o,
//   fault_ue_o, fault interrupt); the replay buffer of the issued column, REF and MRS commands
//   (elb_safety_rbuf) with its releases of write-data slots and return-buffer entries; the CA
//   parity alert sequencer (elb_safety_replay) with the command mux in front of the DFI
//   interface; the retention FIFO of the write-CRC retry (elb_safety_wret) with the read hold;
//   the DFI handshake watchdogs (elb_safety_wdog); the CA parity injection; the status for the
//   register block. An alert sequence wakes every rank through the power-state manager and
//   hands the REFs the devices may have ignored back to the refresh unit (elb_safety_refback).
// Latency: fault source bits in t -> fault_ce_o / fault_ue_o / sts_o.fault_irq at t + 3.
//   dfi_alert_n low in t -> input register t + 1 -> maint_stop_o from t + 2. Command mux:
//   combinational (the replayed commands come from registers). Releases: combinational from
//   registered state; the loss of an RMW or scrub read one cycle after its release.
// Handshakes: maintenance port valid/ready; everything else fixed-latency pulses and levels.
`include "elb_typedefs.svh"

module elb_safety #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    parameter type maint_req_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned NF = elb_pkg::ELB_NUM_FAULTS,
    localparam int unsigned NS = elb_pkg::ELB_FLT_SRC,
    localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT,
    localparam int unsigned NA = elb_pkg::ELB_AFIFO_NUM
) (
    // Clock and reset
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    // Register outputs, counter clear, software init start
    input  elb_pkg::elb_csr_t                                              csr_i,
    // Kind of fault class FIREWALL (FW_CTRL.FAULT_UE; 1 = uncorrectable)
    input  logic                                                           fw_fault_ue_i,
    input  logic                                                           cnt_clr_i,
    input  logic                                                           init_start_i,
    // Init unit trains (no PREA in the alert sequence), init done; the alert sequence runs (to
    // the init unit)
    input  logic                                                           train_i,
    input  logic                                                           init_done_i,
    output logic                                                           rp_active_o,
    // Fault detector bits of the other units, per class and source
    input  logic                     [                     NF-1:0][NS-1:0] flt_src_i,
    // Issued commands of the command scheduler, and the commands into the DFI interface
    input  row_issue_t                                                     row_issue_i,
    input  col_issue_t                                                     col_issue_i,
    output row_issue_t                                                     row_issue_o,
    output col_issue_t                                                     col_issue_o,
    // DFI interface: write-data fetch, read burst done, idle, discard, CA parity inversion
    input  logic                                                           wrd_req_valid_i,
    input  logic                                                           rd_pop_i,
    input  logic                                                           dfi_idle_i,
    output logic                     [                        5:0]         rd_discard_o,
    output logic                                                           rd_flush_o,
    output logic                     [                    NPH-1:0]         par_inv_o,
    // DFI interface: the alert sequence holds the DFI update handshakes off
    output logic                                                           upd_hold_o,
    // ECC encoder: write-data injection armed, made; boot self-test result
    output logic                                                           ecc_inj_arm_o,
    input  logic                                                           ecc_inj_done_i,
    // Data buffers: RAM parity injection armed per RAM kind {return buffers, write data SRAM}
    output logic                     [                        1:0]         par_inv_arm_o,
    input  logic                                                           par_inv_done_i,
    // Port front ends: async FIFO parity injection armed per port and FIFO (elb_afifo_e), made
    output logic                     [          CFG.num_ports-1:0][NA-1:0] afifo_inv_arm_o,
    input  logic                                                           afifo_inv_done_i,
    input  logic                                                           bist_done_i,
    input  logic                                                           bist_fail_i,
    input  logic                     [                        7:0]         bist_step_i,
    // Maintenance port ELB_MAINT_SAFETY and its issue stop
    output logic                                                           maint_valid_o,
    output maint_req_t                                                     maint_o,
    input  logic                                                           maint_ready_i,
    output logic                     [                     NR-1:0]         maint_stop_o,
    // Maintenance requests of every source (index elb_maint_src_e) and the scheduler's grants;
    // the requests as the command scheduler sees them (the other sources held during a replay)
    input  logic                     [                     NM-1:0]         maint_src_valid_i,
    input  logic                     [                     NM-1:0]         maint_src_ready_i,
    output logic                     [                     NM-1:0]         maint_sched_valid_o,
    // Power-state manager: woken by the alert sequence; every rank active and nothing requested
    output logic                                                           pwr_wake_o,
    input  logic                                                           pwr_awake_i,
    // Ranks whose refresh is at the postponement limit (refresh unit status, ranks in
    // self-refresh masked, outside init): the sequence opens a refresh window
    input  logic                     [                     NR-1:0]         ref_urgent_i,
    // Ranks in self-refresh (power-state manager); REFs handed back to the refresh unit (a REF
    // granted to the rank that the device may have ignored, one pulse per REF)
    input  logic                     [                     NR-1:0]         rank_sr_i,
    output logic                     [                     NR-1:0]         ref_back_o,
    // Releases into the data buffers: write-data slot, return-buffer entry
    output logic                                                           wslot_rel_valid_o,
    output logic                     [  elb_pkg::wslot_w(CFG)-1:0]         wslot_rel_idx_o,
    output logic                                                           rd_rel_valid_o,
    output logic                     [   elb_pkg::port_w(CFG)-1:0]         rd_rel_port_o,
    output logic                     [elb_pkg::rob_idx_w(CFG)-1:0]         rd_rel_idx_o,
    output logic                                                           rd_rel_err_o,
    // ECC merge (registered): an RMW read left the replay buffer with its data lost
    output logic                                                           rmw_lost_valid_o,
    output logic                     [  elb_pkg::wslot_w(CFG)-1:0]         rmw_lost_slot_o,
    // Patrol scrubber (registered): a scrub read left the replay buffer with its data lost
    output logic                                                           scrub_lost_o,
    // ECC result release (registered): a read left the replay buffer; the replay runs
    output logic                                                           ecc_rd_leave_o,
    output logic                                                           ecc_rp_drive_o,
    // DFI pins watched (inputs only)
    input  logic                     [                    NPH-1:0]         dfi_alert_n_i,
    input  logic                                                           dfi_init_start_i,
    input  logic                                                           dfi_init_complete_i,
    input  logic                                                           dfi_ctrlupd_req_i,
    input  logic                                                           dfi_ctrlupd_ack_i,
    input  logic                                                           dfi_phyupd_req_i,
    input  logic                     [                        1:0]         dfi_phyupd_type_i,
    input  logic                                                           dfi_phyupd_ack_i,
    input  logic                                                           dfi_lp_ctrl_req_i,
    input  logic                                                           dfi_lp_data_req_i,
    input  logic                                                           dfi_lp_ack_i,
    input  logic                     [                    NPH-1:0]         dfi_rddata_en_i,
    input  logic                     [                    NPH-1:0]         dfi_rddata_valid_i,
    // Uncorrectable stop (issue stopped until software re-initializes), fault outputs, status
    output logic                                                           safety_stop_o,
    output logic                                                           fault_ce_o,
    output logic                                                           fault_ue_o,
    output elb_pkg::elb_safety_sts_t                                       sts_o
);

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned DEPTH = CFG.replay_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  // Replay list: the retention FIFO, then the replay buffer.
  localparam int unsigned LPTR_W = $clog2(2 * DEPTH);
  localparam int unsigned LCNT_W = $clog2(2 * DEPTH + 1);
  // Occupancy at which issue stops: the stop acts within one cycle, two commands a cycle.
  localparam int unsigned FULL_STOP = DEPTH - 4;

  // Replay buffer entry: a column command (a holds the row) or a REF or MRS.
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

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_safety: configuration outside the supported bounds");
  end
  if (DEPTH < 8) begin : g_chk_depth
    $error("elb_safety: replay_depth must be at least 8");
  end
  if (NR > NS || CFG.num_ports > NS || elb_pkg::ELB_WDOG_NUM > NS) begin : g_chk_src
    $error("elb_safety: more detector sources than ELB_FLT_SRC");
  end

  // ------------------------------------------------------------------------------------------
  // ALERT_n: input register, pulse measurement and classification (glitch, write CRC, CA
  // parity). alert_q is the qualified alert level of the sequencer; with ALERT_CLS.GLITCH_MIN
  // at most 1 it is "a phase of the input register is low".
  // ------------------------------------------------------------------------------------------
  logic alert_q;
  logic alert_raw;
  logic alert_par;
  logic [1:0] alert_crc;
  logic [15:0] alert_crc_cnt;
  logic [15:0] alert_par_cnt;
  logic [15:0] alert_glitch_cnt;
  logic [7:0] alert_last_width;
  logic [1:0] alert_last_class;

  elb_safety_alert #(
      .CFG(CFG)
  ) u_alert (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_i        (csr_i),
      .cnt_clr_i    (cnt_clr_i),
      .dfi_alert_n_i(dfi_alert_n_i),
      .alert_o      (alert_q),
      .alert_raw_o  (alert_raw),
      .par_evt_o    (alert_par),
      .crc_evt_o    (alert_crc),
      .crc_cnt_o    (alert_crc_cnt),
      .par_cnt_o    (alert_par_cnt),
      .glitch_cnt_o (alert_glitch_cnt),
      .last_width_o (alert_last_width),
      .last_class_o (alert_last_class)
  );

  // ------------------------------------------------------------------------------------------
  // Replay buffer: recording
  // ------------------------------------------------------------------------------------------
  logic push_row;
  logic push_col;
  logic rp_drive;  // the sequence drives: from its first PREA or MRS on the pins to the drain
  logic rp_in_replay;  // the sequencer is in its steps after the hold (capture to the drain)
  logic own_issue;  // this unit's maintenance command is on row_issue_i in this cycle
  logic foreign_issue;  // a maintenance command of another source is on row_issue_i
  entry_t row_e;
  entry_t col_e;
  logic [7:0] win;

  // Recording stops while the sequence drives, and its own PREA and MRS are never recorded (one
  // granted just before a restart issues in the hold): they are not part of the window. The
  // commands issued during the stop are, until the drive starts; a REF or MRS of another source
  // issued while it drives (a refresh window) is recorded too, so a restart replays it.
  assign push_row = row_issue_i.valid && (!rp_drive || foreign_issue) && !own_issue &&
      (row_issue_i.cmd inside {elb_pkg::ELB_CMD_REF, elb_pkg::ELB_CMD_MRS});
  assign push_col = col_issue_i.valid && !rp_drive;

  always_comb begin
    row_e = '0;
    row_e.cmd = row_issue_i.cmd;
    row_e.cs = row_issue_i.cs;
    row_e.bg = row_issue_i.bg;
    row_e.ba = row_issue_i.ba;
    row_e.a = row_issue_i.a;
    col_e = '0;
    col_e.cmd = col_issue_i.cmd;
    col_e.cs = NR'(1) << col_issue_i.req.addr.rank;
    col_e.bg = col_issue_i.req.addr.bg;
    col_e.ba = col_issue_i.req.addr.ba;
    col_e.a = elb_pkg::ELB_DFI_ADDR_W'(col_issue_i.req.addr.row);
    col_e.col = col_issue_i.req.addr.col;
    col_e.src = col_issue_i.req.src;
    col_e.port = col_issue_i.req.port;
    col_e.buf_idx = col_issue_i.req.buf_idx;
  end

  // Without CA parity no alert can come: commands leave the window at once.
  assign win = csr_i.dfi.parity_en ? csr_i.safety.alert_window : 8'd0;

  // Write-CRC retry (retention on): the CRC window, else 0 (the retention FIFO passes every
  // entry straight on and holds no read).
  logic ret_on;
  logic [7:0] crc_win;

  assign ret_on  = csr_i.dfi.wr_crc_en && csr_i.safety.crc_retry_en && csr_i.safety.replay_en;
  assign crc_win = ret_on ? csr_i.safety.crc_window : 8'd0;

  logic rb_count_en;
  logic rb_flush;
  logic rb_flush_err;
  logic rb_rd_chk;
  logic rbuf_perr;
  logic rbuf_inv_done;  // RAM parity injection made into the replay buffer
  logic [elb_pkg::ELB_WDOG_NUM-1:0] flt_wdog;  // DFI watchdog timeouts
  logic ram_done;  // RAM parity injection made (replay buffer or data buffers)
  logic rel_valid;
  entry_t rel_e;
  logic rel_err;
  logic [CNT_W-1:0] rb_count;
  logic [CNT_W-1:0] rb_rd_pending;
  logic [PTR_W-1:0] rb_idx;
  entry_t rb_entry;
  logic rel_hold;
  logic [7:0] rel_ts;
  logic [7:0] rb_now;
  logic rb_block;
  logic rb_cmp_hit;
  logic hold_col;
  logic rb_rel_en;  // releases allowed (sequencer idle, no raw ALERT_n low)

  // A burst completes in the DFI read path in t, leaves it in t + 1 and fills its return-buffer
  // entry ELB_DEC_LAT later: the release of its read comes no earlier.
  elb_safety_rbuf #(
      .DEPTH   (DEPTH),
      .entry_t (entry_t),
      .DONE_LAT(1 + elb_pkg::ELB_DEC_LAT)
  ) u_rbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .win_i       (win),
      .push_row_i  (push_row),
      .push_row_e_i(row_e),
      .push_col_i  (push_col),
      .push_col_e_i(col_e),
      .hold_push_i (hold_col),
      .fetch_i     (wrd_req_valid_i),
      .done_i      (rd_pop_i),
      .count_en_i  (rb_rel_en),
      .flush_i     (rb_flush),
      .flush_err_i (rb_flush_err),
      .block_i     (rb_block),
      .par_inv_i   (rbuf_inv_done),
      .rd_chk_i    (rb_rd_chk),
      .perr_o      (rbuf_perr),
      .rel_valid_o (rel_valid),
      .rel_o       (rel_e),
      .rel_err_o   (rel_err),
      .rel_hold_o  (rel_hold),
      .rel_ts_o    (rel_ts),
      .now_o       (rb_now),
      .cmp_e_i     (col_e),
      .cmp_hit_o   (rb_cmp_hit),
      .count_o     (rb_count),
      .rd_pending_o(rb_rd_pending),
      .idx_i       (rb_idx),
      .entry_o     (rb_entry)
  );

  assign rb_rel_en = rb_count_en && !(alert_raw && !alert_q);

  // ------------------------------------------------------------------------------------------
  // Retention FIFO (write-CRC retry) and the releases
  // ------------------------------------------------------------------------------------------
  // Every write and every held read leaving the replay buffer moves into the retention FIFO,
  // which releases it once its CRC window has passed (at once with retention off: bypass). A
  // port read that is not held releases from the replay buffer directly; one read release per
  // cycle, the retention FIFO's first: the replay buffer's head read then waits a cycle. A
  // full retention FIFO keeps the replay buffer's write or held read at its head.
  logic rel_is_wr;
  logic rel_is_rd;
  logic rel_to_wret;
  logic wr_rel_valid;
  entry_t wr_rel_e;
  logic wr_rel_rd;
  logic wr_rel_err;
  logic wr_head_rd_rel;
  logic wr_full;
  logic [CNT_W-1:0] wr_count;
  logic [PTR_W-1:0] wr_idx;
  entry_t wr_entry;
  logic wr_rd_chk;
  logic wret_perr;
  logic wr_cmp_hit;
  logic col_port_rd;

  assign rel_is_wr = rel_e.cmd inside {elb_pkg::ELB_CMD_WR, elb_pkg::ELB_CMD_WRA};
  assign rel_is_rd = (rel_e.cmd inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA})
      && (rel_e.src == elb_pkg::ELB_SRC_PORT);
  assign rel_to_wret = rel_is_wr || (rel_is_rd && rel_hold);
  assign rb_block = (rel_is_rd && !rel_hold && wr_head_rd_rel) || (rel_to_wret && wr_full);

  elb_safety_wret #(
      .DEPTH  (DEPTH),
      .entry_t(entry_t)
  ) u_wret (
      .clk          (clk),
      .rst_n        (rst_n),
      .win_i        (crc_win),
      .now_i        (rb_now),
      .push_i       (rel_valid && rel_to_wret),
      .push_e_i     (rel_e),
      .push_ts_i    (rel_ts),
      .push_rd_i    (rel_is_rd),
      .rel_en_i     (rb_rel_en),
      .flush_i      (rb_flush),
      .flush_err_i  (rb_flush_err),
      .rel_valid_o  (wr_rel_valid),
      .rel_o        (wr_rel_e),
      .rel_rd_o     (wr_rel_rd),
      .rel_err_o    (wr_rel_err),
      .head_rd_rel_o(wr_head_rd_rel),
      .full_o       (wr_full),
      .count_o      (wr_count),
      .idx_i        (wr_idx),
      .entry_o      (wr_entry),
      .rd_chk_i     (wr_rd_chk),
      .perr_o       (wret_perr),
      .cmp_e_i      (col_e),
      .cmp_hit_o    (wr_cmp_hit)
  );

  // Read hold: a port read recorded with retention on, whose granule a retained write has, is
  // held; the compare of the issue register's read goes straight into the stored flag.
  assign col_port_rd = (col_issue_i.cmd inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA}) &&
      (col_issue_i.req.src == elb_pkg::ELB_SRC_PORT);
  assign hold_col = ret_on && col_port_rd && (rb_cmp_hit || wr_cmp_hit);

  assign wslot_rel_valid_o = wr_rel_valid && !wr_rel_rd;
  assign wslot_rel_idx_o = ELB_WSLOT_W'(wr_rel_e.buf_idx);
  assign rd_rel_valid_o = (wr_rel_valid && wr_rel_rd) || (rel_valid && rel_is_rd && !rel_hold);
  assign rd_rel_port_o = (wr_rel_valid && wr_rel_rd) ? wr_rel_e.port : rel_e.port;
  assign rd_rel_idx_o = (wr_rel_valid && wr_rel_rd) ? ELB_ROB_W'(wr_rel_e.buf_idx) :
      ELB_ROB_W'(rel_e.buf_idx);
  assign rd_rel_err_o = (wr_rel_valid && wr_rel_rd) ? wr_rel_err : rel_err;

  // An RMW read released with its data lost (the uncorrectable path: every read of the buffer
  // leaves with err once the DFI interface is idle, so no burst of it is in flight): the ECC
  // merge retries it unless its fill was taken. RMW reads never enter the retention FIFO.
  // Registered, so the loss reaches the merge after the decoder's last fill of the read.
  logic rmw_lost_q;
  logic [ELB_WSLOT_W-1:0] rmw_lost_slot_q;
  logic rel_rd_lost;  // a read of any source released with its data lost
  logic rel_rmw_lost;

  assign rel_rd_lost = rel_valid && rel_err &&
      (rel_e.cmd inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA});
  assign rel_rmw_lost = rel_rd_lost && (rel_e.src == elb_pkg::ELB_SRC_RMW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_lost_q <= 1'b0;
    end else begin
      rmw_lost_q <= rel_rmw_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_rmw_lost) begin
      rmw_lost_slot_q <= ELB_WSLOT_W'(rel_e.buf_idx);
    end
  end

  assign rmw_lost_valid_o = rmw_lost_q;
  assign rmw_lost_slot_o  = rmw_lost_slot_q;

  // A scrub read released with its data lost: it gives no result, so the scrubber takes it out
  // of its reads in flight (the scrub reads still queued in the read pool keep their entries
  // and issue after the new init). Scrub reads never enter the retention FIFO.
  logic scrub_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_lost_q <= 1'b0;
    end else begin
      scrub_lost_q <= rel_rd_lost && (rel_e.src == elb_pkg::ELB_SRC_SCRUB);
    end
  end

  assign scrub_lost_o = scrub_lost_q;

  // A read of any source leaving the replay buffer by age (not in a flush): its last delivery
  // is final. Registered: the release path into the data buffers is not loaded further.
  logic ecc_rd_leave_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_rd_leave_q <= 1'b0;
    end else begin
      ecc_rd_leave_q <= rel_valid && rb_rel_en &&
          (rel_e.cmd inside {elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA});
    end
  end

  assign ecc_rd_leave_o = ecc_rd_leave_q;
  assign ecc_rp_drive_o = rp_drive;

  // Replay list: entry idx of the retention FIFO (older), then of the replay buffer.
  logic [LPTR_W-1:0] rp_idx;
  logic [LCNT_W-1:0] rp_count;
  logic rp_in_wret;
  logic rp_rd_chk;
  entry_t rp_entry;

  assign rp_count = LCNT_W'(wr_count) + LCNT_W'(rb_count);
  assign rp_in_wret = (LCNT_W'(rp_idx) < LCNT_W'(wr_count));
  assign wr_idx = PTR_W'(rp_idx);
  assign rb_idx = PTR_W'(LCNT_W'(rp_idx) - LCNT_W'(wr_count));
  assign rp_entry = rp_in_wret ? wr_entry : rb_entry;
  assign wr_rd_chk = rp_rd_chk && rp_in_wret;
  assign rb_rd_chk = rp_rd_chk && !rp_in_wret;

  // ------------------------------------------------------------------------------------------
  // Alert sequencer and command mux
  // ------------------------------------------------------------------------------------------
  logic rp_stop;
  logic rp_rfw;  // the sequencer's refresh window
  logic rfw_want;  // an urgent refresh owed or a PHY update request, and room for a REF
  logic upd_busy;  // a DFI update handshake runs at the pins
  logic rfw_show_q;  // the refresh unit's request may be shown to the command scheduler
  logic foreign_pend;  // a request of another maintenance source shown and not yet granted
  logic pwr_quiet;  // every rank active, no power command requested or granted two cycles
  logic lp_open;  // the sequencer holds: the power unit's requests are shown
  row_issue_t rp_row;
  col_issue_t rp_col;
  logic flt_ca_ce;
  logic flt_ca_ue;
  logic rp_active;
  logic rp_stopped;
  logic [3:0] rp_attempts;
  logic [7:0] rp_last_len;
  logic full_stop_q;
  logic crc_ce;  // a retry with a write-CRC pulse succeeded
  logic crc_ue;  // a retry passed CRC_CTRL.RETRY_MAX
  logic crc_retry;  // a replay of a sequence with a write-CRC pulse starts
  logic [31:0] crc_win_first;
  logic [31:0] crc_win_last;
  logic rp_capture;  // the hold ends in a replay: the kept REFs are handed back
  logic back_busy;  // REFs handed back at the capture still pulsing to the refresh unit

  elb_safety_replay #(
      .CFG        (CFG),
      .entry_t    (entry_t),
      .row_issue_t(row_issue_t),
      .col_issue_t(col_issue_t),
      .maint_req_t(maint_req_t)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_i          (csr_i),
      .alert_i        (alert_q),
      .par_evt_i      (alert_par),
      .crc_evt_i      (alert_crc),
      .ret_on_i       (ret_on),
      .rd_lost_i      (flt_wdog[elb_pkg::ELB_WDOG_RDDATA]),
      .foreign_pend_i (foreign_pend),
      .foreign_issue_i(foreign_issue),
      .rfw_want_i     (rfw_want),
      .back_busy_i    (back_busy),
      .upd_busy_i     (upd_busy),
      .pwr_quiet_i    (pwr_quiet),
      .lp_open_o      (lp_open),
      .foreign_cmd_i  (row_issue_i.cmd),
      .dfi_idle_i     (dfi_idle_i),
      .init_start_i   (init_start_i),
      .train_i        (train_i),
      .rb_count_i     (rp_count),
      .rb_rd_pending_i(rb_rd_pending),
      .rb_entry_i     (rp_entry),
      .rb_idx_o       (rp_idx),
      .rb_count_en_o  (rb_count_en),
      .rb_flush_o     (rb_flush),
      .rb_flush_err_o (rb_flush_err),
      .rb_rd_chk_o    (rp_rd_chk),
      .capture_o      (rp_capture),
      .stop_o         (rp_stop),
      .maint_valid_o  (maint_valid_o),
      .maint_o        (maint_o),
      .maint_ready_i  (maint_ready_i),
      .row_o          (rp_row),
      .col_o          (rp_col),
      .drive_o        (rp_in_replay),
      .rfw_o          (rp_rfw),
      .upd_hold_o     (upd_hold_o),
      .rd_discard_o   (rd_discard_o),
      .rd_flush_o     (rd_flush_o),
      .flt_ce_o       (flt_ca_ce),
      .flt_ue_o       (flt_ca_ue),
      .crc_ce_o       (crc_ce),
      .crc_ue_o       (crc_ue),
      .crc_retry_o    (crc_retry),
      .win_first_o    (crc_win_first),
      .win_last_o     (crc_win_last),
      .active_o       (rp_active),
      .stopped_o      (rp_stopped),
      .attempts_o     (rp_attempts),
      .last_len_o     (rp_last_len)
  );

  // REF hand-back: a REF recorded in the window of a CA parity alert may have been ignored by
  // its device; the replay does not send it again, the refresh unit owes it once more.
  logic [NR-1:0] ref_push;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      ref_push[r] = push_row && (row_issue_i.cmd == elb_pkg::ELB_CMD_REF) && row_issue_i.cs[r];
    end
  end

  elb_safety_refback #(
      .NR(NR)
  ) u_refback (
      .clk      (clk),
      .rst_n    (rst_n),
      .win_i    (win),
      .push_i   (ref_push),
      .alert_i  (alert_q),
      .par_i    (alert_par),
      .capture_i(rp_capture),
      .clear_i  (rb_flush),
      .sr_i     (rank_sr_i),
      .back_o   (ref_back_o)
  );

  assign back_busy = |ref_back_o;

  // Issue stop near a full buffer (registered; one more command may still issue).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_stop_q <= 1'b0;
    end else begin
      full_stop_q <= (32'(rb_count) >= FULL_STOP) || (32'(wr_count) >= FULL_STOP);
    end
  end

  assign maint_stop_o  = {NR{rp_stop || full_stop_q}};
  assign safety_stop_o = rp_stopped;
  assign rp_active_o   = rp_active;

  // Maintenance gate: while the sequence runs, requests of the other sources are not shown to
  // the command scheduler (they wait, as with any request not granted), except one already
  // shown before, which stays shown until its grant (valid/ready). The sequencer starts the
  // replay only once none of those is pending, so no other source's command comes between the
  // replayed commands, which the scheduler does not see.
  localparam logic [NM-1:0] OWN = NM'(1) << elb_pkg::ELB_MAINT_SAFETY;
  // The command scheduler puts a maintenance command on row_issue_i this many cycles after its
  // grant (command scheduler specification, "Timing model").
  localparam int unsigned GNT_ISSUE = 2;

  logic [NM-1:0] shown_q;  // shown to the scheduler in the last cycle and not granted
  logic [GNT_ISSUE-1:0] own_gnt_q;  // bit i: this unit's maintenance grant i + 1 cycles ago
  logic [GNT_ISSUE-1:0] fg_gnt_q;  // bit i: another source's maintenance grant i + 1 cycles ago

  // Refresh window: an urgent refresh owed or a PHY update request keeps the sequencer in
  // ST_RFW before its PREA (every command so far went through the command scheduler, which
  // keeps their timing) or before its next MR5 write or replay step (every bank closed, the
  // replayed commands' times elapsed); only the refresh unit's requests are shown then, one
  // at a time (a new one once the last one is on row_issue_i), and the DFI update handshakes
  // are not held off, so the refresh unit serves the PHY update (before an urgent refresh) and
  // finishes an operation it had begun. Each REF issued there is recorded (replayed after a
  // restart), so the window needs room for it. A PHY request is waited for only after init
  // (before it the refresh unit answers none). The show is registered (it adds one flop term to
  // the request lines, like shown_q): from the window, the wish and no foreign request pending
  // or granted in the cycle before, so a show never outlasts the window and one request is in
  // flight at most.
  localparam logic [NM-1:0] REF_SRC = NM'(1) << elb_pkg::ELB_MAINT_REFRESH;

  assign rfw_want = ((ref_urgent_i != '0) || (dfi_phyupd_req_i && init_done_i)) &&
      (32'(rb_count) + 1 < DEPTH);
  // The DFI command interface stays idle while an update is requested by the controller or
  // acknowledged (DDR PHY Interface specification, "Update interface"); dfi_ctrlupd_ack can
  // outlast the request (the refresh unit keeps its stop until it falls).
  assign upd_busy = dfi_ctrlupd_req_i || dfi_ctrlupd_ack_i || dfi_phyupd_ack_i;

  // Ranks in power-down or self-refresh at an alert: the device takes no command but the exit
  // while CKE is low, so the PREA of the sequence could never be granted. The sequence wakes
  // the power unit (pwr_wake_o, from the cycle after the alert to the resume: no rank enters a
  // low-power state, every rank in one exits) and, while it holds, shows the power unit's
  // requests (the exits, and an entry or PREA held from before the alert, which the wake then
  // undoes); it leaves the hold only once every rank is active, nothing is requested and the
  // last power command granted has issued (pwr_quiet), so none comes after its PREA.
  localparam logic [NM-1:0] PWR_SRC = NM'(1) << elb_pkg::ELB_MAINT_POWER;

  logic [GNT_ISSUE-1:0] pwr_gnt_q;  // bit i: a power command granted i + 1 cycles ago

  assign pwr_wake_o = rp_active;
  assign pwr_quiet = pwr_awake_i && (pwr_gnt_q == '0);

  assign maint_sched_valid_o = (maint_src_valid_i & ~OWN & ({NM{!rp_stop}} | shown_q |
      (REF_SRC & {NM{rfw_show_q}}) | (PWR_SRC & {NM{lp_open}}))) | (maint_src_valid_i & OWN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= '0;
      own_gnt_q <= '0;
      fg_gnt_q <= '0;
      pwr_gnt_q <= '0;
      rfw_show_q <= 1'b0;
    end else begin
      rfw_show_q <= rp_rfw && rfw_want && !foreign_pend &&
          !(|(maint_sched_valid_o & maint_src_ready_i & ~OWN));
      shown_q <= maint_sched_valid_o & ~maint_src_ready_i;
      own_gnt_q <= {own_gnt_q[GNT_ISSUE-2:0], maint_valid_o && maint_ready_i};
      fg_gnt_q <= {fg_gnt_q[GNT_ISSUE-2:0], |(maint_sched_valid_o & maint_src_ready_i & ~OWN)};
      pwr_gnt_q <= {pwr_gnt_q[GNT_ISSUE-2:0], |(maint_sched_valid_o & maint_src_ready_i & PWR_SRC)};
    end
  end

  // A foreign request is pending from its showing until its command is on row_issue_i: the
  // sequencer sees the foreign command in the cycle it issues (foreign_issue) and must not
  // leave its wait before, nor in that cycle (the wait it loads applies from the next one).
  assign foreign_pend = |(shown_q & ~OWN) || |fg_gnt_q;
  assign own_issue = own_gnt_q[GNT_ISSUE-1];
  assign foreign_issue = row_issue_i.valid && row_issue_i.maint && !own_issue;

  // The drive starts in the cycle the sequence's first PREA (MRS during training) is on
  // row_issue_i. The stop holds ACT and column commands from the cycle after the alert, but a
  // bank-machine PRE may still be picked up to the cycle before that PREA's grant (its issue is
  // two cycles after its pick, so before the PREA's); from the PREA on the bank machines have
  // every bank closed and request no PRE, and the command scheduler grants no bank command to
  // the PREA's ranks in the two cycles after its grant. So no bank-machine command issues from
  // the start of the drive to the resume, and the sequence's own PREA and MRS are not recorded.
  logic drive_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drive_on_q <= 1'b0;
    end else if (!rp_in_replay) begin
      drive_on_q <= 1'b0;
    end else if (own_issue) begin
      drive_on_q <= 1'b1;
    end
  end

  assign rp_drive = rp_in_replay && (drive_on_q || own_issue);

  // Command mux: the replayed command in the cycles the sequencer drives one, else the command
  // scheduler's issue registers (which issue nothing to a stopped rank).
  assign row_issue_o = rp_row.valid ? rp_row : row_issue_i;
  assign col_issue_o = rp_col.valid ? rp_col : col_issue_i;

  // ------------------------------------------------------------------------------------------
  // CA parity injection: invert dfi_parity_in on the next CA_COUNT commands
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RP = CFG.row_phase;
  localparam int unsigned CP = CFG.col_phase;

  logic ca_en_q;
  logic ca_arm;
  logic [7:0] ca_left_q;
  logic ca_cmd;
  logic [7:0] ca_count;
  logic [7:0] inj_count_q;

  assign ca_arm = csr_i.fault_inject[elb_pkg::ELB_FLT_CA_PAR_CE] &&
      (!ca_en_q || csr_i.safety.inj_sticky);
  assign ca_cmd = row_issue_o.valid || col_issue_o.valid;
  assign ca_count = (csr_i.safety.inj_ca_count == '0) ? 8'd1 : csr_i.safety.inj_ca_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_en_q   <= 1'b0;
      ca_left_q <= '0;
    end else begin
      ca_en_q <= csr_i.fault_inject[elb_pkg::ELB_FLT_CA_PAR_CE];
      if (ca_left_q != '0) begin
        if (ca_cmd) ca_left_q <= ca_left_q - 1'b1;
      end else if (ca_arm) begin
        ca_left_q <= ca_count;
      end
    end
  end

  // One command a cycle is inverted: the row-slot one when there is one.
  always_comb begin
    par_inv_o = '0;
    if (ca_left_q != '0) begin
      if (row_issue_o.valid) begin
        par_inv_o[RP] = 1'b1;
      end else if (col_issue_o.valid) begin
        par_inv_o[CP] = 1'b1;
      end
    end
  end

  // One-shot arming of the write-data injection (ECC_CE or ECC_UE enabled) and of the RAM parity
  // injection (RAM_PARITY enabled): a 0-to-1 write of the enable arms one injection, cleared
  // when it has been made or the enable is written 0. In sticky mode the enable arms directly.
  localparam int unsigned INJ_ECC = 0;
  localparam int unsigned INJ_RAM = 1;

  logic [1:0] arm_en;
  logic [1:0] arm_en_q;
  logic [1:0] arm_done;
  logic [1:0] arm_pend_q;

  assign arm_en[INJ_ECC] = csr_i.fault_inject[elb_pkg::ELB_FLT_ECC_CE] ||
      csr_i.fault_inject[elb_pkg::ELB_FLT_ECC_UE];
  assign arm_en[INJ_RAM] = csr_i.fault_inject[elb_pkg::ELB_FLT_RAM_PARITY];
  assign arm_done = {ram_done, ecc_inj_done_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_en_q   <= '0;
      arm_pend_q <= '0;
    end else begin
      arm_en_q <= arm_en;
      for (int unsigned k = 0; k < 2; k++) begin
        if (arm_en[k] && !arm_en_q[k] && !csr_i.safety.inj_sticky) begin
          arm_pend_q[k] <= 1'b1;
        end else if (arm_done[k] || !arm_en[k]) begin
          arm_pend_q[k] <= 1'b0;
        end
      end
    end
  end

  // The encoder registers its done pulse after the injected burst; the arm drops with it (the
  // pending bit one cycle later), so a one-shot hits one burst even with a burst every cycle.
  assign ecc_inj_arm_o = csr_i.safety.inj_sticky ? arm_en[INJ_ECC]
                                                 : (arm_pend_q[INJ_ECC] && !ecc_inj_done_i);

  // RAM parity: into the next write of the RAM kind RAM_SEL. The data buffers make it in the
  // cycle of the write (done combinational from the arm), so the one-shot arm is the pending bit
  // alone: it clears the cycle after.
  logic ram_arm;

  assign ram_arm = csr_i.safety.inj_sticky ? arm_en[INJ_RAM] : arm_pend_q[INJ_RAM];
  assign par_inv_arm_o = {
    ram_arm && (csr_i.safety.inj_ram_sel == elb_pkg::ELB_PAR_ROB),
    ram_arm && (csr_i.safety.inj_ram_sel == elb_pkg::ELB_PAR_WSRAM)
  };
  assign rbuf_inv_done = ram_arm && (csr_i.safety.inj_ram_sel == elb_pkg::ELB_PAR_RBUF) &&
      (push_row || push_col);
  assign ram_done = par_inv_done_i || rbuf_inv_done || afifo_inv_done_i;

  // Async FIFO injection: one FIFO of one port, made at its next core-side transfer. A channel
  // or port number outside the configured ones selects none (the injection stays pending).
  always_comb begin
    afifo_inv_arm_o = '0;
    for (int unsigned p = 0; p < CFG.num_ports; p++) begin
      for (int unsigned c = 0; c < NA; c++) begin
        afifo_inv_arm_o[p][c] = ram_arm && (csr_i.safety.inj_ram_sel == elb_pkg::ELB_PAR_AFIFO) &&
            (32'(csr_i.safety.inj_afifo_port) == p) && (32'(csr_i.safety.inj_afifo_ch) == c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_count_q <= '0;
    end else begin
      inj_count_q <= inj_count_q + 8'(par_inv_o != '0) + 8'(ecc_inj_done_i) + 8'(ram_done);
    end
  end

  // ------------------------------------------------------------------------------------------
  // DFI watchdogs
  // ------------------------------------------------------------------------------------------
  logic [elb_pkg::ELB_WDOG_NUM-1:0] wdog_sts;

  elb_safety_wdog #(
      .NPH(NPH)
  ) u_wdog (
      .clk                (clk),
      .rst_n              (rst_n),
      .tmo_init_i         (csr_i.safety.tmo_init),
      .ctrlupd_max_i      (csr_i.maint.ctrlupd_max),
      .phyupd_resp_i      (csr_i.maint.phyupd_resp),
      .lp_wake_max_i      (csr_i.pwr.lp_wake_max),
      .tmo_rd_i           (csr_i.safety.tmo_rd),
      .phyupd_max_i       (csr_i.maint.phyupd_max),
      .clr_i              (csr_i.safety.wdog_clr),
      .rd_flush_i         (rd_flush_o),
      .dfi_init_start_i   (dfi_init_start_i),
      .dfi_init_complete_i(dfi_init_complete_i),
      .dfi_ctrlupd_req_i  (dfi_ctrlupd_req_i),
      .dfi_ctrlupd_ack_i  (dfi_ctrlupd_ack_i),
      .dfi_phyupd_req_i   (dfi_phyupd_req_i),
      .dfi_phyupd_type_i  (dfi_phyupd_type_i),
      .dfi_phyupd_ack_i   (dfi_phyupd_ack_i),
      .dfi_lp_ctrl_req_i  (dfi_lp_ctrl_req_i),
      .dfi_lp_data_req_i  (dfi_lp_data_req_i),
      .dfi_lp_ack_i       (dfi_lp_ack_i),
      .dfi_rddata_en_i    (dfi_rddata_en_i),
      .dfi_rddata_valid_i (dfi_rddata_valid_i),
      .flt_o              (flt_wdog),
      .sts_o              (wdog_sts)
  );

  // ------------------------------------------------------------------------------------------
  // Fault reporting: the other units' detectors and this unit's own
  // ------------------------------------------------------------------------------------------
  logic [NF-1:0][NS-1:0] flt_src;
  logic [NF-1:0] fault_sts;
  logic [NF-1:0][CFG.cnt_w-1:0] fault_cnt;
  logic fault_irq;

  always_comb begin
    flt_src = flt_src_i;
    flt_src[elb_pkg::ELB_FLT_CA_PAR_CE][0] = flt_ca_ce;
    flt_src[elb_pkg::ELB_FLT_CA_PAR_UE][0] = flt_ca_ue;
    // Retention off: each write-CRC pulse at its end; on: the retry's outcome.
    flt_src[elb_pkg::ELB_FLT_WRITE_CRC] = ret_on ? NS'(crc_ce || crc_ue) : NS'(alert_crc);
    flt_src[elb_pkg::ELB_FLT_DFI_TIMEOUT] = NS'(flt_wdog);
    flt_src[elb_pkg::ELB_FLT_RAM_PARITY][int'(elb_pkg::ELB_PAR_RBUF)] = rbuf_perr || wret_perr;
  end

  // Parity status per RAM kind (W1C), from the RAM_PARITY sources (bit = elb_par_ram_e).
  logic [elb_pkg::ELB_PAR_RAMS-1:0] par_sts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_sts_q <= '0;
    end else begin
      par_sts_q <= (par_sts_q & ~csr_i.safety.par_clr) |
          flt_src[elb_pkg::ELB_FLT_RAM_PARITY][elb_pkg::ELB_PAR_RAMS-1:0];
    end
  end

  // Kind of WRITE_CRC: uncorrectable with the retry off, and after an uncorrectable write-CRC
  // fault until software clears its status bit. Retry counts (saturating, CNT_CTRL.CLEAR).
  logic crc_ue_seen_q;
  logic crc_kind_ue;
  logic [15:0] crc_retries_q;
  logic [7:0] crc_ue_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_ue_seen_q <= 1'b0;
      crc_retries_q <= '0;
      crc_ue_cnt_q  <= '0;
    end else begin
      if (ret_on && crc_ue) begin
        crc_ue_seen_q <= 1'b1;
      end else if (csr_i.safety.fault_clr[elb_pkg::ELB_FLT_WRITE_CRC]) begin
        crc_ue_seen_q <= 1'b0;
      end
      if (cnt_clr_i) begin
        crc_retries_q <= '0;
        crc_ue_cnt_q  <= '0;
      end else begin
        if (crc_retry && (crc_retries_q != '1)) crc_retries_q <= crc_retries_q + 1'b1;
        if (crc_ue && (crc_ue_cnt_q != '1)) crc_ue_cnt_q <= crc_ue_cnt_q + 1'b1;
      end
    end
  end

  assign crc_kind_ue = !csr_i.safety.crc_retry_en || crc_ue_seen_q;

  // The programmable classes' kinds on their bits; the other bits are not read.
  logic [NF-1:0] fw_prog_ue;

  always_comb begin
    fw_prog_ue = '0;
    fw_prog_ue[elb_pkg::ELB_FLT_FIREWALL] = fw_fault_ue_i;
    fw_prog_ue[elb_pkg::ELB_FLT_WRITE_CRC] = crc_kind_ue;
  end

  elb_safety_flt #(
      .NF   (NF),
      .NS   (NS),
      .CW   (CFG.cnt_w),
      .IS_UE   (elb_pkg::ELB_FAULT_IS_UE),
      .PROG_CLS(elb_pkg::ELB_FAULT_PROG)
  ) u_flt (
      .clk       (clk),
      .rst_n     (rst_n),
      .src_i     (flt_src),
      .clr_i     (csr_i.safety.fault_clr),
      .cnt_clr_i (cnt_clr_i),
      .irq_en_i  (csr_i.safety.fault_irq_en),
      .prog_ue_i (fw_prog_ue),
      .sts_o     (fault_sts),
      .cnt_o     (fault_cnt),
      .fault_ce_o(fault_ce_o),
      .fault_ue_o(fault_ue_o),
      .irq_o     (fault_irq)
  );

  // ------------------------------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------------------------------
  always_comb begin
    sts_o = '0;
    sts_o.fault_sts = fault_sts;
    for (int unsigned c = 0; c < NF; c++) begin
      sts_o.fault_cnt[c] = 32'(fault_cnt[c]);
    end
    sts_o.fault_irq = fault_irq;
    sts_o.replay_active = rp_active;
    sts_o.stopped = rp_stopped;
    sts_o.replay_attempts = rp_attempts;
    sts_o.replay_last_len = rp_last_len;
    sts_o.rbuf_occupancy = 8'(rb_count);
    sts_o.wdog_sts = wdog_sts;
    sts_o.inj_pend[0] = arm_pend_q[INJ_ECC];
    sts_o.inj_pend[1] = (ca_left_q != '0);
    sts_o.inj_pend[2] = arm_pend_q[INJ_RAM];
    sts_o.par_sts = par_sts_q;
    sts_o.inj_count = inj_count_q;
    sts_o.bist_done = bist_done_i;
    sts_o.bist_fail = bist_fail_i;
    sts_o.bist_step = bist_step_i;
    sts_o.alert_crc_cnt = alert_crc_cnt;
    sts_o.alert_par_cnt = alert_par_cnt;
    sts_o.glitch_cnt = alert_glitch_cnt;
    sts_o.alert_width = alert_last_width;
    sts_o.alert_class = alert_last_class;
    sts_o.crc_retries = crc_retries_q;
    sts_o.crc_ue_cnt = crc_ue_cnt_q;
    sts_o.crc_retained = 8'(wr_count);
    sts_o.crc_win_first = crc_win_first;
    sts_o.crc_win_last = crc_win_last;
    sts_o.crc_kind_ue = crc_kind_ue;
  end

  // Classes whose detectors live in this unit are driven here, not by the other units.
  logic unused_src;
  assign unused_src = ^{flt_src_i[elb_pkg::ELB_FLT_CA_PAR_CE],
                        flt_src_i[elb_pkg::ELB_FLT_WRITE_CRC],
                        flt_src_i[elb_pkg::ELB_FLT_CA_PAR_UE],
                        flt_src_i[elb_pkg::ELB_FLT_DFI_TIMEOUT], csr_i, rel_e, wr_rel_e};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // After the wait of step 2 every rank is awake and the power unit, woken, requests nothing
  // until the resume: no power command comes between the sequence's commands.
  a_pwr_quiet_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_in_replay |-> !maint_src_valid_i[elb_pkg::ELB_MAINT_POWER])
  else $error("elb_safety: a power-state request after the hold of an alert sequence");
  // In the uncorrectable stop no maintenance command of another source issues (the stop waits
  // for a request shown before it).
  a_no_foreign_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) rp_stopped |-> !foreign_issue)
  else $error("elb_safety: a maintenance command of another source in the uncorrectable stop");
  // The replayed commands bypass the command scheduler: it must issue nothing meanwhile.
  a_no_issue_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_drive |-> !(row_issue_i.valid && row_issue_i.maint == 1'b0) && !col_issue_i.valid)
  else $error("elb_safety: the command scheduler issued a bank command during a replay");
  a_no_mux_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rp_row.valid && row_issue_i.valid) && !(rp_col.valid && col_issue_i.valid))
  else $error("elb_safety: a replayed command and a scheduler command in one slot");
  // No replayed command comes before the sequence's first PREA or MRS is on the pins (the
  // registered command of a step a restart interrupts comes in the first cycle of the hold).
  a_replay_in_drive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rp_row.valid || rp_col.valid) |-> (rp_drive || $past(
      rp_drive
  )))
  else $error("elb_safety: replayed command before the sequence drives");
  // No command of the sequence reaches the pins while a DFI update handshake runs.
  a_no_cmd_in_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rp_row.valid || rp_col.valid || own_issue) |-> !upd_busy)
  else $error("elb_safety: alert sequence command during a DFI update");
  a_own_issue_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_issue |-> row_issue_i.valid && row_issue_i.maint)
  else $error("elb_safety: own maintenance command not on row_issue_i at its issue latency");
  // One read release per cycle: the replay buffer's head read waits while the retention FIFO
  // releases a read.
  a_rd_rel_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_rel_valid && wr_rel_rd && rel_valid && rel_is_rd && !rel_hold))
  else $error("elb_safety: two read releases in one cycle");
  // A read released as lost has no burst in flight (its data can no longer reach a fill).
  a_lost_rd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_valid && rel_err) |-> dfi_idle_i)
  else $error("elb_safety: read released as lost while the DFI interface has a read in flight");
  a_hold_port_rd :
  assert property (@(posedge clk) disable iff (!rst_n) (push_col && hold_col) |-> col_port_rd)
  else $error("elb_safety: held flag on a command that is not a port read");
  // Nothing leaves the retention FIFO while the sequencer runs, except when it is emptied.
  a_wret_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_rel_valid && !rb_flush) |-> rb_rel_en)
  else $error("elb_safety: retention FIFO release during the alert sequence");
  // With retention off no read is held and the retention FIFO stays empty.
  a_wret_off_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (!ret_on && $past(
      !ret_on
  ) && $past(
      wr_count == '0
  )) |-> (wr_count == '0))
  else $error("elb_safety: retention FIFO holds an entry with retention off");
`endif

endmodule : elb_safety
