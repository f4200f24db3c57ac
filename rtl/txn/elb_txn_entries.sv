// elb_txn_entries: the entry state of the transaction scheduler: both pools, ordering, age
// monitors, forwarding, retirement, and the eligibility and priority of every entry.
//
// Function: the read and write pools (elb_txn_pool: fields, valid bits, free-entry select,
//   insertion stage, row-hit and same-source bits by event, same-bank matrix, age matrix); the
//   same-address ordering (elb_txn_order: RAW forward or wait, WAR, WAW, urgent writes); read
//   promotion, write aging and write timeout (elb_txn_age_mon); the forwarding request
//   (elb_txn_fwd); the retirement vectors of the column grant, the forwarding transfer and a
//   dropped write-back; per entry its eligibility for the pick, hp, top, prio, same-source bit,
//   stamp and age key, as doc/units/txn.rst states them.
// Latency: an insertion in k is valid from k + 1 (insertion stage in k + 1); a retirement in t
//   frees the entry from t + 1; the outputs are the state of the cycle (valid_next, hit_next and
//   fwd_next the state of the next).
// Handshakes: insertion offered by the caller with the pools' registered readies; fwd_* valid/
//   ready, valid held with a stable payload.
module elb_txn_entries #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type gnt_t = logic,
    parameter type row_issue_t = logic,
    parameter type fwd_req_t = logic,
    parameter type dram_addr_t = logic,
    parameter int unsigned KEY_W = 8,
    parameter int unsigned NOW_W = 17,
    parameter int unsigned RD_STAMP_W = 13,
    parameter int unsigned WR_STAMP_W = 17,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(RN),
    localparam int unsigned WR_IW = elb_pkg::idx_w(WN),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG),
    localparam int unsigned ID_W = CFG.axi_id_w,
    localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG),
    localparam int unsigned ROW_W = CFG.row_w,
    localparam int unsigned TS_W = CFG.ts_w,
    localparam int unsigned RCNT_W = $clog2(RN + 1),
    localparam int unsigned WCNT_W = $clog2(WN + 1)
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Registers (sched.fwd_en, sched.promote_cycles, port.wr_timeout)
    input elb_pkg::elb_csr_t csr_i,
    // Time stamp counter
    input logic [NOW_W-1:0] now_i,
    // Insertions (offered with the readies below), no-dependency flags, RMW and write-back state
    input logic rd_ins_valid_i,
    input req_t rd_ins_req_i,
    input elb_pkg::elb_src_e rd_ins_src_i,
    input logic rd_nodep_i,
    input logic wr_ins_valid_i,
    input req_t wr_ins_req_i,
    input elb_pkg::elb_src_e wr_ins_src_i,
    input logic wr_nodep_ins_i,
    input logic [WN-1:0] wr_full_set_i,
    input logic [WN-1:0] wr_block_i,
    input logic [WN-1:0] wb_drop_i,
    // Column grant, issued row command, bank state (elb_txn_bank_state), granted source
    input gnt_t col_rd_i,
    input row_issue_t row_issue_i,
    input logic evt_act_i,
    input logic evt_pre_i,
    input logic evt_rank_close_i,
    input logic evt_ap_i,
    input logic [BANK_W-1:0] evt_ap_bank_i,
    input logic [NB-1:0] tab_open_i,
    input logic [NB-1:0][ROW_W-1:0] tab_row_i,
    input logic [NB-1:0] last_valid_i,
    input logic [NB-1:0] last_write_i,
    input logic [NB-1:0][PORT_W-1:0] last_port_i,
    input logic [NB-1:0][ID_W-1:0] last_id_i,
    input logic [PORT_W-1:0] gnt_port_i,
    input logic [ID_W-1:0] gnt_id_i,
    // Forwarding to the data buffers
    output logic fwd_valid_o,
    output fwd_req_t fwd_o,
    input logic fwd_ready_i,
    // Retirement of the cycle
    output logic col_col_o,
    output logic col_rd_o,
    output logic col_wr_o,
    output logic [RD_IW-1:0] col_rd_idx_o,
    output logic [WR_IW-1:0] col_wr_idx_o,
    output logic [RN-1:0] rd_retire_o,
    output logic [WN-1:0] wr_retire_o,
    output logic [WN-1:0] wr_retire_col_o,
    output logic [RN-1:0] rd_retire_col_o,
    output logic [RN-1:0] fwd_fire_o,
    output logic [RN-1:0] fwd_busy_o,
    // Read pool state
    output logic rd_ready_o,
    output logic [RD_IW-1:0] rd_ins_idx_o,
    output logic [RN-1:0] rd_new_o,
    output logic rd_new_nodep_o,
    output logic [RN-1:0] rd_valid_o,
    output logic [RN-1:0] rd_valid_next_o,
    output logic [RN-1:0] rd_hit_o,
    output logic [RN-1:0] rd_hit_next_o,
    output logic [RN-1:0] rd_hit_evt_o,
    output logic [RN-1:0] rd_same_now_o,
    output logic [RN-1:0] rd_gnt_other_o,
    output dram_addr_t [RN-1:0] rd_addr_o,
    output logic [RN-1:0][BANK_W-1:0] rd_bank_o,
    output logic [NB-1:0][RN-1:0] rd_member_o,
    output logic [RN-1:0][PORT_W-1:0] rd_port_o,
    output logic [RN-1:0][ID_W-1:0] rd_id_o,
    output logic [RN-1:0][BUF_W-1:0] rd_buf_o,
    output logic [RCNT_W-1:0] rd_cnt_o,
    output logic [RCNT_W-1:0] rd_free_cnt_o,
    output logic [RN-1:0][RN-1:0] rd_older_o,
    output logic [RN-1:0][RN-1:0] rd_sb_o,
    // Write pool state
    output logic wr_ready_o,
    output logic [WR_IW-1:0] wr_ins_idx_o,
    output logic [WN-1:0] wr_alloc_o,
    output logic [WN-1:0] wr_new_o,
    output logic wr_new_nodep_o,
    output logic [WN-1:0] wr_valid_o,
    output logic [WN-1:0] wr_valid_next_o,
    output logic [WN-1:0] wr_hit_o,
    output logic [WN-1:0] wr_hit_next_o,
    output logic [WN-1:0] wr_hit_evt_o,
    output logic [WN-1:0] wr_same_now_o,
    output logic [WN-1:0] wr_gnt_other_o,
    output dram_addr_t [WN-1:0] wr_addr_o,
    output logic [WN-1:0][BANK_W-1:0] wr_bank_o,
    output logic [NB-1:0][WN-1:0] wr_member_o,
    output logic [WN-1:0][PORT_W-1:0] wr_port_o,
    output logic [WN-1:0][ID_W-1:0] wr_id_o,
    output logic [WN-1:0][BUF_W-1:0] wr_buf_o,
    output logic [WN-1:0] wr_full_o,
    output logic [WCNT_W-1:0] wr_cnt_o,
    output logic [WN-1:0][WN-1:0] wr_older_o,
    output logic [WN-1:0][WN-1:0] wr_sb_o,
    // Sources, ordering state, write timeout
    output elb_pkg::elb_src_e [RN-1:0] rd_src_o,
    output elb_pkg::elb_src_e [WN-1:0] wr_src_o,
    output logic [WN-1:0] wr_wb_o,
    output logic wr_new_waw_o,
    output logic [RN-1:0] rd_dep_o,
    output logic [RN-1:0] rd_fwd_o,
    output logic [RN-1:0] rd_fwd_next_o,
    output logic [RN-1:0] rd_fwd_keep_o,
    output logic [WN-1:0] wr_waw_o,
    output logic [WN-1:0] wr_hold_o,
    output logic wr_timeout_fire_o,
    // Eligibility, priority, same source, stamps and age keys per entry
    output logic [RN-1:0] rd_elig_o,
    output logic [RN-1:0] rd_hp_o,
    output logic [RN-1:0] rd_top_o,
    output logic [RN-1:0] rd_prio_o,
    output logic [RN-1:0] rd_same_o,
    output logic [WN-1:0] wr_elig_o,
    output logic [WN-1:0] wr_prio_o,
    output logic [WN-1:0] wr_same_o,
    output logic [RN-1:0][TS_W-1:0] rd_ts_o,
    output logic [WN-1:0][TS_W-1:0] wr_ts_o,
    output logic [RN-1:0][KEY_W-1:0] rd_key_o,
    output logic [WN-1:0][KEY_W-1:0] wr_key_o
);

  localparam int unsigned AGE_LSB = TS_W - KEY_W;

  // ------------------------------------------------------------------------------------------
  // Retirement: column grant (one entry of one pool) and forwarding transfer (one read)
  // ------------------------------------------------------------------------------------------
  logic [1:0] rd_retire_n;
  logic [1:0] wr_retire_n;

  always_comb begin
    col_col_o = col_rd_i.valid && ((col_rd_i.cmd == elb_pkg::ELB_CMD_RD)
        || (col_rd_i.cmd == elb_pkg::ELB_CMD_RDA) || (col_rd_i.cmd == elb_pkg::ELB_CMD_WR)
        || (col_rd_i.cmd == elb_pkg::ELB_CMD_WRA));
    col_rd_o = col_col_o && !col_rd_i.write;
    col_wr_o = col_col_o && col_rd_i.write;
    col_rd_idx_o = RD_IW'(col_rd_i.entry);
    col_wr_idx_o = WR_IW'(col_rd_i.entry);
    for (int unsigned i = 0; i < RN; i++) begin
      rd_retire_col_o[i] = col_rd_o && (col_rd_idx_o == RD_IW'(i));
      rd_retire_o[i] = rd_retire_col_o[i] || fwd_fire_o[i];
    end
    for (int unsigned i = 0; i < WN; i++) begin
      wr_retire_col_o[i] = col_wr_o && (col_wr_idx_o == WR_IW'(i));
    end
    // A write-back dropped in its insertion stage retires there.
    wr_retire_o = wr_retire_col_o | wb_drop_i;
    rd_retire_n = 2'(col_rd_o) + 2'(|fwd_fire_o);
    wr_retire_n = 2'(col_wr_o) + 2'(|wb_drop_i);
  end

  // ------------------------------------------------------------------------------------------
  // Pools
  // ------------------------------------------------------------------------------------------
  logic [RN-1:0] rd_alloc;
  logic [RD_IW-1:0] rd_new_idx;
  dram_addr_t rd_new_addr;
  logic [RN-1:0] rd_flag;
  logic [RN-1:0][RD_STAMP_W-1:0] rd_stamp;
  logic [1:0][RN-1:0] rd_query;
  logic [1:0][RN-1:0] rd_oldest;

  logic [WR_IW-1:0] wr_new_idx;
  dram_addr_t wr_new_addr;
  logic [WN-1:0][WR_STAMP_W-1:0] wr_stamp;
  logic [WCNT_W-1:0] wr_free_cnt;
  logic [1:0][WN-1:0] wr_query;
  logic [1:0][WN-1:0] wr_oldest;

  logic [RN-1:0] rd_intl;
  logic [RN-1:0] rd_rmw;

  always_comb begin
    for (int unsigned i = 0; i < RN; i++) begin
      rd_intl[i] = (rd_src_o[i] != elb_pkg::ELB_SRC_PORT);
      rd_rmw[i]  = (rd_src_o[i] == elb_pkg::ELB_SRC_RMW);
    end
    for (int unsigned i = 0; i < WN; i++) begin
      wr_wb_o[i] = (wr_src_o[i] == elb_pkg::ELB_SRC_WB);
    end
  end

  elb_txn_pool #(
      .CFG        (CFG),
      .N          (RN),
      .STAMP_W    (RD_STAMP_W),
      .NQ         (2),
      .IS_WR      (1'b0),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t),
      .row_issue_t(row_issue_t)
  ) u_rd_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .ins_valid_i     (rd_ins_valid_i),
      .ins_req_i       (rd_ins_req_i),
      .ins_stamp_i     (now_i[RD_STAMP_W-1:0]),
      .ins_nodep_i     (rd_nodep_i),
      .ins_src_i       (rd_ins_src_i),
      .ins_ready_o     (rd_ready_o),
      .ins_idx_o       (rd_ins_idx_o),
      .alloc_o         (rd_alloc),
      .new_o           (rd_new_o),
      .new_idx_o       (rd_new_idx),
      .new_nodep_o     (rd_new_nodep_o),
      .new_addr_o      (rd_new_addr),
      .retire_i        (rd_retire_o),
      .retire_n_i      (rd_retire_n),
      .row_issue_i     (row_issue_i),
      .evt_act_i       (evt_act_i),
      .evt_pre_i       (evt_pre_i),
      .evt_rank_close_i(evt_rank_close_i),
      .evt_ap_i        (evt_ap_i),
      .evt_ap_bank_i   (evt_ap_bank_i),
      .tab_open_i      (tab_open_i),
      .tab_row_i       (tab_row_i),
      .gnt_valid_i     (col_col_o),
      .gnt_bank_i      (col_rd_i.bank),
      .gnt_write_i     (col_rd_i.write),
      .gnt_port_i      (gnt_port_i),
      .gnt_id_i        (gnt_id_i),
      .last_valid_i    (last_valid_i),
      .last_write_i    (last_write_i),
      .last_port_i     (last_port_i),
      .last_id_i       (last_id_i),
      .valid_o         (rd_valid_o),
      .valid_next_o    (rd_valid_next_o),
      .hit_o           (rd_hit_o),
      .hit_next_o      (rd_hit_next_o),
      .hit_evt_o       (rd_hit_evt_o),
      .same_now_o      (rd_same_now_o),
      .gnt_other_o     (rd_gnt_other_o),
      .addr_o          (rd_addr_o),
      .bank_o          (rd_bank_o),
      .member_o        (rd_member_o),
      .port_o          (rd_port_o),
      .id_o            (rd_id_o),
      .buf_o           (rd_buf_o),
      .flag_o          (rd_flag),
      .flag_set_i      ('0),
      .src_o           (rd_src_o),
      .stamp_o         (rd_stamp),
      .cnt_o           (rd_cnt_o),
      .free_cnt_o      (rd_free_cnt_o),
      .query_i         (rd_query),
      .oldest_o        (rd_oldest),
      .older_o         (rd_older_o),
      .sb_o            (rd_sb_o)
  );

  elb_txn_pool #(
      .CFG        (CFG),
      .N          (WN),
      .STAMP_W    (WR_STAMP_W),
      .NQ         (2),
      .IS_WR      (1'b1),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t),
      .row_issue_t(row_issue_t)
  ) u_wr_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .ins_valid_i     (wr_ins_valid_i),
      .ins_req_i       (wr_ins_req_i),
      .ins_stamp_i     (now_i[WR_STAMP_W-1:0]),
      .ins_nodep_i     (wr_nodep_ins_i),
      .ins_src_i       (wr_ins_src_i),
      .ins_ready_o     (wr_ready_o),
      .ins_idx_o       (wr_ins_idx_o),
      .alloc_o         (wr_alloc_o),
      .new_o           (wr_new_o),
      .new_idx_o       (wr_new_idx),
      .new_nodep_o     (wr_new_nodep_o),
      .new_addr_o      (wr_new_addr),
      .retire_i        (wr_retire_o),
      .retire_n_i      (wr_retire_n),
      .row_issue_i     (row_issue_i),
      .evt_act_i       (evt_act_i),
      .evt_pre_i       (evt_pre_i),
      .evt_rank_close_i(evt_rank_close_i),
      .evt_ap_i        (evt_ap_i),
      .evt_ap_bank_i   (evt_ap_bank_i),
      .tab_open_i      (tab_open_i),
      .tab_row_i       (tab_row_i),
      .gnt_valid_i     (col_col_o),
      .gnt_bank_i      (col_rd_i.bank),
      .gnt_write_i     (col_rd_i.write),
      .gnt_port_i      (gnt_port_i),
      .gnt_id_i        (gnt_id_i),
      .last_valid_i    (last_valid_i),
      .last_write_i    (last_write_i),
      .last_port_i     (last_port_i),
      .last_id_i       (last_id_i),
      .valid_o         (wr_valid_o),
      .valid_next_o    (wr_valid_next_o),
      .hit_o           (wr_hit_o),
      .hit_next_o      (wr_hit_next_o),
      .hit_evt_o       (wr_hit_evt_o),
      .same_now_o      (wr_same_now_o),
      .gnt_other_o     (wr_gnt_other_o),
      .addr_o          (wr_addr_o),
      .bank_o          (wr_bank_o),
      .member_o        (wr_member_o),
      .port_o          (wr_port_o),
      .id_o            (wr_id_o),
      .buf_o           (wr_buf_o),
      .flag_o          (wr_full_o),
      .flag_set_i      (wr_full_set_i),
      .src_o           (wr_src_o),
      .stamp_o         (wr_stamp),
      .cnt_o           (wr_cnt_o),
      .free_cnt_o      (wr_free_cnt),
      .query_i         (wr_query),
      .oldest_o        (wr_oldest),
      .older_o         (wr_older_o),
      .sb_o            (wr_sb_o)
  );

  // ------------------------------------------------------------------------------------------
  // Ordering
  // ------------------------------------------------------------------------------------------
  logic [RN-1:0][WR_IW-1:0] rd_dep_idx;
  logic [RN-1:0] rd_war;
  logic [WN-1:0] wr_urgent;

  elb_txn_order #(
      .CFG        (CFG),
      .dram_addr_t(dram_addr_t)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .fwd_en_i         (csr_i.sched.fwd_en),
      .rd_valid_i       (rd_valid_o),
      .rd_alloc_i       (rd_alloc),
      .rd_new_i         (rd_new_o),
      .rd_new_intl_i    (|(rd_new_o & rd_intl)),
      .rd_new_addr_i    (rd_new_addr),
      .rd_addr_i        (rd_addr_o),
      .rd_retire_i      (rd_retire_o),
      .rd_valid_next_i  (rd_valid_next_o),
      .wr_valid_i       (wr_valid_o),
      .wr_alloc_i       (wr_alloc_o),
      .wr_new_i         (wr_new_o),
      .wr_new_idx_i     (wr_new_idx),
      .wr_new_wb_i      (|(wr_new_o & wr_wb_o)),
      .wr_new_addr_i    (wr_new_addr),
      .wr_addr_i        (wr_addr_o),
      .wr_full_i        (wr_full_o),
      .wr_retire_i      (wr_retire_col_o),
      .wr_older_i       (wr_older_o),
      .wr_retire_valid_i(col_wr_o),
      .wr_retire_idx_i  (col_wr_idx_o),
      .rd_dep_o         (rd_dep_o),
      .rd_fwd_o         (rd_fwd_o),
      .rd_fwd_next_o    (rd_fwd_next_o),
      .rd_fwd_keep_o    (rd_fwd_keep_o),
      .rd_dep_idx_o     (rd_dep_idx),
      .rd_war_o         (rd_war),
      .wr_waw_o         (wr_waw_o),
      .wr_new_waw_o     (wr_new_waw_o),
      .wr_hold_o        (wr_hold_o),
      .wr_urgent_o      (wr_urgent)
  );

  // ------------------------------------------------------------------------------------------
  // Age monitors: read promotion, write aging, write timeout
  // ------------------------------------------------------------------------------------------
  logic [RN-1:0] rd_promoted;
  logic [WN-1:0] wr_aged;
  logic rd_promote_fire;
  logic wr_aged_fire;
  logic [WN-1:0] wr_timeout_flag;

  elb_txn_age_mon #(
      .N      (RN),
      .STAMP_W(RD_STAMP_W),
      .THR_W  (12)
  ) u_rd_promote (
      .clk     (clk),
      .rst_n   (rst_n),
      .thr_i   (csr_i.sched.promote_cycles),
      .now_i   (now_i[RD_STAMP_W-1:0]),
      .valid_i (rd_valid_o),
      .alloc_i (rd_alloc),
      .retire_i(rd_retire_o),
      .stamp_i (rd_stamp),
      .query_o (rd_query[0]),
      .oldest_i(rd_oldest[0]),
      .flag_o  (rd_promoted),
      .fire_o  (rd_promote_fire)
  );

  elb_txn_age_mon #(
      .N      (WN),
      .STAMP_W(WR_STAMP_W),
      .THR_W  (12)
  ) u_wr_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .thr_i   (csr_i.sched.promote_cycles),
      .now_i   (now_i[WR_STAMP_W-1:0]),
      .valid_i (wr_valid_o),
      .alloc_i (wr_alloc_o),
      .retire_i(wr_retire_o),
      .stamp_i (wr_stamp),
      .query_o (wr_query[0]),
      .oldest_i(wr_oldest[0]),
      .flag_o  (wr_aged),
      .fire_o  (wr_aged_fire)
  );

  elb_txn_age_mon #(
      .N      (WN),
      .STAMP_W(WR_STAMP_W),
      .THR_W  (16)
  ) u_wr_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .thr_i   (csr_i.port.wr_timeout),
      .now_i   (now_i[WR_STAMP_W-1:0]),
      .valid_i (wr_valid_o),
      .alloc_i (wr_alloc_o),
      .retire_i(wr_retire_o),
      .stamp_i (wr_stamp),
      .query_o (wr_query[1]),
      .oldest_i(wr_oldest[1]),
      .flag_o  (wr_timeout_flag),
      .fire_o  (wr_timeout_fire_o)
  );

  // ------------------------------------------------------------------------------------------
  // Forwarding
  // ------------------------------------------------------------------------------------------
  elb_txn_fwd #(
      .CFG      (CFG),
      .fwd_req_t(fwd_req_t)
  ) u_fwd (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_fwd_i         (rd_fwd_o),
      .rd_dep_idx_i     (rd_dep_idx),
      .rd_port_i        (rd_port_o),
      .rd_buf_i         (rd_buf_o),
      .wr_buf_i         (wr_buf_o),
      .wr_retire_valid_i(col_wr_o),
      .wr_retire_idx_i  (col_wr_idx_o),
      .query_o          (rd_query[1]),
      .oldest_i         (rd_oldest[1]),
      .fwd_valid_o      (fwd_valid_o),
      .fwd_o            (fwd_o),
      .fwd_ready_i      (fwd_ready_i),
      .busy_o           (fwd_busy_o),
      .fire_o           (fwd_fire_o)
  );

  // ------------------------------------------------------------------------------------------
  // Eligibility and priority per entry
  // ------------------------------------------------------------------------------------------

  // An entry in its insertion stage is eligible only when it was inserted into an empty bank.
  always_comb begin
    // Only the column grant's retirement is masked: a forwarding transfer retires a read that is
    // presented on fwd_o (busy), a dropped write-back an entry in its insertion stage (a
    // write-back never takes the fast path); neither is eligible, and the long insertion-stage
    // compare behind the drop stays out of the pick.
    rd_elig_o = rd_valid_o & ~(rd_new_o & {RN{!rd_new_nodep_o}}) & ~rd_dep_o & ~fwd_busy_o
        & ~rd_retire_col_o;
    wr_elig_o = wr_valid_o & ~(wr_new_o & {WN{!wr_new_nodep_o}}) & ~wr_waw_o & ~wr_hold_o
        & ~wr_retire_col_o & ~wr_block_i;
    rd_hp_o = rd_valid_o & (rd_flag | rd_promoted);
    // Class HIGH or REG at insertion: the pick's top level.
    rd_top_o = rd_valid_o & rd_flag;
    // A read-modify-write read holds its write: prio, like a read holding a write (WAR).
    rd_prio_o = rd_hp_o | rd_war | (rd_valid_o & rd_rmw);
    wr_prio_o = wr_urgent | wr_aged;
    rd_same_o = rd_same_now_o;
    wr_same_o = wr_same_now_o;
    for (int unsigned i = 0; i < RN; i++) begin
      rd_ts_o[i]  = rd_stamp[i][TS_W-1:0];
      rd_key_o[i] = rd_stamp[i][TS_W-1:AGE_LSB];
    end
    for (int unsigned i = 0; i < WN; i++) begin
      wr_ts_o[i]  = wr_stamp[i][TS_W-1:0];
      wr_key_o[i] = wr_stamp[i][TS_W-1:AGE_LSB];
    end
  end


  // Read only by the assertions of the unit top, or not used here.
  logic unused;
  assign unused = ^{csr_i, wr_free_cnt, rd_new_idx, rd_promote_fire, wr_aged_fire, wr_timeout_flag,
                    col_rd_i.vic};

`ifndef SYNTHESIS
  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rd_retire_o & ~rd_valid_o) == '0) && ((wr_retire_o & ~wr_valid_o) == '0))
  else $error("elb_txn_entries: an entry that is not valid retires");

  a_retire_col_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_retire_col_o, wr_retire_col_o}))
  else $error("elb_txn_entries: a column grant retires more than one entry");

  a_elig_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rd_elig_o & ~rd_valid_o) == '0) && ((wr_elig_o & ~wr_valid_o) == '0))
  else $error("elb_txn_entries: an entry that is not valid is eligible");
`endif

endmodule : elb_txn_entries
