// elb_txn_cand: per-bank candidate registers of the transaction scheduler, in index form.
//
// Function: one elb_txn_cand_bank per bank (current and next candidate C1, C2, the shown
//   candidate and its bits, the grouping-cap hide, the bank's queued row-hit count); here the
//   bank occupancy, the empty-bank fast path and the no-dependency flags of the insertions, and
//   the grouping look-ahead vectors of the picks (the entries that are C1 of their bank).
// Latency: insertion in k -> fast-path candidate in k + 1; stage-2 winners of t -> C1, C2 in
//   t + 1; the shown select and the bit reads are combinational from registers and col_rd_i.
// Handshakes: the candidate is level information; none.
// Timing: col_rd_i (register) -> index compare -> 2:1 index select -> N:1 bit reads (about 12
//   levels); ins_*_i from the arbiter -> bank compare -> occupancy AND -> load select (about 6).
module elb_txn_cand #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned TS_W = CFG.ts_w
) (
    // Clock and reset
    input  logic                         clk,
    input  logic                         rst_n,
    // Insertions of this cycle
    input  logic                         rd_fire_i,
    input  req_t                         rd_req_i,
    input  logic  [RD_IW-1:0]            rd_idx_i,
    input  logic                         wr_fire_i,
    input  req_t                         wr_req_i,
    input  logic  [WR_IW-1:0]            wr_idx_i,
    output logic                         rd_nodep_o,
    output logic                         wr_nodep_o,
    // Drain state (registers of elb_txn_drain)
    input  logic                         drain_i,
    input  logic                         rd_elig_any_i,
    input  logic                         wr_elig_any_i,
    input  logic  [   NB-1:0]            choose_rd_i,
    input  logic  [   NB-1:0]            choose_wr_i,
    // Read pool state and the bits a candidate shows
    input  logic  [   RN-1:0]            rd_valid_i,
    input  logic  [   RN-1:0]            rd_retire_i,
    input  logic  [   NB-1:0][   RN-1:0] rd_member_i,
    input  logic  [   RN-1:0]            rd_hitv_next_i,
    input  logic  [   RN-1:0]            rd_hp_i,
    input  logic  [   RN-1:0]            rd_prio_i,
    input  logic  [   RN-1:0]            rd_hit_now_i,
    input  logic  [   RN-1:0]            rd_same_now_i,
    input  logic  [   RN-1:0][ TS_W-1:0] rd_ts_i,
    // Write pool state and the bits a candidate shows
    input  logic  [   WN-1:0]            wr_valid_i,
    input  logic  [   WN-1:0]            wr_retire_i,
    input  logic  [   NB-1:0][   WN-1:0] wr_member_i,
    input  logic  [   WN-1:0]            wr_hitv_next_i,
    input  logic  [   WN-1:0]            wr_hp_i,
    input  logic  [   WN-1:0]            wr_hit_now_i,
    input  logic  [   WN-1:0]            wr_same_now_i,
    input  logic  [   WN-1:0][ TS_W-1:0] wr_ts_i,
    // Stage-2 winners
    input  logic  [   NB-1:0]            rd_w1_valid_i,
    input  logic  [   NB-1:0][RD_IW-1:0] rd_w1_idx_i,
    input  logic  [   NB-1:0]            rd_w2_valid_i,
    input  logic  [   NB-1:0][RD_IW-1:0] rd_w2_idx_i,
    input  logic  [   NB-1:0]            wr_w1_valid_i,
    input  logic  [   NB-1:0][WR_IW-1:0] wr_w1_idx_i,
    input  logic  [   NB-1:0]            wr_w2_valid_i,
    input  logic  [   NB-1:0][WR_IW-1:0] wr_w2_idx_i,
    // Grouping state
    input  logic                         grp_en_i,
    input  logic                         cap_one_i,
    input  logic  [   NB-1:0]            mode_run_i,
    input  logic  [   NB-1:0]            mode_cap_i,
    input  logic  [   NB-1:0]            at_cap1_i,
    input  logic  [   NB-1:0]            last_write_i,
    input  logic  [   NB-1:0]            rd_other_i,
    input  logic  [   NB-1:0]            wr_other_i,
    // Column grant (retirement) with the granted entry's same-source and row-hit bits
    input  gnt_t                         col_rd_i,
    input  logic                         gnt_same_i,
    input  logic                         gnt_hit_i,
    input  logic                         gnt_other_i,
    input  logic  [   RN-1:0]            rd_gnt_src_i,
    input  logic  [   WN-1:0]            wr_gnt_src_i,
    // To the bank machines
    output logic  [   NB-1:0]            cand_valid_o,
    output cand_t [   NB-1:0]            cand_o,
    output logic  [   NB-1:0]            bank_hit_o,
    // Queued row hits per bank: at least one, at least two (for the pool read ports)
    output logic  [   NB-1:0]            hits_ge1_o,
    output logic  [   NB-1:0]            hits_ge2_o,
    // Grouping look-ahead for the pick: entries that are C1 of their bank, per pool, and the
    // bank's mode after a grant of C1
    output logic  [   RN-1:0]            rd_c1_o,
    output logic  [   WN-1:0]            wr_c1_o,
    output logic  [   NB-1:0]            rd_next_run_o,
    output logic  [   NB-1:0]            rd_next_cap_o,
    output logic  [   NB-1:0]            wr_next_run_o,
    output logic  [   NB-1:0]            wr_next_cap_o
);

  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);

  function automatic logic [BANK_W-1:0] flat_bank(
      input logic [RANK_W-1:0] rank, input logic [BG_W-1:0] bg, input logic [BA_W-1:0] ba);
    return BANK_W'({rank, bg, ba});
  endfunction

  logic col_col;

  assign col_col = col_rd_i.valid && ((col_rd_i.cmd == elb_pkg::ELB_CMD_RD)
      || (col_rd_i.cmd == elb_pkg::ELB_CMD_RDA) || (col_rd_i.cmd == elb_pkg::ELB_CMD_WR)
      || (col_rd_i.cmd == elb_pkg::ELB_CMD_WRA));

  // ------------------------------------------------------------------------------------------
  // Bank occupancy (entries valid and not retired in this cycle)
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] occ;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      occ[b] = (|(rd_valid_i & ~rd_retire_i & rd_member_i[b]))
          || (|(wr_valid_i & ~wr_retire_i & wr_member_i[b]));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fast path and no-dependency flags of the insertions
  // ------------------------------------------------------------------------------------------
  logic [BANK_W-1:0] rd_ins_bank;
  logic [BANK_W-1:0] wr_ins_bank;
  logic rd_hp;
  logic rd_ok;
  logic wr_ok;
  logic [NB-1:0] fp_rd;
  logic [NB-1:0] fp_wr;

  assign rd_ins_bank = flat_bank(rd_req_i.addr.rank, rd_req_i.addr.bg, rd_req_i.addr.ba);
  assign wr_ins_bank = flat_bank(wr_req_i.addr.rank, wr_req_i.addr.bg, wr_req_i.addr.ba);
  assign rd_hp = (rd_req_i.cls >= elb_pkg::ELB_CLS_HIGH);

  // A write inserted with a read of the same bank is ordered after it: never "no dependency".
  assign rd_nodep_o = !occ[rd_ins_bank];
  assign wr_nodep_o = !occ[wr_ins_bank] && !(rd_fire_i && (rd_ins_bank == wr_ins_bank));

  // Read/write rule for an empty bank (drain state and eligibility flags of the last cycle).
  assign rd_ok = !drain_i || !wr_elig_any_i || rd_hp;
  assign wr_ok = drain_i || !rd_elig_any_i;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      fp_rd[b] = rd_fire_i && rd_ok && (rd_ins_bank == BANK_W'(b)) && !occ[b];
      fp_wr[b] = wr_fire_i && wr_ok && (wr_ins_bank == BANK_W'(b)) && wr_nodep_o;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Candidate registers per bank
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] c1_valid;
  logic [NB-1:0] c1_write;
  logic [NB-1:0][ENTRY_W-1:0] c1_idx;
  logic [NB-1:0] next_run;
  logic [NB-1:0] next_cap;
  logic [NB-1:0] gnt_here;
  logic [NB-1:0][RN-1:0] rd_hitv_bank;
  logic [NB-1:0][WN-1:0] wr_hitv_bank;

  // The column grant of this cycle per bank; the next-cycle row hits of each bank's entries.
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      gnt_here[b] = col_col && (col_rd_i.bank == BANK_W'(b));
      rd_hitv_bank[b] = rd_hitv_next_i & rd_member_i[b];
      wr_hitv_bank[b] = wr_hitv_next_i & wr_member_i[b];
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    elb_txn_cand_bank #(
        .CFG   (CFG),
        .cand_t(cand_t),
        .gnt_t (gnt_t)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .fp_rd_i       (fp_rd[b]),
        .fp_wr_i       (fp_wr[b]),
        .rd_idx_i      (rd_idx_i),
        .wr_idx_i      (wr_idx_i),
        .choose_rd_i   (choose_rd_i[b]),
        .choose_wr_i   (choose_wr_i[b]),
        .rd_w1_valid_i (rd_w1_valid_i[b]),
        .rd_w1_idx_i   (rd_w1_idx_i[b]),
        .rd_w2_valid_i (rd_w2_valid_i[b]),
        .rd_w2_idx_i   (rd_w2_idx_i[b]),
        .wr_w1_valid_i (wr_w1_valid_i[b]),
        .wr_w1_idx_i   (wr_w1_idx_i[b]),
        .wr_w2_valid_i (wr_w2_valid_i[b]),
        .wr_w2_idx_i   (wr_w2_idx_i[b]),
        .col_col_i     (col_col),
        .col_rd_i      (col_rd_i),
        .gnt_here_i    (gnt_here[b]),
        .gnt_same_i    (gnt_same_i),
        .gnt_hit_i     (gnt_hit_i),
        .gnt_other_i   (gnt_other_i),
        .rd_hp_i       (rd_hp_i),
        .rd_prio_i     (rd_prio_i),
        .rd_hit_now_i  (rd_hit_now_i),
        .rd_same_now_i (rd_same_now_i),
        .rd_gnt_src_i  (rd_gnt_src_i),
        .rd_ts_i       (rd_ts_i),
        .wr_hp_i       (wr_hp_i),
        .wr_hit_now_i  (wr_hit_now_i),
        .wr_same_now_i (wr_same_now_i),
        .wr_gnt_src_i  (wr_gnt_src_i),
        .wr_ts_i       (wr_ts_i),
        .rd_hitv_next_i(rd_hitv_bank[b]),
        .wr_hitv_next_i(wr_hitv_bank[b]),
        .grp_en_i      (grp_en_i),
        .cap_one_i     (cap_one_i),
        .mode_run_i    (mode_run_i[b]),
        .mode_cap_i    (mode_cap_i[b]),
        .at_cap1_i     (at_cap1_i[b]),
        .last_write_i  (last_write_i[b]),
        .rd_other_i    (rd_other_i[b]),
        .wr_other_i    (wr_other_i[b]),
        .cand_valid_o  (cand_valid_o[b]),
        .cand_o        (cand_o[b]),
        .bank_hit_o    (bank_hit_o[b]),
        .hits_ge1_o    (hits_ge1_o[b]),
        .hits_ge2_o    (hits_ge2_o[b]),
        .c1_valid_o    (c1_valid[b]),
        .c1_write_o    (c1_write[b]),
        .c1_idx_o      (c1_idx[b]),
        .next_run_o    (next_run[b]),
        .next_cap_o    (next_cap[b])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Grouping look-ahead: the entries that are C1 of their bank; the mode a grant of C1 leaves
  // the bank in, for the pool of C1
  // ------------------------------------------------------------------------------------------
  always_comb begin
    rd_c1_o = '0;
    wr_c1_o = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      rd_next_run_o[b] = next_run[b] && !c1_write[b];
      rd_next_cap_o[b] = next_cap[b] && !c1_write[b];
      wr_next_run_o[b] = next_run[b] && c1_write[b];
      wr_next_cap_o[b] = next_cap[b] && c1_write[b];
      if (c1_valid[b] && !c1_write[b]) begin
        rd_c1_o[RD_IW'(c1_idx[b])] = 1'b1;
      end
      if (c1_valid[b] && c1_write[b]) begin
        wr_c1_o[WR_IW'(c1_idx[b])] = 1'b1;
      end
    end
  end

  // Request fields the candidate does not carry (id, qos, buffer index, full, row, column).
  logic unused;
  assign unused = ^{rd_req_i, wr_req_i};

`ifndef SYNTHESIS
  a_fp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fp_rd
  ) && $onehot0(
      fp_wr
  ) && ((fp_rd & fp_wr) == '0))
  else $error("elb_txn_cand: fast path loads more than one bank per pool or both pools");

  a_fp_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ((fp_rd | fp_wr) & occ) == '0)
  else $error("elb_txn_cand: fast path into a bank that holds an entry");
`endif

endmodule : elb_txn_cand
