// elb_txn_cand: load stage of the transaction scheduler's candidates, one register per bank.
//
// Function: bank occupancy and the empty-bank fast path (the inserted request with its row hit
//   from the open-row table after this cycle's events); the no-dependency flags of the
//   insertions; per entry the load choices: candidate W2 and next candidate W3 where its bank had
//   a column grant in this or the previous cycle (the next candidate moves up), else W1 and W2,
//   without the entries retired in this or the previous cycle (the pick's result is two cycles
//   older; the previous cycle's retirements are masked at the stage-2 register); the read/write
//   choice aligned with them; the queued row hits per bank (elb_txn_hit_cnt, recounted for the
//   banks this cycle's events name); one elb_txn_cand_bank per bank (hide, registers) with its
//   field extraction (elb_txn_cand_take).
// Latency: insertion in k -> fast-path candidate in k + 1; the pick's winners registered in t
//   (w1_q, w2_q) -> candidate registers loaded at the end of t, shown in t + 1.
// Handshakes: the candidate is level information; none.
// Timing: col_rd_i (register) -> bank compare per entry -> choice and mask -> field AND-OR per
//   bank (elb_txn_cand_take); ins_*_i from the arbiter -> bank compare and per-bank row compare
//   -> occupancy AND -> fast-path load; the late row-hit bits (insertion stages, fwd_o) pass only
//   the add after the count trees.
module elb_txn_cand #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    parameter int unsigned KEY_W = 8,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned ROW_W = CFG.row_w
) (
    // Clock and reset
    input  logic                          clk,
    input  logic                          rst_n,
    // Insertions of this cycle and the age key of this cycle
    input  logic                          rd_fire_i,
    input  req_t                          rd_req_i,
    input  logic  [RD_IW-1:0]             rd_idx_i,
    input  logic                          wr_fire_i,
    input  req_t                          wr_req_i,
    input  logic  [WR_IW-1:0]             wr_idx_i,
    input  logic  [KEY_W-1:0]             now_key_i,
    output logic                          rd_nodep_o,
    output logic                          wr_nodep_o,
    // Open-row table: state, next state, ACT of this cycle per bank, its row, events per bank
    input  logic  [   NB-1:0][ ROW_W-1:0] tab_row_i,
    input  logic  [   NB-1:0]             open_next_i,
    input  logic  [   NB-1:0]             act_here_i,
    input  logic  [ROW_W-1:0]             act_row_i,
    input  logic  [   NB-1:0]             row_evt_i,
    // Drain state (registers of elb_txn_drain) and the stage-1 read/write choice
    input  logic                          drain_i,
    input  logic                          rd_elig_any_i,
    input  logic                          wr_elig_any_i,
    input  logic  [   NB-1:0]             choose_rd_i,
    input  logic  [   NB-1:0]             choose_wr_i,
    // Read pool: state, bank one-hot and field, stage-2 winners, fields of the candidate
    input  logic  [   RN-1:0]             rd_valid_i,
    input  logic  [   RN-1:0]             rd_retire_i,
    input  logic  [   NB-1:0][    RN-1:0] rd_member_i,
    input  logic  [   RN-1:0][BANK_W-1:0] rd_bank_i,
    input  logic  [   RN-1:0]             rd_w1_i,
    input  logic  [   RN-1:0]             rd_w2_i,
    input  logic  [   RN-1:0]             rd_w3_i,
    input  logic  [   RN-1:0][ KEY_W-1:0] rd_key_i,
    input  logic  [   RN-1:0]             rd_hit_next_i,
    input  logic  [   RN-1:0]             rd_hitv_next_i,
    input  logic  [   RN-1:0]             rd_same_i,
    input  logic  [   RN-1:0]             rd_hp_i,
    input  logic  [   RN-1:0]             rd_top_i,
    input  logic  [   RN-1:0]             rd_prio_i,
    // Read pool: the entry in its insertion stage, the read of a forwarding transfer (one-hot)
    input  logic  [   RN-1:0]             rd_new_i,
    input  logic  [   RN-1:0]             rd_fwd_fire_i,
    input  logic  [   RN-1:0]             rd_fwd_busy_i,
    // Next-state row-hit bits without the entries in their insertion stage and the read on fwd_o
    input  logic  [   RN-1:0]             rd_hitv_base_i,
    input  logic  [   WN-1:0]             wr_hitv_base_i,
    // Write pool: the same
    input  logic  [   WN-1:0]             wr_valid_i,
    input  logic  [   WN-1:0]             wr_retire_i,
    input  logic  [   NB-1:0][    WN-1:0] wr_member_i,
    input  logic  [   WN-1:0][BANK_W-1:0] wr_bank_i,
    input  logic  [   WN-1:0]             wr_w1_i,
    input  logic  [   WN-1:0]             wr_w2_i,
    input  logic  [   WN-1:0]             wr_w3_i,
    input  logic  [   WN-1:0][ KEY_W-1:0] wr_key_i,
    input  logic  [   WN-1:0]             wr_hit_next_i,
    input  logic  [   WN-1:0]             wr_hitv_next_i,
    input  logic  [   WN-1:0]             wr_same_i,
    input  logic  [   WN-1:0]             wr_prio_i,
    input  logic  [   WN-1:0]             wr_new_i,
    // Grouping state; another source eligible per bank and pool (stage 1 of this cycle)
    input  logic                          grp_en_i,
    input  logic                          cap_one_i,
    input  logic  [   NB-1:0]             mode_run_i,
    input  logic  [   NB-1:0]             mode_cap_i,
    input  logic  [   NB-1:0]             at_cap1_i,
    input  logic  [   NB-1:0]             rd_other_i,
    input  logic  [   NB-1:0]             wr_other_i,
    // Column grant (retirement) with the granted entry's same-source and row-hit bits
    input  gnt_t                          col_rd_i,
    input  logic                          gnt_same_i,
    input  logic                          gnt_hit_i,
    // To the bank machines
    output logic  [   NB-1:0]             cand_valid_o,
    output cand_t [   NB-1:0]             cand_o,
    output logic  [   NB-1:0]             cand_next_valid_o,
    output cand_t [   NB-1:0]             cand_next_o,
    output logic  [   NB-1:0]             bank_hit_o,
    // Queued row hits per bank: at least one, at least two (for the pool read ports)
    output logic  [   NB-1:0]             hits_ge1_o,
    output logic  [   NB-1:0]             hits_ge2_o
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
  logic rd_act_eq;
  logic wr_act_eq;
  logic [NB-1:0] fp_rd;
  logic [NB-1:0] fp_wr;
  logic [NB-1:0] fp_hit;

  assign rd_ins_bank = flat_bank(rd_req_i.addr.rank, rd_req_i.addr.bg, rd_req_i.addr.ba);
  assign wr_ins_bank = flat_bank(wr_req_i.addr.rank, wr_req_i.addr.bg, wr_req_i.addr.ba);
  assign rd_hp = (rd_req_i.cls >= elb_pkg::ELB_CLS_HIGH);

  // A write inserted with a read of the same bank is ordered after it: never "no dependency".
  assign rd_nodep_o = !occ[rd_ins_bank];
  assign wr_nodep_o = !occ[wr_ins_bank] && !(rd_fire_i && (rd_ins_bank == wr_ins_bank));

  // Read/write rule for an empty bank (drain state and eligibility flags of the last cycle).
  assign rd_ok = !drain_i || !wr_elig_any_i || rd_hp;
  assign wr_ok = drain_i || !rd_elig_any_i;

  // Row hit of the inserted request after this cycle's open-row events: every bank's row is
  // compared in parallel, the bank's own result is taken by the load.
  assign rd_act_eq = (act_row_i == rd_req_i.addr.row);
  assign wr_act_eq = (act_row_i == wr_req_i.addr.row);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      logic rd_hit;
      logic wr_hit;
      fp_rd[b] = rd_fire_i && rd_ok && (rd_ins_bank == BANK_W'(b)) && !occ[b];
      fp_wr[b] = wr_fire_i && wr_ok && (wr_ins_bank == BANK_W'(b)) && wr_nodep_o;
      rd_hit = act_here_i[b] ? rd_act_eq : (tab_row_i[b] == rd_req_i.addr.row);
      wr_hit = act_here_i[b] ? wr_act_eq : (tab_row_i[b] == wr_req_i.addr.row);
      fp_hit[b] = open_next_i[b] && (fp_rd[b] ? rd_hit : wr_hit);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Load choice per entry: W2 after a column grant of its bank in this or the previous cycle,
  // else W1; entries retired in this or the previous cycle are masked
  // ------------------------------------------------------------------------------------------
  logic [RN-1:0] rd_gnt_bank;
  logic [WN-1:0] wr_gnt_bank;
  logic [RN-1:0] rd_gnt_bank_q;
  logic [WN-1:0] wr_gnt_bank_q;
  logic [RN-1:0] rd_load;
  logic [WN-1:0] wr_load;
  logic [RN-1:0] rd_load_next;
  logic [WN-1:0] wr_load_next;
  logic [RN-1:0] rd_recent;
  logic [WN-1:0] wr_recent;
  logic [NB-1:0] gnt_here;
  logic [NB-1:0] choose_rd_q;
  logic [NB-1:0] choose_wr_q;

  always_comb begin
    for (int unsigned i = 0; i < RN; i++) begin
      rd_gnt_bank[i] = col_col && (rd_bank_i[i] == col_rd_i.bank);
    end
    for (int unsigned i = 0; i < WN; i++) begin
      wr_gnt_bank[i] = col_col && (wr_bank_i[i] == col_rd_i.bank);
    end
    for (int unsigned b = 0; b < NB; b++) begin
      gnt_here[b] = col_col && (col_rd_i.bank == BANK_W'(b));
    end
  end

  // Per entry: the entries of a bank with a recent grant load W2 and W3, the others W1 and W2.
  assign rd_recent = rd_gnt_bank | rd_gnt_bank_q;
  assign wr_recent = wr_gnt_bank | wr_gnt_bank_q;
  // The winners come without the entries retired in the previous cycle (masked at the stage-2
  // register); the retirement of this cycle is masked here.
  assign rd_load = ((rd_recent & rd_w2_i) | (~rd_recent & rd_w1_i)) & ~rd_retire_i;
  assign wr_load = ((wr_recent & wr_w2_i) | (~wr_recent & wr_w1_i)) & ~wr_retire_i;
  assign rd_load_next = ((rd_recent & rd_w3_i) | (~rd_recent & rd_w2_i)) & ~rd_retire_i;
  assign wr_load_next = ((wr_recent & wr_w3_i) | (~wr_recent & wr_w2_i)) & ~wr_retire_i;

  // The choice of stage 1 travels with the winners through stage 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gnt_bank_q <= '0;
      wr_gnt_bank_q <= '0;
      choose_rd_q   <= '0;
      choose_wr_q   <= '0;
    end else begin
      rd_gnt_bank_q <= rd_gnt_bank;
      wr_gnt_bank_q <= wr_gnt_bank;
      choose_rd_q   <= choose_rd_i;
      choose_wr_q   <= choose_wr_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queued row hits per bank: recounted for the banks of this cycle's hit changes
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NS = 5;

  logic [NS-1:0] slot_valid;
  logic [NS-1:0][BANK_W-1:0] slot_bank;
  logic [NB-1:0][1:0] hits;

  // The entries whose bits come late: the insertion stage of each pool, the read on fwd_o.
  localparam int unsigned NL = 3;

  logic [NL-1:0] late_hit;
  logic [NL-1:0][BANK_W-1:0] late_bank;

  always_comb begin
    late_hit  = '0;
    late_bank = '0;
    for (int unsigned i = 0; i < RN; i++) begin
      late_hit[0]  = late_hit[0] | (rd_new_i[i] & rd_hitv_next_i[i]);
      late_hit[1]  = late_hit[1] | (rd_fwd_busy_i[i] & !rd_new_i[i] & rd_hitv_next_i[i]);
      late_bank[0] = late_bank[0] | (rd_bank_i[i] & {BANK_W{rd_new_i[i]}});
      late_bank[1] = late_bank[1] | (rd_bank_i[i] & {BANK_W{rd_fwd_busy_i[i]}});
    end
    for (int unsigned i = 0; i < WN; i++) begin
      late_hit[2]  = late_hit[2] | (wr_new_i[i] & wr_hitv_next_i[i]);
      late_bank[2] = late_bank[2] | (wr_bank_i[i] & {BANK_W{wr_new_i[i]}});
    end
  end

  // Slots: 0 the ACT of the cycle (it sets the bits of its bank), 1 the column grant (its
  // retirement; a granted write also ends the forwarding mode of the reads that forward from it,
  // which are of its bank), 2 and 3 the insertion stage of each pool (the entry's first hit bit;
  // a dropped write-back retires there), 4 the forwarding transfer (its read retires).
  always_comb begin
    slot_valid[0] = |act_here_i;
    slot_bank[0]  = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      if (act_here_i[b]) begin
        slot_bank[0] = slot_bank[0] | BANK_W'(b);
      end
    end
    slot_valid[1] = col_col;
    slot_bank[1]  = col_rd_i.bank;
    slot_valid[2] = |rd_new_i;
    slot_valid[3] = |wr_new_i;
    slot_valid[4] = |rd_fwd_fire_i;
    // The transferred read is the one on fwd_o: its bank comes from the registered select.
    slot_bank[2]  = late_bank[0];
    slot_bank[3]  = late_bank[2];
    slot_bank[4]  = late_bank[1];
  end

  elb_txn_hit_cnt #(
      .RN(RN),
      .WN(WN),
      .NB(NB)
  ) u_hit_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_hitv_next_i(rd_hitv_next_i),
      .wr_hitv_next_i(wr_hitv_next_i),
      .rd_hitv_base_i(rd_hitv_base_i),
      .wr_hitv_base_i(wr_hitv_base_i),
      .late_hit_i    (late_hit),
      .late_bank_i   (late_bank),
      .rd_bank_i     (rd_bank_i),
      .wr_bank_i     (wr_bank_i),
      .slot_valid_i  (slot_valid),
      .slot_bank_i   (slot_bank),
      .close_i       (row_evt_i & ~act_here_i),
      .hits_o        (hits)
  );

  // ------------------------------------------------------------------------------------------
  // Candidate registers per bank
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_bank
    elb_txn_cand_bank #(
        .CFG   (CFG),
        .cand_t(cand_t),
        .KEY_W (KEY_W)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .fp_rd_i          (fp_rd[b]),
        .fp_wr_i          (fp_wr[b]),
        .fp_rd_idx_i      (rd_idx_i),
        .fp_wr_idx_i      (wr_idx_i),
        .fp_hit_i         (fp_hit[b]),
        .fp_rd_hp_i       (rd_hp),
        .fp_key_i         (now_key_i),
        .row_evt_i        (row_evt_i[b]),
        .choose_rd_i      (choose_rd_q[b]),
        .choose_wr_i      (choose_wr_q[b]),
        .rd_member_i      (rd_member_i[b]),
        .rd_load_i        (rd_load),
        .rd_load_next_i   (rd_load_next),
        .rd_key_i         (rd_key_i),
        .rd_hit_next_i    (rd_hit_next_i),
        .rd_same_i        (rd_same_i),
        .rd_hp_i          (rd_hp_i),
        .rd_top_i         (rd_top_i),
        .rd_prio_i        (rd_prio_i),
        .wr_member_i      (wr_member_i[b]),
        .wr_load_i        (wr_load),
        .wr_load_next_i   (wr_load_next),
        .wr_key_i         (wr_key_i),
        .wr_hit_next_i    (wr_hit_next_i),
        .wr_same_i        (wr_same_i),
        .wr_prio_i        (wr_prio_i),
        .hits_i           (hits[b]),
        .gnt_here_i       (gnt_here[b]),
        .gnt_write_i      (col_rd_i.write),
        .gnt_entry_i      (col_rd_i.entry),
        .gnt_same_i       (gnt_same_i),
        .gnt_hit_i        (gnt_hit_i),
        .grp_en_i         (grp_en_i),
        .cap_one_i        (cap_one_i),
        .mode_run_i       (mode_run_i[b]),
        .mode_cap_i       (mode_cap_i[b]),
        .at_cap1_i        (at_cap1_i[b]),
        .rd_other_i       (rd_other_i[b]),
        .wr_other_i       (wr_other_i[b]),
        .cand_valid_o     (cand_valid_o[b]),
        .cand_o           (cand_o[b]),
        .cand_next_valid_o(cand_next_valid_o[b]),
        .cand_next_o      (cand_next_o[b]),
        .bank_hit_o       (bank_hit_o[b]),
        .hits_ge1_o       (hits_ge1_o[b]),
        .hits_ge2_o       (hits_ge2_o[b])
    );
  end

  // Request fields the candidate does not carry (id, qos, buffer index, full, column); the
  // grant's victim-refresh bit (column grants never carry it).
  logic unused;
  assign unused = ^{rd_req_i, wr_req_i, col_rd_i.vic};

`ifndef SYNTHESIS
  a_fp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fp_rd
  ) && $onehot0(
      fp_wr
  ) && ((fp_rd & fp_wr) == '0))
  else $error("elb_txn_cand: fast path loads more than one bank per pool or both pools");

  a_act_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(act_here_i))
  else $error("elb_txn_cand: an ACT of more than one bank");

  a_fp_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ((fp_rd | fp_wr) & occ) == '0)
  else $error("elb_txn_cand: fast path into a bank that holds an entry");

  for (genvar b = 0; b < NB; b++) begin : g_load_chk
    a_load_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        rd_load & rd_member_i[b]
    ) && $onehot0(
        wr_load & wr_member_i[b]
    ) && ((rd_load & rd_load_next) == '0) && ((wr_load & wr_load_next) == '0))
    else $error("elb_txn_cand: load choice of bank %0d is not one-hot", b);
  end
`endif

endmodule : elb_txn_cand
