// elb_txn_sched: transaction scheduler, the first scheduler level (doc/units/txn.rst).
//
// Function: read and write pools in flops with per-bank logical queues; row-hit bits by event
//   from an own open-row table; same-address ordering (RAW forwarding or wait, WAR, WAW);
//   per-bank pick with high-priority reads, source grouping with a cap or FR-FCFS, read
//   promotion, write-drain runs with run limits and urgent writes; per bank a candidate register
//   in index form (entry index and its own bits) whose next candidate moves up at the end of the
//   column grant cycle; pool read ports for the granted row and column commands; forwarding
//   requests, exclusive snoop, write timeout, status. Internal requests (elb_txn_rmw): partial
//   writes become locked read-modify-writes with an internal read of their granule; scrub reads
//   enter at the lowest priority; write-backs of corrected data enter the write pool.
// Latency: an insertion in k is the candidate of an empty bank in k + 1 (fast path); otherwise
//   the pick takes two stages and a load after the insertion stage (candidate from k + 5). A
//   column grant on col_rd_i in t retires its entry (free from t + 1) and the bank shows its
//   next candidate from t + 1. row_rd_o / col_rd_o are combinational from row_rd_i / col_rd_i.
// Handshakes: ins_rd_* / ins_wr_* valid/ready with registered ready (never from valid);
//   fwd_* valid/ready, valid held; cand_*, bank_hit_o level information; snoop_valid_o,
//   cap_hit_o and flt_wr_timeout_o one-cycle pulses; rd_free_o, empty_o, drain_o, rank_pend_o
//   registers.
module elb_txn_sched #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type sched_req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    parameter type col_issue_t = logic,
    parameter type row_issue_t = logic,
    parameter type fwd_req_t = logic,
    parameter type dram_addr_t = logic,
    parameter type rd_fill_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned WS_W = elb_pkg::wslot_w(CFG),  // write slot index
    localparam int unsigned WP_W = elb_pkg::port_w(CFG)  // port index
) (
    // Clock and reset
    input  logic                                clk,
    input  logic                                rst_n,
    // Registers
    input  elb_pkg::elb_csr_t                   csr_i,
    // Insertion from the port arbiter
    input  logic                                ins_rd_valid_i,
    input  req_t                                ins_rd_i,
    output logic                                ins_rd_ready_o,
    input  logic                                ins_wr_valid_i,
    input  req_t                                ins_wr_i,
    output logic                                ins_wr_ready_o,
    output logic                    [ENTRY_W:0] rd_free_o,
    // Candidates and next candidates to the bank machines (registers)
    output logic                    [   NB-1:0] cand_valid_o,
    output cand_t                   [   NB-1:0] cand_o,
    output logic                    [   NB-1:0] cand_next_valid_o,
    output cand_t                   [   NB-1:0] cand_next_o,
    output logic                    [   NB-1:0] bank_hit_o,
    // Pool read ports for the granted commands (grants from the command scheduler)
    input  gnt_t                                row_rd_i,
    output sched_req_t                          row_rd_o,
    input  gnt_t                                col_rd_i,
    output sched_req_t                          col_rd_o,
    // Issued commands from the command scheduler
    input  row_issue_t                          row_issue_i,
    input  col_issue_t                          col_issue_i,
    // Forwarding to the data buffers
    output logic                                fwd_valid_o,
    output fwd_req_t                            fwd_o,
    input  logic                                fwd_ready_i,
    // Exclusive snoop to the port front ends
    output logic                                snoop_valid_o,
    output dram_addr_t                          snoop_addr_o,
    // Drain request, scheduler state, status, events and fault
    input  logic                                drain_req_i,
    output logic                                drain_o,
    output logic                    [   NR-1:0] rank_pend_o,
    output logic                                empty_o,
    output logic                                cap_hit_o,
    output elb_pkg::elb_sched_sts_t             sts_o,
    output logic                                flt_wr_timeout_o,
    // Internal requests: counter clear, scrub port, decoded granules, RMW merge (arming, done,
    // retry of a lost read), write-back
    input  logic                                cnt_clr_i,
    input  logic                                scrub_rd_valid_i,
    input  dram_addr_t                          scrub_rd_addr_i,
    output logic                                scrub_rd_ready_o,
    output logic                                scrub_done_valid_o,
    output logic                                scrub_done_ce_o,
    output logic                                scrub_done_ue_o,
    input  logic                                fill_valid_i,
    input  rd_fill_t                            fill_i,
    output logic                                rmw_arm_valid_o,
    output logic                    [ WS_W-1:0] rmw_arm_slot_o,
    input  logic                                rmw_done_valid_i,
    input  logic                    [ WS_W-1:0] rmw_done_slot_i,
    input  logic                                rmw_done_ue_i,
    input  logic                                rmw_retry_valid_i,
    input  logic                    [ WS_W-1:0] rmw_retry_slot_i,
    input  logic                                wb_valid_i,
    input  dram_addr_t                          wb_addr_i,
    input  logic                    [ WP_W-1:0] wb_port_i,
    input  logic                    [ WS_W-1:0] wb_slot_i,
    input  logic                                wb_stale_i,
    output logic                                wb_ready_o,
    output logic                                wb_drop_valid_o,
    output logic                    [ WS_W-1:0] wb_drop_slot_o,
    input  logic                                wb_lost_i,
    input  logic                                wb_pend_i,
    output elb_pkg::elb_rmw_sts_t               rmw_sts_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and parameter checks
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RN = CFG.rd_pool;
  localparam int unsigned WN = CFG.wr_pool;
  localparam int unsigned RD_IW = elb_pkg::idx_w(RN);
  localparam int unsigned WR_IW = elb_pkg::idx_w(WN);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned ID_W = CFG.axi_id_w;
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned ROW_W = CFG.row_w;
  localparam int unsigned TS_W = CFG.ts_w;
  // Age key of the candidates: the stamp bits ts_w - 1 down to AGE_LSB (cand.ts, low bits 0).
  localparam int unsigned AGE_LSB = 4;
  localparam int unsigned KEY_W = TS_W - AGE_LSB;
  // Stamps: reads cover the 12-bit promotion threshold, writes the 16-bit write timeout, with
  // one bit of headroom each; cand.ts is the low ts_w bits.
  localparam int unsigned RD_STAMP_W = (TS_W > 13) ? TS_W : 13;
  localparam int unsigned WR_STAMP_W = (TS_W > 17) ? TS_W : 17;
  localparam int unsigned NOW_W = WR_STAMP_W;
  localparam int unsigned RCNT_W = $clog2(RN + 1);
  localparam int unsigned WCNT_W = $clog2(WN + 1);

  localparam sched_req_t CHK_REQ = '0;
  localparam cand_t CHK_CAND = '0;
  localparam gnt_t CHK_GNT = '0;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_txn_sched: configuration outside the supported bounds");
  end
  if ((RN < 4) || (WN < 4) || (WN > 63)) begin : g_chk_pool
    $error("elb_txn_sched: pools need rd_pool >= 4 and 4 <= wr_pool <= 63");
  end
  if ((TS_W < 6) || (TS_W > 17)) begin : g_chk_ts
    $error("elb_txn_sched: ts_w must be within 6..17, got %0d", TS_W);
  end
  if (($bits(CHK_REQ.entry) != ENTRY_W) || ($bits(CHK_REQ.ts) != TS_W)) begin : g_chk_req
    $error("elb_txn_sched: sched_req_t does not match the configuration");
  end
  if (($bits(CHK_CAND.entry) != ENTRY_W) || ($bits(CHK_CAND.ts) != TS_W)) begin : g_chk_cand
    $error("elb_txn_sched: cand_t does not match the configuration");
  end
  if (($bits(CHK_GNT.entry) != ENTRY_W) || ($bits(CHK_GNT.bank) != BANK_W)) begin : g_chk_gnt
    $error("elb_txn_sched: gnt_t does not match the configuration");
  end
  if ((RCNT_W > ENTRY_W + 1) || (ENTRY_W < RD_IW) || (ENTRY_W < WR_IW)) begin : g_chk_free
    $error("elb_txn_sched: entry index or rd_free_o too narrow for the pools");
  end

  // ------------------------------------------------------------------------------------------
  // Time stamp counter (free running)
  // ------------------------------------------------------------------------------------------
  logic [NOW_W-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + NOW_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bank state: open-row table, last-served source, grouping run
  // ------------------------------------------------------------------------------------------
  logic evt_act;
  logic evt_pre;
  logic evt_rank_close;
  logic evt_ap;
  logic [BANK_W-1:0] evt_ap_bank;
  logic [NB-1:0] tab_open;
  logic [NB-1:0][ROW_W-1:0] tab_row;
  logic [NB-1:0] open_next;
  logic [NB-1:0] act_here;
  logic [NB-1:0] row_evt;
  logic [ROW_W-1:0] act_row;
  logic [NB-1:0] last_valid;
  logic [NB-1:0] last_write;
  logic [NB-1:0][PORT_W-1:0] last_port;
  logic [NB-1:0][ID_W-1:0] last_id;
  logic [NB-1:0] mode_run;
  logic [NB-1:0] mode_cap;
  logic [NB-1:0] at_cap1;
  logic grp_en;
  logic cap_one;
  logic [PORT_W-1:0] gnt_port;
  logic [ID_W-1:0] gnt_id;
  logic gnt_same;
  logic gnt_hit;
  logic gnt_other;

  // ------------------------------------------------------------------------------------------
  // Entry state: pools, ordering, age monitors, forwarding, retirement, eligibility
  // ------------------------------------------------------------------------------------------
  logic col_col;
  logic col_rd;
  logic col_wr;
  logic [RD_IW-1:0] col_rd_idx;
  logic [WR_IW-1:0] col_wr_idx;
  logic [RN-1:0] rd_retire;
  logic [WN-1:0] wr_retire;
  logic [WN-1:0] wr_retire_col;
  logic [RN-1:0] rd_retire_col;
  logic [RN-1:0] fwd_fire;
  logic [RN-1:0] fwd_busy;
  logic rd_ready;
  logic [RD_IW-1:0] rd_ins_idx;
  logic [RN-1:0] rd_new;
  logic rd_new_nodep;
  logic [RN-1:0] rd_valid;
  logic [RN-1:0] rd_valid_next;
  logic [RN-1:0] rd_hit;
  logic [RN-1:0] rd_hit_next;
  logic [RN-1:0] rd_hit_evt;
  logic [RN-1:0] rd_same_now;
  logic [RN-1:0] rd_gnt_other;
  dram_addr_t [RN-1:0] rd_addr;
  logic [RN-1:0][BANK_W-1:0] rd_bank;
  logic [NB-1:0][RN-1:0] rd_member;
  logic [RN-1:0][PORT_W-1:0] rd_port;
  logic [RN-1:0][ID_W-1:0] rd_id;
  logic [RN-1:0][BUF_W-1:0] rd_buf;
  logic [RCNT_W-1:0] rd_cnt;
  logic [RCNT_W-1:0] rd_free_cnt;
  logic [RN-1:0][RN-1:0] rd_older;
  logic [RN-1:0][RN-1:0] rd_sb;
  logic wr_ready;
  logic [WR_IW-1:0] wr_ins_idx;
  logic [WN-1:0] wr_alloc;
  logic [WN-1:0] wr_new;
  logic wr_new_nodep;
  logic [WN-1:0] wr_valid;
  logic [WN-1:0] wr_valid_next;
  logic [WN-1:0] wr_hit;
  logic [WN-1:0] wr_hit_next;
  logic [WN-1:0] wr_hit_evt;
  logic [WN-1:0] wr_same_now;
  logic [WN-1:0] wr_gnt_other;
  dram_addr_t [WN-1:0] wr_addr;
  logic [WN-1:0][BANK_W-1:0] wr_bank;
  logic [NB-1:0][WN-1:0] wr_member;
  logic [WN-1:0][PORT_W-1:0] wr_port;
  logic [WN-1:0][ID_W-1:0] wr_id;
  logic [WN-1:0][BUF_W-1:0] wr_buf;
  logic [WN-1:0] wr_full;
  logic [WCNT_W-1:0] wr_cnt;
  logic [WN-1:0][WN-1:0] wr_older;
  logic [WN-1:0][WN-1:0] wr_sb;
  elb_pkg::elb_src_e [RN-1:0] rd_src;
  elb_pkg::elb_src_e [WN-1:0] wr_src;
  logic [WN-1:0] wr_wb;
  logic wr_new_waw;
  logic [RN-1:0] rd_dep;
  logic [RN-1:0] rd_fwd;
  logic [RN-1:0] rd_fwd_next;
  logic [RN-1:0] rd_fwd_keep;
  logic [WN-1:0] wr_waw;
  logic [WN-1:0] wr_hold;
  logic wr_timeout_fire;
  logic [RN-1:0] rd_elig;
  logic [RN-1:0] rd_hp;
  logic [RN-1:0] rd_top;
  logic [RN-1:0] rd_prio;
  logic [RN-1:0] rd_same;
  logic [WN-1:0] wr_elig;
  logic [WN-1:0] wr_prio;
  logic [WN-1:0] wr_same;
  logic [RN-1:0][TS_W-1:0] rd_ts;
  logic [WN-1:0][TS_W-1:0] wr_ts;
  logic [RN-1:0][KEY_W-1:0] rd_key;
  logic [WN-1:0][KEY_W-1:0] wr_key;

  // ------------------------------------------------------------------------------------------
  // Insertion: an internal read or a port read; a port write or a write-back
  // ------------------------------------------------------------------------------------------
  logic [WN-1:0] wb_drop;
  logic rd_nodep;
  logic wr_nodep;
  logic rd_fire;
  logic wr_fire;
  logic port_rd_ready;
  logic intl_fire;
  req_t intl_req;
  elb_pkg::elb_src_e intl_src;
  logic rd_ins_valid;
  req_t rd_ins_req;
  elb_pkg::elb_src_e rd_ins_src;
  logic wr_ins_valid;
  req_t wr_ins_req;
  elb_pkg::elb_src_e wr_ins_src;
  req_t wb_req;
  logic wr_port_fire;
  logic wr_fast_ok;
  logic wr_nodep_ins;
  logic [WN-1:0] wr_full_set;
  logic [WN-1:0] wr_block;

  // Read insertion: an internal read in the cycle reserved for it, else a port read. Write
  // insertion: a port write, else a write-back.
  assign rd_ins_valid = intl_fire || (ins_rd_valid_i && port_rd_ready);
  assign rd_ins_req = intl_fire ? intl_req : ins_rd_i;
  assign rd_ins_src = intl_fire ? intl_src : elb_pkg::ELB_SRC_PORT;
  assign wr_ins_valid = ins_wr_valid_i || wb_valid_i;
  assign wr_ins_req = ins_wr_valid_i ? ins_wr_i : wb_req;
  assign wr_ins_src = ins_wr_valid_i ? elb_pkg::ELB_SRC_PORT : elb_pkg::ELB_SRC_WB;
  assign rd_fire = rd_ins_valid && rd_ready;
  assign wr_fire = wr_ins_valid && wr_ready;
  assign wr_port_fire = ins_wr_valid_i && wr_ready;
  // Only a full port write may take the empty-bank fast path: a partial write waits for its
  // merge, and a write-back may be dropped in its insertion stage.
  assign wr_fast_ok = ins_wr_valid_i && ins_wr_i.full;
  assign wr_nodep_ins = wr_nodep && wr_fast_ok;

  elb_txn_entries #(
      .CFG        (CFG),
      .req_t      (req_t),
      .gnt_t      (gnt_t),
      .row_issue_t(row_issue_t),
      .fwd_req_t  (fwd_req_t),
      .dram_addr_t(dram_addr_t),
      .KEY_W      (KEY_W),
      .NOW_W      (NOW_W),
      .RD_STAMP_W (RD_STAMP_W),
      .WR_STAMP_W (WR_STAMP_W)
  ) u_entries (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_i            (csr_i),
      .now_i            (now_q),
      .rd_ins_valid_i   (rd_ins_valid),
      .rd_ins_req_i     (rd_ins_req),
      .rd_ins_src_i     (rd_ins_src),
      .rd_nodep_i       (rd_nodep),
      .wr_ins_valid_i   (wr_ins_valid),
      .wr_ins_req_i     (wr_ins_req),
      .wr_ins_src_i     (wr_ins_src),
      .wr_nodep_ins_i   (wr_nodep_ins),
      .wr_full_set_i    (wr_full_set),
      .wr_block_i       (wr_block),
      .wb_drop_i        (wb_drop),
      .col_rd_i         (col_rd_i),
      .row_issue_i      (row_issue_i),
      .evt_act_i        (evt_act),
      .evt_pre_i        (evt_pre),
      .evt_rank_close_i (evt_rank_close),
      .evt_ap_i         (evt_ap),
      .evt_ap_bank_i    (evt_ap_bank),
      .tab_open_i       (tab_open),
      .tab_row_i        (tab_row),
      .last_valid_i     (last_valid),
      .last_write_i     (last_write),
      .last_port_i      (last_port),
      .last_id_i        (last_id),
      .gnt_port_i       (gnt_port),
      .gnt_id_i         (gnt_id),
      .fwd_valid_o      (fwd_valid_o),
      .fwd_o            (fwd_o),
      .fwd_ready_i      (fwd_ready_i),
      .col_col_o        (col_col),
      .col_rd_o         (col_rd),
      .col_wr_o         (col_wr),
      .col_rd_idx_o     (col_rd_idx),
      .col_wr_idx_o     (col_wr_idx),
      .rd_retire_o      (rd_retire),
      .wr_retire_o      (wr_retire),
      .wr_retire_col_o  (wr_retire_col),
      .rd_retire_col_o  (rd_retire_col),
      .fwd_fire_o       (fwd_fire),
      .fwd_busy_o       (fwd_busy),
      .rd_ready_o       (rd_ready),
      .rd_ins_idx_o     (rd_ins_idx),
      .rd_new_o         (rd_new),
      .rd_new_nodep_o   (rd_new_nodep),
      .rd_valid_o       (rd_valid),
      .rd_valid_next_o  (rd_valid_next),
      .rd_hit_o         (rd_hit),
      .rd_hit_next_o    (rd_hit_next),
      .rd_hit_evt_o     (rd_hit_evt),
      .rd_same_now_o    (rd_same_now),
      .rd_gnt_other_o   (rd_gnt_other),
      .rd_addr_o        (rd_addr),
      .rd_bank_o        (rd_bank),
      .rd_member_o      (rd_member),
      .rd_port_o        (rd_port),
      .rd_id_o          (rd_id),
      .rd_buf_o         (rd_buf),
      .rd_cnt_o         (rd_cnt),
      .rd_free_cnt_o    (rd_free_cnt),
      .rd_older_o       (rd_older),
      .rd_sb_o          (rd_sb),
      .wr_ready_o       (wr_ready),
      .wr_ins_idx_o     (wr_ins_idx),
      .wr_alloc_o       (wr_alloc),
      .wr_new_o         (wr_new),
      .wr_new_nodep_o   (wr_new_nodep),
      .wr_valid_o       (wr_valid),
      .wr_valid_next_o  (wr_valid_next),
      .wr_hit_o         (wr_hit),
      .wr_hit_next_o    (wr_hit_next),
      .wr_hit_evt_o     (wr_hit_evt),
      .wr_same_now_o    (wr_same_now),
      .wr_gnt_other_o   (wr_gnt_other),
      .wr_addr_o        (wr_addr),
      .wr_bank_o        (wr_bank),
      .wr_member_o      (wr_member),
      .wr_port_o        (wr_port),
      .wr_id_o          (wr_id),
      .wr_buf_o         (wr_buf),
      .wr_full_o        (wr_full),
      .wr_cnt_o         (wr_cnt),
      .wr_older_o       (wr_older),
      .wr_sb_o          (wr_sb),
      .rd_src_o         (rd_src),
      .wr_src_o         (wr_src),
      .wr_wb_o          (wr_wb),
      .wr_new_waw_o     (wr_new_waw),
      .rd_dep_o         (rd_dep),
      .rd_fwd_o         (rd_fwd),
      .rd_fwd_next_o    (rd_fwd_next),
      .rd_fwd_keep_o    (rd_fwd_keep),
      .wr_waw_o         (wr_waw),
      .wr_hold_o        (wr_hold),
      .wr_timeout_fire_o(wr_timeout_fire),
      .rd_elig_o        (rd_elig),
      .rd_hp_o          (rd_hp),
      .rd_top_o         (rd_top),
      .rd_prio_o        (rd_prio),
      .rd_same_o        (rd_same),
      .wr_elig_o        (wr_elig),
      .wr_prio_o        (wr_prio),
      .wr_same_o        (wr_same),
      .rd_ts_o          (rd_ts),
      .wr_ts_o          (wr_ts),
      .rd_key_o         (rd_key),
      .wr_key_o         (wr_key)
  );

  // ------------------------------------------------------------------------------------------
  // Candidate stage: per-bank pick of each pool, read/write choice, candidate registers
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] hits_ge1;
  logic [NB-1:0] hits_ge2;
  logic drain;

  elb_txn_select #(
      .CFG   (CFG),
      .req_t (req_t),
      .cand_t(cand_t),
      .gnt_t (gnt_t),
      .KEY_W (KEY_W)
  ) u_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_i            (csr_i),
      .rd_fire_i        (rd_fire),
      .ins_rd_i         (rd_ins_req),
      .rd_ins_idx_i     (rd_ins_idx),
      .wr_fire_i        (wr_fire && wr_fast_ok),
      .ins_wr_i         (ins_wr_i),
      .wr_ins_idx_i     (wr_ins_idx),
      .now_key_i        (now_q[TS_W-1:AGE_LSB]),
      .rd_nodep_o       (rd_nodep),
      .wr_nodep_o       (wr_nodep),
      .tab_row_i        (tab_row),
      .open_next_i      (open_next),
      .act_here_i       (act_here),
      .act_row_i        (act_row),
      .row_evt_i        (row_evt),
      .rd_elig_i        (rd_elig),
      .rd_prio_i        (rd_prio),
      .rd_hp_i          (rd_hp),
      .rd_top_i         (rd_top),
      .rd_hit_i         (rd_hit),
      .rd_same_i        (rd_same),
      .rd_member_i      (rd_member),
      .rd_bank_i        (rd_bank),
      .rd_older_i       (rd_older),
      .rd_sb_i          (rd_sb),
      .rd_valid_i       (rd_valid),
      .rd_valid_next_i  (rd_valid_next),
      .rd_retire_i      (rd_retire),
      .rd_retire_col_i  (rd_retire_col),
      .rd_hit_next_i    (rd_hit_next),
      .rd_hit_evt_i     (rd_hit_evt),
      .rd_fwd_i         (rd_fwd),
      .rd_fwd_next_i    (rd_fwd_next),
      .rd_fwd_keep_i    (rd_fwd_keep),
      .rd_fwd_busy_i    (fwd_busy),
      .rd_key_i         (rd_key),
      .rd_new_i         (rd_new),
      .rd_fwd_fire_i    (fwd_fire),
      .wr_elig_i        (wr_elig),
      .wr_prio_i        (wr_prio),
      .wr_hit_i         (wr_hit),
      .wr_same_i        (wr_same),
      .wr_member_i      (wr_member),
      .wr_bank_i        (wr_bank),
      .wr_older_i       (wr_older),
      .wr_sb_i          (wr_sb),
      .wr_valid_i       (wr_valid),
      .wr_valid_next_i  (wr_valid_next),
      .wr_retire_col_i  (wr_retire_col),
      .wr_hit_next_i    (wr_hit_next),
      .wr_hit_evt_i     (wr_hit_evt),
      .wr_key_i         (wr_key),
      .wr_new_i         (wr_new),
      .wr_cnt_i         (wr_cnt),
      .mode_run_i       (mode_run),
      .mode_cap_i       (mode_cap),
      .at_cap1_i        (at_cap1),
      .grp_en_i         (grp_en),
      .cap_one_i        (cap_one),
      .col_rd_i         (col_rd_i),
      .col_wr_i         (col_wr),
      .gnt_same_i       (gnt_same),
      .gnt_hit_i        (gnt_hit),
      .drain_req_i      (drain_req_i),
      .drain_o          (drain),
      .cand_valid_o     (cand_valid_o),
      .cand_o           (cand_o),
      .cand_next_valid_o(cand_next_valid_o),
      .cand_next_o      (cand_next_o),
      .bank_hit_o       (bank_hit_o),
      .hits_ge1_o       (hits_ge1),
      .hits_ge2_o       (hits_ge2)
  );

  // ------------------------------------------------------------------------------------------
  // Pool read ports: the entries named by the row and column grants
  // ------------------------------------------------------------------------------------------
  elb_txn_pool_rd #(
      .CFG        (CFG),
      .sched_req_t(sched_req_t),
      .gnt_t      (gnt_t),
      .dram_addr_t(dram_addr_t)
  ) u_pool_rd (
      .row_rd_i      (row_rd_i),
      .row_rd_o      (row_rd_o),
      .col_rd_i      (col_rd_i),
      .col_rd_o      (col_rd_o),
      .rd_hp_i       (rd_hp),
      .rd_hit_i      (rd_hit),
      .rd_same_now_i (rd_same_now),
      .rd_gnt_other_i(rd_gnt_other),
      .rd_fwd_i      (rd_fwd),
      .rd_addr_i     (rd_addr),
      .rd_port_i     (rd_port),
      .rd_id_i       (rd_id),
      .rd_buf_i      (rd_buf),
      .rd_ts_i       (rd_ts),
      .rd_src_i      (rd_src),
      .wr_hp_i       (wr_prio),
      .wr_hit_i      (wr_hit),
      .wr_same_now_i (wr_same_now),
      .wr_gnt_other_i(wr_gnt_other),
      .wr_addr_i     (wr_addr),
      .wr_port_i     (wr_port),
      .wr_id_i       (wr_id),
      .wr_buf_i      (wr_buf),
      .wr_ts_i       (wr_ts),
      .wr_src_i      (wr_src),
      .hits_ge1_i    (hits_ge1),
      .hits_ge2_i    (hits_ge2),
      .gnt_port_o    (gnt_port),
      .gnt_id_o      (gnt_id),
      .gnt_same_o    (gnt_same),
      .gnt_hit_o     (gnt_hit),
      .gnt_other_o   (gnt_other)
  );

  // ------------------------------------------------------------------------------------------
  // Grouping state: open-row table, last-served source, grouping run (elb_txn_bank_state)
  // ------------------------------------------------------------------------------------------
  elb_txn_bank_state #(
      .CFG        (CFG),
      .row_issue_t(row_issue_t),
      .col_issue_t(col_issue_t)
  ) u_bank_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .pick_mode_i     (csr_i.sched.pick_mode[0]),
      .group_cap_i     (csr_i.sched.group_cap),
      .row_issue_i     (row_issue_i),
      .col_issue_i     (col_issue_i),
      .gnt_valid_i     (col_col),
      .gnt_bank_i      (col_rd_i.bank),
      .gnt_write_i     (col_rd_i.write),
      .gnt_port_i      (gnt_port),
      .gnt_id_i        (gnt_id),
      .gnt_same_i      (gnt_same),
      .gnt_other_i     (gnt_other),
      .tab_open_o      (tab_open),
      .tab_row_o       (tab_row),
      .open_next_o     (open_next),
      .act_here_o      (act_here),
      .row_evt_o       (row_evt),
      .act_row_o       (act_row),
      .last_valid_o    (last_valid),
      .last_write_o    (last_write),
      .last_port_o     (last_port),
      .last_id_o       (last_id),
      .mode_run_o      (mode_run),
      .mode_cap_o      (mode_cap),
      .at_cap1_o       (at_cap1),
      .grp_en_o        (grp_en),
      .cap_one_o       (cap_one),
      .cap_hit_o       (cap_hit_o),
      .evt_act_o       (evt_act),
      .evt_pre_o       (evt_pre),
      .evt_rank_close_o(evt_rank_close),
      .evt_ap_o        (evt_ap),
      .evt_ap_bank_o   (evt_ap_bank)
  );

  // ------------------------------------------------------------------------------------------
  // Internal requests: read-modify-write, scrub reads, write-back
  // ------------------------------------------------------------------------------------------
  elb_txn_rmw #(
      .CFG        (CFG),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t),
      .rd_fill_t  (rd_fill_t)
  ) u_rmw (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_i             (csr_i),
      .cnt_clr_i         (cnt_clr_i),
      .ins_rd_valid_i    (ins_rd_valid_i),
      .rd_ready_i        (rd_ready),
      .rd_free_i         (rd_free_cnt),
      .port_rd_ready_o   (port_rd_ready),
      .intl_fire_o       (intl_fire),
      .intl_req_o        (intl_req),
      .intl_src_o        (intl_src),
      .wr_valid_i        (wr_valid),
      .wr_alloc_i        (wr_alloc),
      .wr_new_i          (wr_new),
      .wr_full_i         (wr_full),
      .wr_waw_i          (wr_waw),
      .wr_wb_i           (wr_wb),
      .wr_addr_i         (wr_addr),
      .wr_buf_i          (wr_buf),
      .wr_port_i         (wr_port),
      .wr_id_i           (wr_id),
      .wr_new_waw_i      (wr_new_waw),
      .wr_block_o        (wr_block),
      .wr_full_set_o     (wr_full_set),
      .arm_valid_o       (rmw_arm_valid_o),
      .arm_slot_o        (rmw_arm_slot_o),
      .done_valid_i      (rmw_done_valid_i),
      .done_slot_i       (rmw_done_slot_i),
      .done_ue_i         (rmw_done_ue_i),
      .retry_valid_i     (rmw_retry_valid_i),
      .retry_slot_i      (rmw_retry_slot_i),
      .scrub_rd_valid_i  (scrub_rd_valid_i),
      .scrub_rd_addr_i   (scrub_rd_addr_i),
      .scrub_rd_ready_o  (scrub_rd_ready_o),
      .scrub_done_valid_o(scrub_done_valid_o),
      .scrub_done_ce_o   (scrub_done_ce_o),
      .scrub_done_ue_o   (scrub_done_ue_o),
      .fill_valid_i      (fill_valid_i),
      .fill_i            (fill_i),
      .ins_wr_valid_i    (ins_wr_valid_i),
      .wr_ready_i        (wr_ready),
      .wb_valid_i        (wb_valid_i),
      .wb_addr_i         (wb_addr_i),
      .wb_port_i         (wb_port_i),
      .wb_slot_i         (wb_slot_i),
      .wb_stale_i        (wb_stale_i),
      .col_wr_i          (col_wr),
      .col_wr_addr_i     (col_rd_o.addr),
      .wb_ready_o        (wb_ready_o),
      .wb_req_o          (wb_req),
      .wb_drop_o         (wb_drop),
      .wb_drop_valid_o   (wb_drop_valid_o),
      .wb_drop_slot_o    (wb_drop_slot_o),
      .wb_lost_i         (wb_lost_i),
      .wb_pend_i         (wb_pend_i),
      .sts_o             (rmw_sts_o)
  );

  // ------------------------------------------------------------------------------------------
  // Snoop, empty, pending ranks, fault, free count, status
  // ------------------------------------------------------------------------------------------
  elb_txn_status #(
      .CFG        (CFG),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t)
  ) u_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_fire_i        (rd_fire),
      .ins_rd_i         (rd_ins_req),
      .wr_fire_i        (wr_fire),
      .snoop_fire_i     (wr_port_fire),
      .ins_wr_i         (wr_ins_req),
      .rd_valid_i       (rd_valid),
      .rd_retire_i      (rd_retire),
      .rd_valid_next_i  (rd_valid_next),
      .rd_addr_i        (rd_addr),
      .rd_cnt_i         (rd_cnt),
      .wr_valid_i       (wr_valid),
      .wr_retire_i      (wr_retire),
      .wr_valid_next_i  (wr_valid_next),
      .wr_addr_i        (wr_addr),
      .wr_cnt_i         (wr_cnt),
      .wr_timeout_fire_i(wr_timeout_fire),
      .drain_i          (drain),
      .snoop_valid_o    (snoop_valid_o),
      .snoop_addr_o     (snoop_addr_o),
      .empty_o          (empty_o),
      .rank_pend_o      (rank_pend_o),
      .flt_wr_timeout_o (flt_wr_timeout_o),
      .sts_o            (sts_o)
  );

  assign ins_rd_ready_o = port_rd_ready;
  assign ins_wr_ready_o = wr_ready;
  assign rd_free_o = (ENTRY_W + 1)'(rd_free_cnt);
  assign drain_o = drain;


  // Read only by the assertions, or not used by this unit (the other register fields).
  logic unused;
  assign unused = ^{csr_i};

`ifndef SYNTHESIS
  a_col_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_col |-> (col_rd_i.write ? (32'(col_rd_i.entry) < WN) : (32'(col_rd_i.entry) < RN)))
  else $error("elb_txn_sched: column grant entry index outside the pool");

  a_col_rd_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_rd |-> (rd_valid[col_rd_idx] && !rd_dep[col_rd_idx] && !fwd_busy[col_rd_idx]
                && (rd_bank[col_rd_idx] == col_rd_i.bank)))
  else $error("elb_txn_sched: column grant for a read that is invalid, waiting or forwarded");

  a_col_wr_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_wr |-> (wr_valid[col_wr_idx] && !wr_waw[col_wr_idx] && !wr_hold[col_wr_idx]
                && !wr_block[col_wr_idx] && (wr_bank[col_wr_idx] == col_rd_i.bank)))
  else $error("elb_txn_sched: column grant for a write that is invalid or still ordered");

  a_rd_free :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(rd_free_o) == RN - $countones(
      rd_valid
  )) && (rd_ready == (rd_free_o != '0)))
  else $error("elb_txn_sched: rd_free_o or ready does not match the read pool");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    empty_o == ((rd_valid == '0) && (wr_valid == '0)))
  else $error("elb_txn_sched: empty_o does not match the pools");

  a_rank_pend :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o |-> (rank_pend_o == '0))
  else $error("elb_txn_sched: a rank pending while the pools are empty");

  a_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_port_fire |=> (snoop_valid_o && (snoop_addr_o == $past(
      ins_wr_i.addr
  ))))
  else $error("elb_txn_sched: write insertion without its snoop pulse");

  a_snoop_only :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_port_fire |=> !snoop_valid_o)
  else $error("elb_txn_sched: snoop pulse without a write insertion");

  a_fwd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fwd_valid_o && !fwd_ready_i) |=> (fwd_valid_o && $stable(
      fwd_o
  )))
  else $error("elb_txn_sched: forwarding request not held until ready");

  for (genvar b = 0; b < NB; b++) begin : g_cand_chk
    a_cand_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cand_valid_o[b] && !cand_o[b].write)
      |-> (rd_valid[RD_IW'(cand_o[b].entry)] && (rd_bank[RD_IW'(cand_o[b].entry)] == BANK_W'(b))
           && !rd_dep[RD_IW'(cand_o[b].entry)] && !fwd_busy[RD_IW'(cand_o[b].entry)]
           && (!rd_new[RD_IW'(cand_o[b].entry)] || rd_new_nodep)))
    else $error("elb_txn_sched: read candidate of bank %0d is not an eligible entry", b);

    a_cand_wr :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cand_valid_o[b] && cand_o[b].write)
      |-> (wr_valid[WR_IW'(cand_o[b].entry)] && (wr_bank[WR_IW'(cand_o[b].entry)] == BANK_W'(b))
           && !wr_waw[WR_IW'(cand_o[b].entry)] && !wr_hold[WR_IW'(cand_o[b].entry)]
           && !wr_block[WR_IW'(cand_o[b].entry)]
           && (!wr_new[WR_IW'(cand_o[b].entry)] || wr_new_nodep)))
    else $error("elb_txn_sched: write candidate of bank %0d is not an eligible entry", b);

    a_next_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cand_next_valid_o[b] && !cand_next_o[b].write)
      |-> (rd_valid[RD_IW'(cand_next_o[b].entry)]
           && (rd_bank[RD_IW'(cand_next_o[b].entry)] == BANK_W'(b))
           && !rd_dep[RD_IW'(cand_next_o[b].entry)] && !fwd_busy[RD_IW'(cand_next_o[b].entry)]
           && !rd_new[RD_IW'(cand_next_o[b].entry)]))
    else $error("elb_txn_sched: read next candidate of bank %0d is not an eligible entry", b);

    a_next_wr :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cand_next_valid_o[b] && cand_next_o[b].write)
      |-> (wr_valid[WR_IW'(cand_next_o[b].entry)]
           && (wr_bank[WR_IW'(cand_next_o[b].entry)] == BANK_W'(b))
           && !wr_waw[WR_IW'(cand_next_o[b].entry)] && !wr_hold[WR_IW'(cand_next_o[b].entry)]
           && !wr_block[WR_IW'(cand_next_o[b].entry)] && !wr_new[WR_IW'(cand_next_o[b].entry)]))
    else $error("elb_txn_sched: write next candidate of bank %0d is not an eligible entry", b);

    a_next_with_cand :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand_next_valid_o[b] |-> ((cand_next_o[b].write == cand_o[b].write)
                                && (cand_next_o[b].entry != cand_o[b].entry)))
    else $error("elb_txn_sched: next candidate of bank %0d not of the candidate's pool", b);

    a_next_not_retired :
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        col_col
    ) && ($past(
        col_rd_i.bank
    ) == BANK_W'(b)) && cand_next_valid_o[b]) |-> ((cand_next_o[b].write != $past(
        col_rd_i.write
    )) || (cand_next_o[b].entry != $past(
        col_rd_i.entry
    ))))
    else $error("elb_txn_sched: next candidate of bank %0d shows the entry retired before", b);

    // The granted entry may be shown in its grant cycle (the bank machine ignores it), never
    // after it.
    a_cand_not_retired :
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        col_col
    ) && ($past(
        col_rd_i.bank
    ) == BANK_W'(b)) && cand_valid_o[b]) |-> ((cand_o[b].write != $past(
        col_rd_i.write
    )) || (cand_o[b].entry != $past(
        col_rd_i.entry
    ))))
    else $error("elb_txn_sched: candidate of bank %0d shows the entry retired before", b);
  end
`endif

endmodule : elb_txn_sched
