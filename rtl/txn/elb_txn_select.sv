// elb_txn_select: candidate stage of the transaction scheduler: per-bank pick of each pool,
// read/write choice and drain runs, and the per-bank candidate registers.
//
// Function: elb_txn_bank_pick per pool (pick levels, then the first and next entry per bank as
//   per-entry one-hots, two registered stages); elb_txn_top_guard (the per-bank run limit of the
//   read pick's top level); elb_txn_drain (watermarks, drain runs, read
//   hold, per-bank read/write choice); elb_txn_cand (load stage: the empty-bank fast path, the
//   choice of W1 or W2 per bank with the retirement mask, the candidate registers with their
//   fields, bank_hit_o, the queued row-hit counts for the pool read ports).
// Latency: pick stage 1 from the entry state of cycle t, stage 2 in t + 1, candidates loaded at
//   the end of t + 2 (shown in t + 3); an insertion in k is the candidate of an empty bank in
//   k + 1.
// Handshakes: none; the candidates are level information.
module elb_txn_select #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    parameter int unsigned KEY_W = 8,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned ROW_W = CFG.row_w,
    localparam int unsigned WCNT_W = $clog2(CFG.wr_pool + 1)
) (
    // Clock and reset
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Registers (sched.* drain fields)
    input  elb_pkg::elb_csr_t                          csr_i,
    // Insertions of this cycle, the age key of this cycle, the no-dependency flags
    input  logic                                       rd_fire_i,
    input  req_t                                       ins_rd_i,
    input  logic              [ RD_IW-1:0]             rd_ins_idx_i,
    input  logic                                       wr_fire_i,
    input  req_t                                       ins_wr_i,
    input  logic              [ WR_IW-1:0]             wr_ins_idx_i,
    input  logic              [ KEY_W-1:0]             now_key_i,
    output logic                                       rd_nodep_o,
    output logic                                       wr_nodep_o,
    // Open-row table for the fast path (elb_txn_bank_state)
    input  logic              [    NB-1:0][ ROW_W-1:0] tab_row_i,
    input  logic              [    NB-1:0]             open_next_i,
    input  logic              [    NB-1:0]             act_here_i,
    input  logic              [ ROW_W-1:0]             act_row_i,
    input  logic              [    NB-1:0]             row_evt_i,
    // Read pool: eligibility, pick bits, bank one-hot and field, pair matrices, candidate bits
    input  logic              [    RN-1:0]             rd_elig_i,
    input  logic              [    RN-1:0]             rd_prio_i,
    input  logic              [    RN-1:0]             rd_hp_i,
    // Reads of class HIGH or REG at insertion (valid entries)
    input  logic              [    RN-1:0]             rd_top_i,
    input  logic              [    RN-1:0]             rd_hit_i,
    input  logic              [    RN-1:0]             rd_same_i,
    input  logic              [    NB-1:0][    RN-1:0] rd_member_i,
    input  logic              [    RN-1:0][BANK_W-1:0] rd_bank_i,
    input  logic              [    RN-1:0][    RN-1:0] rd_older_i,
    input  logic              [    RN-1:0][    RN-1:0] rd_sb_i,
    input  logic              [    RN-1:0]             rd_valid_i,
    input  logic              [    RN-1:0]             rd_valid_next_i,
    input  logic              [    RN-1:0]             rd_retire_i,
    // Column-grant retirements alone (forwarded reads and dropped write-backs are never eligible)
    input  logic              [    RN-1:0]             rd_retire_col_i,
    input  logic              [    RN-1:0]             rd_hit_next_i,
    input  logic              [    RN-1:0]             rd_hit_evt_i,
    input  logic              [    RN-1:0]             rd_fwd_i,
    input  logic              [    RN-1:0]             rd_fwd_next_i,
    // Forwarding mode kept after this cycle (reads not in their insertion stage), the read
    // presented on fwd_o
    input  logic              [    RN-1:0]             rd_fwd_keep_i,
    input  logic              [    RN-1:0]             rd_fwd_busy_i,
    input  logic              [    RN-1:0][ KEY_W-1:0] rd_key_i,
    // Read pool: the entry in its insertion stage, the read of a forwarding transfer (one-hot)
    input  logic              [    RN-1:0]             rd_new_i,
    input  logic              [    RN-1:0]             rd_fwd_fire_i,
    // Write pool: the same
    input  logic              [    WN-1:0]             wr_elig_i,
    input  logic              [    WN-1:0]             wr_prio_i,
    input  logic              [    WN-1:0]             wr_hit_i,
    input  logic              [    WN-1:0]             wr_same_i,
    input  logic              [    NB-1:0][    WN-1:0] wr_member_i,
    input  logic              [    WN-1:0][BANK_W-1:0] wr_bank_i,
    input  logic              [    WN-1:0][    WN-1:0] wr_older_i,
    input  logic              [    WN-1:0][    WN-1:0] wr_sb_i,
    input  logic              [    WN-1:0]             wr_valid_i,
    input  logic              [    WN-1:0]             wr_valid_next_i,
    input  logic              [    WN-1:0]             wr_retire_col_i,
    input  logic              [    WN-1:0]             wr_hit_next_i,
    input  logic              [    WN-1:0]             wr_hit_evt_i,
    input  logic              [    WN-1:0][ KEY_W-1:0] wr_key_i,
    input  logic              [    WN-1:0]             wr_new_i,
    input  logic              [WCNT_W-1:0]             wr_cnt_i,
    // Grouping state (elb_txn_bank_state)
    input  logic              [    NB-1:0]             mode_run_i,
    input  logic              [    NB-1:0]             mode_cap_i,
    input  logic              [    NB-1:0]             at_cap1_i,
    input  logic                                       grp_en_i,
    input  logic                                       cap_one_i,
    // Column grant (retirement) and the granted entry's bits
    input  gnt_t                                       col_rd_i,
    input  logic                                       col_wr_i,
    input  logic                                       gnt_same_i,
    input  logic                                       gnt_hit_i,
    // Drain request and drain state
    input  logic                                       drain_req_i,
    output logic                                       drain_o,
    // Candidates and next candidates to the bank machines
    output logic              [    NB-1:0]             cand_valid_o,
    output cand_t             [    NB-1:0]             cand_o,
    output logic              [    NB-1:0]             cand_next_valid_o,
    output cand_t             [    NB-1:0]             cand_next_o,
    output logic              [    NB-1:0]             bank_hit_o,
    // Queued row hits per bank: at least one, at least two (for the pool read ports)
    output logic              [    NB-1:0]             hits_ge1_o,
    output logic              [    NB-1:0]             hits_ge2_o
);

  // ------------------------------------------------------------------------------------------
  // Per-bank pick of each pool, read/write choice
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] rd_any_elig;
  logic [NB-1:0] rd_any_top;
  logic [NB-1:0] rd_any_oth;
  logic [NB-1:0] rd_any_prio;
  logic [NB-1:0] rd_other;
  logic rd_elig_any;
  logic rd_norm_any;
  logic [RN-1:0] rd_w1;
  logic [RN-1:0] rd_w2;
  logic [RN-1:0] rd_w3;
  logic [NB-1:0] wr_any_elig;
  logic [NB-1:0] wr_any_top;
  logic [NB-1:0] wr_any_oth;
  logic [NB-1:0] wr_any_prio;
  logic [NB-1:0] wr_other;
  logic wr_elig_any;
  logic wr_norm_any;
  logic [WN-1:0] wr_w1;
  logic [WN-1:0] wr_w2;
  logic [WN-1:0] wr_w3;

  logic [NB-1:0] top_off;

  elb_txn_bank_pick #(
      .CFG(CFG),
      .N  (RN)
  ) u_rd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .elig_i    (rd_elig_i),
      .prio_i    (rd_prio_i),
      .top_i     (rd_top_i),
      .hit_i     (rd_hit_i),
      .same_i    (rd_same_i),
      .member_i  (rd_member_i),
      .older_i   (rd_older_i),
      .sb_i      (rd_sb_i),
      .mode_run_i(mode_run_i),
      .mode_cap_i(mode_cap_i),
      .top_off_i (top_off),
      .drop_i    (rd_retire_col_i),
      .any_elig_o(rd_any_elig),
      .any_top_o (rd_any_top),
      .any_oth_o (rd_any_oth),
      .any_prio_o(rd_any_prio),
      .other_o   (rd_other),
      .elig_any_o(rd_elig_any),
      .norm_any_o(rd_norm_any),
      .w1_q_o    (rd_w1),
      .w2_q_o    (rd_w2),
      .w3_q_o    (rd_w3)
  );

  elb_txn_bank_pick #(
      .CFG(CFG),
      .N  (WN)
  ) u_wr_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .elig_i    (wr_elig_i),
      .prio_i    (wr_prio_i),
      .top_i     ('0),
      .hit_i     (wr_hit_i),
      .same_i    (wr_same_i),
      .member_i  (wr_member_i),
      .older_i   (wr_older_i),
      .sb_i      (wr_sb_i),
      .mode_run_i(mode_run_i),
      .mode_cap_i(mode_cap_i),
      .top_off_i ('0),
      .drop_i    (wr_retire_col_i),
      .any_elig_o(wr_any_elig),
      .any_top_o (wr_any_top),
      .any_oth_o (wr_any_oth),
      .any_prio_o(wr_any_prio),
      .other_o   (wr_other),
      .elig_any_o(wr_elig_any),
      .norm_any_o(wr_norm_any),
      .w1_q_o    (wr_w1),
      .w2_q_o    (wr_w2),
      .w3_q_o    (wr_w3)
  );

  // Top-level guard: the column grant of this cycle and whether it retires a top read (the
  // retirement vector is one-hot), another prio entry of the bank (a level-1 read, an urgent
  // write) eligible in this cycle's stage 1.
  logic gnt_col;
  logic gnt_top;

  assign gnt_col = col_rd_i.valid && ((col_rd_i.cmd == elb_pkg::ELB_CMD_RD)
      || (col_rd_i.cmd == elb_pkg::ELB_CMD_RDA) || (col_rd_i.cmd == elb_pkg::ELB_CMD_WR)
      || (col_rd_i.cmd == elb_pkg::ELB_CMD_WRA));
  assign gnt_top = |(rd_retire_col_i & rd_top_i);

  elb_txn_top_guard #(
      .CFG(CFG)
  ) u_top_guard (
      .clk        (clk),
      .rst_n      (rst_n),
      .gnt_valid_i(gnt_col),
      .gnt_bank_i (col_rd_i.bank),
      .gnt_top_i  (gnt_top),
      .oth_i      (rd_any_oth | wr_any_prio),
      .top_off_o  (top_off)
  );

  logic [NB-1:0] choose_rd;
  logic [NB-1:0] choose_wr;
  logic rd_elig_any_q;
  logic wr_elig_any_q;

  elb_txn_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .hi_wm_i      (csr_i.sched.wr_hi_wm),
      .lo_wm_i      (csr_i.sched.wr_lo_wm),
      .max_wr_i     (csr_i.sched.drain_max_wr),
      .rd_wait_i    (csr_i.sched.drain_rd_wait),
      .drain_req_i  (drain_req_i),
      .wr_cnt_i     (wr_cnt_i),
      .wr_gnt_i     (col_wr_i),
      .rd_snap_i    (rd_valid_i & ~rd_fwd_i),
      .rd_retire_i  (rd_retire_i),
      .rd_any_elig_i(rd_any_elig),
      .rd_any_top_i (rd_any_top),
      .rd_any_prio_i(rd_any_prio),
      .rd_elig_any_i(rd_elig_any),
      .rd_norm_any_i(rd_norm_any),
      .wr_any_elig_i(wr_any_elig),
      .wr_any_prio_i(wr_any_prio),
      .wr_elig_any_i(wr_elig_any),
      .choose_rd_o  (choose_rd),
      .choose_wr_o  (choose_wr),
      .drain_o      (drain_o),
      .rd_elig_any_o(rd_elig_any_q),
      .wr_elig_any_o(wr_elig_any_q)
  );

  // ------------------------------------------------------------------------------------------
  // Candidate registers
  // ------------------------------------------------------------------------------------------
  logic [RN-1:0] rd_hitv_next;
  logic [WN-1:0] wr_hitv_next;

  assign rd_hitv_next = rd_valid_next_i & rd_hit_next_i & ~rd_fwd_next_i;
  assign wr_hitv_next = wr_valid_next_i & wr_hit_next_i;

  // The same bits, for the entries other than those in their insertion stage and the read on
  // fwd_o, from early signals only: those entries' bits come late (the insertion-stage address
  // compares, the forwarding handshake, the write-back drop) and enter the row-hit counts after
  // the count trees (elb_txn_hit_cnt).
  logic [RN-1:0] rd_hitv_base;
  logic [WN-1:0] wr_hitv_base;

  assign rd_hitv_base = rd_valid_i & ~rd_retire_col_i & rd_hit_evt_i & ~rd_fwd_keep_i & ~rd_new_i
      & ~rd_fwd_busy_i;
  assign wr_hitv_base = wr_valid_i & ~wr_retire_col_i & wr_hit_evt_i & ~wr_new_i;

  elb_txn_cand #(
      .CFG   (CFG),
      .req_t (req_t),
      .cand_t(cand_t),
      .gnt_t (gnt_t),
      .KEY_W (KEY_W)
  ) u_cand (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_fire_i        (rd_fire_i),
      .rd_req_i         (ins_rd_i),
      .rd_idx_i         (rd_ins_idx_i),
      .wr_fire_i        (wr_fire_i),
      .wr_req_i         (ins_wr_i),
      .wr_idx_i         (wr_ins_idx_i),
      .now_key_i        (now_key_i),
      .rd_nodep_o       (rd_nodep_o),
      .wr_nodep_o       (wr_nodep_o),
      .tab_row_i        (tab_row_i),
      .open_next_i      (open_next_i),
      .act_here_i       (act_here_i),
      .act_row_i        (act_row_i),
      .row_evt_i        (row_evt_i),
      .drain_i          (drain_o),
      .rd_elig_any_i    (rd_elig_any_q),
      .wr_elig_any_i    (wr_elig_any_q),
      .choose_rd_i      (choose_rd),
      .choose_wr_i      (choose_wr),
      .rd_valid_i       (rd_valid_i),
      .rd_retire_i      (rd_retire_col_i),
      .rd_member_i      (rd_member_i),
      .rd_bank_i        (rd_bank_i),
      .rd_w1_i          (rd_w1),
      .rd_w2_i          (rd_w2),
      .rd_w3_i          (rd_w3),
      .rd_key_i         (rd_key_i),
      .rd_hit_next_i    (rd_hit_evt_i),
      .rd_hitv_next_i   (rd_hitv_next),
      .rd_same_i        (rd_same_i),
      .rd_hp_i          (rd_hp_i),
      .rd_top_i         (rd_top_i),
      .rd_prio_i        (rd_prio_i),
      .rd_new_i         (rd_new_i),
      .rd_fwd_fire_i    (rd_fwd_fire_i),
      .rd_fwd_busy_i    (rd_fwd_busy_i),
      .rd_hitv_base_i   (rd_hitv_base),
      .wr_hitv_base_i   (wr_hitv_base),
      .wr_valid_i       (wr_valid_i),
      .wr_retire_i      (wr_retire_col_i),
      .wr_member_i      (wr_member_i),
      .wr_bank_i        (wr_bank_i),
      .wr_w1_i          (wr_w1),
      .wr_w2_i          (wr_w2),
      .wr_w3_i          (wr_w3),
      .wr_key_i         (wr_key_i),
      .wr_hit_next_i    (wr_hit_evt_i),
      .wr_hitv_next_i   (wr_hitv_next),
      .wr_same_i        (wr_same_i),
      .wr_prio_i        (wr_prio_i),
      .wr_new_i         (wr_new_i),
      .grp_en_i         (grp_en_i),
      .cap_one_i        (cap_one_i),
      .mode_run_i       (mode_run_i),
      .mode_cap_i       (mode_cap_i),
      .at_cap1_i        (at_cap1_i),
      .rd_other_i       (rd_other),
      .wr_other_i       (wr_other),
      .col_rd_i         (col_rd_i),
      .gnt_same_i       (gnt_same_i),
      .gnt_hit_i        (gnt_hit_i),
      .cand_valid_o     (cand_valid_o),
      .cand_o           (cand_o),
      .cand_next_valid_o(cand_next_valid_o),
      .cand_next_o      (cand_next_o),
      .bank_hit_o       (bank_hit_o),
      .hits_ge1_o       (hits_ge1_o),
      .hits_ge2_o       (hits_ge2_o)
  );

  // Register fields other than the drain limits and watermarks.
  logic unused;
  assign unused = ^{csr_i, wr_norm_any, wr_any_top, wr_any_oth};

endmodule : elb_txn_select
