// elb_txn_select: candidate stage of the transaction scheduler: per-bank pick of each pool,
// read/write choice and drain runs, and the per-bank candidate registers.
//
// Function: decodes the bank membership of the entries once; elb_txn_bank_pick per pool (pick
//   levels, best and next-best entry per bank as indices); elb_txn_drain (watermarks, drain
//   runs, read hold, per-bank read/write choice); elb_txn_cand (candidate registers C1, C2, the
//   empty-bank fast path, the shown candidate and its bits, bank_hit_o, the queued row-hit
//   counts for the pool read ports, the grouping look-ahead inputs of the picks).
// Latency: pick stage 1 from the entry state of cycle t, stage 2 in t + 1, candidates loaded at
//   the end of t + 1; an insertion in k is the candidate of an empty bank in k + 1.
// Handshakes: none; the candidates are level information.
module elb_txn_select #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned TS_W = CFG.ts_w,
    localparam int unsigned WCNT_W = $clog2(CFG.wr_pool + 1)
) (
    // Clock and reset
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Registers (sched.* drain fields)
    input  elb_pkg::elb_csr_t                          csr_i,
    // Insertions of this cycle, and their no-dependency flags
    input  logic                                       rd_fire_i,
    input  req_t                                       ins_rd_i,
    input  logic              [ RD_IW-1:0]             rd_ins_idx_i,
    input  logic                                       wr_fire_i,
    input  req_t                                       ins_wr_i,
    input  logic              [ WR_IW-1:0]             wr_ins_idx_i,
    output logic                                       rd_nodep_o,
    output logic                                       wr_nodep_o,
    // Read pool: eligibility, pick bits, bank fields, pair matrices, candidate bits
    input  logic              [    RN-1:0]             rd_elig_i,
    input  logic              [    RN-1:0]             rd_prio_i,
    input  logic              [    RN-1:0]             rd_hp_i,
    input  logic              [    RN-1:0]             rd_hit_i,
    input  logic              [    RN-1:0]             rd_same_i,
    input  logic              [    RN-1:0][BANK_W-1:0] rd_bank_i,
    input  logic              [    RN-1:0][    RN-1:0] rd_osb_i,
    input  logic              [    RN-1:0][    RN-1:0] rd_ssb_i,
    input  logic              [    RN-1:0]             rd_valid_i,
    input  logic              [    RN-1:0]             rd_valid_next_i,
    input  logic              [    RN-1:0]             rd_retire_i,
    input  logic              [    RN-1:0]             rd_hit_next_i,
    input  logic              [    RN-1:0]             rd_fwd_i,
    input  logic              [    RN-1:0]             rd_fwd_next_i,
    input  logic              [    RN-1:0]             rd_hit_now_i,
    input  logic              [    RN-1:0]             rd_same_now_i,
    input  logic              [    RN-1:0]             rd_gnt_src_i,
    input  logic              [    RN-1:0][  TS_W-1:0] rd_ts_i,
    // Write pool: the same
    input  logic              [    WN-1:0]             wr_elig_i,
    input  logic              [    WN-1:0]             wr_prio_i,
    input  logic              [    WN-1:0]             wr_hit_i,
    input  logic              [    WN-1:0]             wr_same_i,
    input  logic              [    WN-1:0][BANK_W-1:0] wr_bank_i,
    input  logic              [    WN-1:0][    WN-1:0] wr_osb_i,
    input  logic              [    WN-1:0][    WN-1:0] wr_ssb_i,
    input  logic              [    WN-1:0]             wr_valid_i,
    input  logic              [    WN-1:0]             wr_valid_next_i,
    input  logic              [    WN-1:0]             wr_retire_i,
    input  logic              [    WN-1:0]             wr_hit_next_i,
    input  logic              [    WN-1:0]             wr_hit_now_i,
    input  logic              [    WN-1:0]             wr_same_now_i,
    input  logic              [    WN-1:0]             wr_gnt_src_i,
    input  logic              [    WN-1:0][  TS_W-1:0] wr_ts_i,
    input  logic              [WCNT_W-1:0]             wr_cnt_i,
    // Grouping state (elb_txn_bank_state)
    input  logic              [    NB-1:0]             mode_run_i,
    input  logic              [    NB-1:0]             mode_cap_i,
    input  logic              [    NB-1:0]             at_cap1_i,
    input  logic              [    NB-1:0]             last_write_i,
    input  logic                                       grp_en_i,
    input  logic                                       cap_one_i,
    // Column grant (retirement) and the granted entry's bits
    input  gnt_t                                       col_rd_i,
    input  logic                                       col_wr_i,
    input  logic                                       gnt_same_i,
    input  logic                                       gnt_hit_i,
    input  logic                                       gnt_other_i,
    // Drain request and drain state
    input  logic                                       drain_req_i,
    output logic                                       drain_o,
    // Candidates to the bank machines
    output logic              [    NB-1:0]             cand_valid_o,
    output cand_t             [    NB-1:0]             cand_o,
    output logic              [    NB-1:0]             bank_hit_o,
    // Queued row hits per bank: at least one, at least two (for the pool read ports)
    output logic              [    NB-1:0]             hits_ge1_o,
    output logic              [    NB-1:0]             hits_ge2_o
);

  // ------------------------------------------------------------------------------------------
  // Per-bank pick of each pool, read/write choice
  // ------------------------------------------------------------------------------------------
  // Bank membership of the entries, decoded once for the picks and the candidate registers.
  logic [NB-1:0][RN-1:0] rd_member;
  logic [NB-1:0][WN-1:0] wr_member;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned i = 0; i < RN; i++) begin
        rd_member[b][i] = (rd_bank_i[i] == BANK_W'(b));
      end
      for (int unsigned i = 0; i < WN; i++) begin
        wr_member[b][i] = (wr_bank_i[i] == BANK_W'(b));
      end
    end
  end

  // Grouping look-ahead of the picks: entries that are C1 of their bank, per pool, and the
  // bank's mode after a grant of C1 (from the candidate registers).
  logic [RN-1:0] rd_c1;
  logic [WN-1:0] wr_c1;
  logic [NB-1:0] rd_next_run;
  logic [NB-1:0] rd_next_cap;
  logic [NB-1:0] wr_next_run;
  logic [NB-1:0] wr_next_cap;
  logic [NB-1:0] rd_any_elig;
  logic [NB-1:0] rd_any_prio;
  logic [NB-1:0] rd_other;
  logic rd_elig_any;
  logic rd_norm_any;
  logic [NB-1:0] rd_w1_valid;
  logic [NB-1:0][RD_IW-1:0] rd_w1_idx;
  logic [NB-1:0] rd_w2_valid;
  logic [NB-1:0][RD_IW-1:0] rd_w2_idx;
  logic [NB-1:0] wr_any_elig;
  logic [NB-1:0] wr_any_prio;
  logic [NB-1:0] wr_other;
  logic wr_elig_any;
  logic wr_norm_any;
  logic [NB-1:0] wr_w1_valid;
  logic [NB-1:0][WR_IW-1:0] wr_w1_idx;
  logic [NB-1:0] wr_w2_valid;
  logic [NB-1:0][WR_IW-1:0] wr_w2_idx;

  elb_txn_bank_pick #(
      .CFG(CFG),
      .N  (RN)
  ) u_rd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .elig_i    (rd_elig_i),
      .prio_i    (rd_prio_i),
      .hit_i     (rd_hit_i),
      .same_i    (rd_same_i),
      .bank_i    (rd_bank_i),
      .member_i  (rd_member),
      .osb_i     (rd_osb_i),
      .ssb_i     (rd_ssb_i),
      .c1_i      (rd_c1),
      .next_run_i(rd_next_run),
      .next_cap_i(rd_next_cap),
      .mode_run_i(mode_run_i),
      .mode_cap_i(mode_cap_i),
      .any_elig_o(rd_any_elig),
      .any_prio_o(rd_any_prio),
      .other_o   (rd_other),
      .elig_any_o(rd_elig_any),
      .norm_any_o(rd_norm_any),
      .w1_valid_o(rd_w1_valid),
      .w1_idx_o  (rd_w1_idx),
      .w2_valid_o(rd_w2_valid),
      .w2_idx_o  (rd_w2_idx)
  );

  elb_txn_bank_pick #(
      .CFG(CFG),
      .N  (WN)
  ) u_wr_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .elig_i    (wr_elig_i),
      .prio_i    (wr_prio_i),
      .hit_i     (wr_hit_i),
      .same_i    (wr_same_i),
      .bank_i    (wr_bank_i),
      .member_i  (wr_member),
      .osb_i     (wr_osb_i),
      .ssb_i     (wr_ssb_i),
      .c1_i      (wr_c1),
      .next_run_i(wr_next_run),
      .next_cap_i(wr_next_cap),
      .mode_run_i(mode_run_i),
      .mode_cap_i(mode_cap_i),
      .any_elig_o(wr_any_elig),
      .any_prio_o(wr_any_prio),
      .other_o   (wr_other),
      .elig_any_o(wr_elig_any),
      .norm_any_o(wr_norm_any),
      .w1_valid_o(wr_w1_valid),
      .w1_idx_o  (wr_w1_idx),
      .w2_valid_o(wr_w2_valid),
      .w2_idx_o  (wr_w2_idx)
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

  elb_txn_cand #(
      .CFG   (CFG),
      .req_t (req_t),
      .cand_t(cand_t),
      .gnt_t (gnt_t)
  ) u_cand (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_fire_i     (rd_fire_i),
      .rd_req_i      (ins_rd_i),
      .rd_idx_i      (rd_ins_idx_i),
      .wr_fire_i     (wr_fire_i),
      .wr_req_i      (ins_wr_i),
      .wr_idx_i      (wr_ins_idx_i),
      .rd_nodep_o    (rd_nodep_o),
      .wr_nodep_o    (wr_nodep_o),
      .drain_i       (drain_o),
      .rd_elig_any_i (rd_elig_any_q),
      .wr_elig_any_i (wr_elig_any_q),
      .choose_rd_i   (choose_rd),
      .choose_wr_i   (choose_wr),
      .rd_valid_i    (rd_valid_i),
      .rd_retire_i   (rd_retire_i),
      .rd_member_i   (rd_member),
      .rd_hitv_next_i(rd_hitv_next),
      .rd_hp_i       (rd_hp_i),
      .rd_prio_i     (rd_prio_i),
      .rd_hit_now_i  (rd_hit_now_i),
      .rd_same_now_i (rd_same_now_i),
      .rd_ts_i       (rd_ts_i),
      .wr_valid_i    (wr_valid_i),
      .wr_retire_i   (wr_retire_i),
      .wr_member_i   (wr_member),
      .wr_hitv_next_i(wr_hitv_next),
      .wr_hp_i       (wr_prio_i),
      .wr_hit_now_i  (wr_hit_now_i),
      .wr_same_now_i (wr_same_now_i),
      .wr_ts_i       (wr_ts_i),
      .rd_w1_valid_i (rd_w1_valid),
      .rd_w1_idx_i   (rd_w1_idx),
      .rd_w2_valid_i (rd_w2_valid),
      .rd_w2_idx_i   (rd_w2_idx),
      .wr_w1_valid_i (wr_w1_valid),
      .wr_w1_idx_i   (wr_w1_idx),
      .wr_w2_valid_i (wr_w2_valid),
      .wr_w2_idx_i   (wr_w2_idx),
      .grp_en_i      (grp_en_i),
      .cap_one_i     (cap_one_i),
      .mode_run_i    (mode_run_i),
      .mode_cap_i    (mode_cap_i),
      .at_cap1_i     (at_cap1_i),
      .last_write_i  (last_write_i),
      .rd_other_i    (rd_other),
      .wr_other_i    (wr_other),
      .col_rd_i      (col_rd_i),
      .gnt_same_i    (gnt_same_i),
      .gnt_hit_i     (gnt_hit_i),
      .gnt_other_i   (gnt_other_i),
      .rd_gnt_src_i  (rd_gnt_src_i),
      .wr_gnt_src_i  (wr_gnt_src_i),
      .cand_valid_o  (cand_valid_o),
      .cand_o        (cand_o),
      .bank_hit_o    (bank_hit_o),
      .hits_ge1_o    (hits_ge1_o),
      .hits_ge2_o    (hits_ge2_o),
      .rd_c1_o       (rd_c1),
      .wr_c1_o       (wr_c1),
      .rd_next_run_o (rd_next_run),
      .rd_next_cap_o (rd_next_cap),
      .wr_next_run_o (wr_next_run),
      .wr_next_cap_o (wr_next_cap)
  );

  // Register fields other than the drain limits and watermarks.
  logic unused;
  assign unused = ^{csr_i, wr_norm_any};

endmodule : elb_txn_select
