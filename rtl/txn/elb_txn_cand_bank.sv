// elb_txn_cand_bank: the candidate register and the next-candidate register of one bank of the
// transaction scheduler.
//
// Function: at the end of every cycle the candidate register loads, in priority order, (1) the
//   request inserted into the bank when it held no entry (empty-bank fast path, with its own
//   bits), (2) its own value in the two cycles after a fast-path load (cleared by an open-row
//   event of the bank or a grant of the entry), (3) the entry the load stage chose for the bank
//   (one-hot per pool) from the pool of the bank's read/write choice. The next-candidate register
//   loads the entry that follows it in the pick order (invalid for (1) and (2)). Each field is
//   taken once per register by a one-hot AND-OR over the bank's entries of both pools
//   (elb_txn_cand_take): index, age key, hp and top (candidate only; the next candidate shows
//   the candidate's), row hit after this cycle's events, same source, prio; more_hits from the
//   registered count of the bank's queued row hits (elb_txn_hit_cnt); the grouping-cap hide clears
//   the valid bit. The outputs are the registers.
// Latency: loads at the end of the cycle; cand_* and cand_next_* are flop outputs.
// Handshakes: none; the candidates are level information.
// Timing: col_rd_i (register) -> choice and mask (caller) -> select gate -> 96-input AND-OR per
//   field -> hide -> register.
module elb_txn_cand_bank #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type cand_t = logic,
    parameter int unsigned KEY_W = 8,
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned TS_W = CFG.ts_w
) (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Fast-path load of this bank: pool, index and bits of the inserted request
    input  logic                           fp_rd_i,
    input  logic                           fp_wr_i,
    input  logic  [  RD_IW-1:0]            fp_rd_idx_i,
    input  logic  [  WR_IW-1:0]            fp_wr_idx_i,
    input  logic                           fp_hit_i,
    input  logic                           fp_rd_hp_i,
    input  logic  [  KEY_W-1:0]            fp_key_i,
    // Open-row event of the bank in this cycle (hides a held fast-path candidate)
    input  logic                           row_evt_i,
    // Read/write choice of the bank, aligned with the load choice
    input  logic                           choose_rd_i,
    input  logic                           choose_wr_i,
    // Read pool: bank one-hot column, load choices (one-hot in the bank), per-entry fields
    input  logic  [     RN-1:0]            rd_member_i,
    input  logic  [     RN-1:0]            rd_load_i,
    input  logic  [     RN-1:0]            rd_load_next_i,
    input  logic  [     RN-1:0][KEY_W-1:0] rd_key_i,
    input  logic  [     RN-1:0]            rd_hit_next_i,
    input  logic  [     RN-1:0]            rd_same_i,
    input  logic  [     RN-1:0]            rd_hp_i,
    input  logic  [     RN-1:0]            rd_top_i,
    input  logic  [     RN-1:0]            rd_prio_i,
    // Write pool: the same (a write's hp is its prio)
    input  logic  [     WN-1:0]            wr_member_i,
    input  logic  [     WN-1:0]            wr_load_i,
    input  logic  [     WN-1:0]            wr_load_next_i,
    input  logic  [     WN-1:0][KEY_W-1:0] wr_key_i,
    input  logic  [     WN-1:0]            wr_hit_next_i,
    input  logic  [     WN-1:0]            wr_same_i,
    input  logic  [     WN-1:0]            wr_prio_i,
    // Queued row hits of the bank at the start of the cycle, saturated at 3 (register)
    input  logic  [        1:0]            hits_i,
    // Column grant of this bank in this cycle: its pool and entry, the granted entry's
    // same-source and row-hit bits
    input  logic                           gnt_here_i,
    input  logic                           gnt_write_i,
    input  logic  [ENTRY_W-1:0]            gnt_entry_i,
    input  logic                           gnt_same_i,
    input  logic                           gnt_hit_i,
    // Grouping state of the bank; another source eligible in each pool of the bank
    input  logic                           grp_en_i,
    input  logic                           cap_one_i,
    input  logic                           mode_run_i,
    input  logic                           mode_cap_i,
    input  logic                           at_cap1_i,
    input  logic                           rd_other_i,
    input  logic                           wr_other_i,
    // To the bank machine (registers): candidate and next candidate
    output logic                           cand_valid_o,
    output cand_t                          cand_o,
    output logic                           cand_next_valid_o,
    output cand_t                          cand_next_o,
    output logic                           bank_hit_o,
    // Queued row hits: at least one, at least two (for the pool read ports)
    output logic                           hits_ge1_o,
    output logic                           hits_ge2_o
);

  localparam int unsigned AGE_LSB = TS_W - KEY_W;
  localparam int unsigned HOLD = 2;  // cycles a fast-path load is kept: the pick's latency

  if ((KEY_W < 1) || (KEY_W > TS_W)) begin : g_chk_key
    $error("elb_txn_cand_bank: KEY_W must be within 1..ts_w");
  end

  // Fields of one loaded entry.
  typedef struct packed {
    logic valid;
    logic [ENTRY_W-1:0] idx;
    logic [KEY_W-1:0] key;
    logic prio;
    logic hp;
    logic top;
    logic same;
    logic hit;
  } fld_t;

  // ------------------------------------------------------------------------------------------
  // Field extraction of the two loaded entries from the pool of the bank's read/write choice
  // ------------------------------------------------------------------------------------------
  fld_t pc;
  fld_t pn;
  logic [RN-1:0] rd_sel_c;
  logic [RN-1:0] rd_sel_n;
  logic [WN-1:0] wr_sel_c;
  logic [WN-1:0] wr_sel_n;
  logic [KEY_W-1:0] unused_pn_key;

  assign rd_sel_c = rd_load_i & rd_member_i & {RN{choose_rd_i}};
  assign rd_sel_n = rd_load_next_i & rd_member_i & {RN{choose_rd_i}};
  assign wr_sel_c = wr_load_i & wr_member_i & {WN{choose_wr_i}};
  assign wr_sel_n = wr_load_next_i & wr_member_i & {WN{choose_wr_i}};

  elb_txn_cand_take #(
      .RN      (RN),
      .WN      (WN),
      .KEY_W   (KEY_W),
      .ENTRY_W (ENTRY_W),
      .WITH_KEY(1'b1)
  ) u_take_c (
      .rd_sel_i (rd_sel_c),
      .wr_sel_i (wr_sel_c),
      .rd_key_i (rd_key_i),
      .rd_hit_i (rd_hit_next_i),
      .rd_same_i(rd_same_i),
      .rd_hp_i  (rd_hp_i),
      .rd_top_i (rd_top_i),
      .rd_prio_i(rd_prio_i),
      .wr_key_i (wr_key_i),
      .wr_hit_i (wr_hit_next_i),
      .wr_same_i(wr_same_i),
      .wr_prio_i(wr_prio_i),
      .valid_o  (pc.valid),
      .idx_o    (pc.idx),
      .key_o    (pc.key),
      .prio_o   (pc.prio),
      .hp_o     (pc.hp),
      .top_o    (pc.top),
      .same_o   (pc.same),
      .hit_o    (pc.hit)
  );

  // The next candidate carries the candidate's age key and hp: neither is extracted for it.
  elb_txn_cand_take #(
      .RN      (RN),
      .WN      (WN),
      .KEY_W   (KEY_W),
      .ENTRY_W (ENTRY_W),
      .WITH_KEY(1'b0)
  ) u_take_n (
      .rd_sel_i (rd_sel_n),
      .wr_sel_i (wr_sel_n),
      .rd_key_i (rd_key_i),
      .rd_hit_i (rd_hit_next_i),
      .rd_same_i(rd_same_i),
      .rd_hp_i  (rd_hp_i),
      .rd_top_i (rd_top_i),
      .rd_prio_i(rd_prio_i),
      .wr_key_i (wr_key_i),
      .wr_hit_i (wr_hit_next_i),
      .wr_same_i(wr_same_i),
      .wr_prio_i(wr_prio_i),
      .valid_o  (pn.valid),
      .idx_o    (pn.idx),
      .key_o    (unused_pn_key),
      .prio_o   (pn.prio),
      .hp_o     (pn.hp),
      .top_o    (pn.top),
      .same_o   (pn.same),
      .hit_o    (pn.hit)
  );

  // The next candidate shows the candidate's key (cand_next_o.ts), hp and top.
  logic unused_n;
  assign pn.key = unused_pn_key;
  assign unused_n = ^{pn.key, pn.hp, pn.top};

  assign bank_hit_o = (hits_i != '0);
  assign hits_ge1_o = (hits_i != '0);
  assign hits_ge2_o = (hits_i >= 2'd2);

  // ------------------------------------------------------------------------------------------
  // Pick load: more_hits, grouping-cap hide
  // ------------------------------------------------------------------------------------------
  logic pk_valid;
  logic pn_valid;
  logic pc_more;
  logic pn_more;
  logic pc_hide;
  logic pn_hide;
  logic other;

  always_comb begin
    logic [1:0] need_c;
    logic [1:0] need_n;
    logic ret_hit;
    pk_valid = pc.valid;
    pn_valid = pk_valid && pn.valid;
    other = choose_wr_i ? wr_other_i : rd_other_i;
    // Hits of the bank beyond the loaded entry and the entry the grant of this cycle retires;
    // for the next candidate also beyond the candidate, which is granted before it.
    ret_hit = gnt_here_i && gnt_hit_i;
    need_c = 2'(pc.hit) + 2'(ret_hit);
    need_n = 2'(pc.hit) + 2'(pn.hit) + 2'(ret_hit);
    pc_more = (hits_i > need_c);
    pn_more = (hits_i > need_n);
    // Grouping cap, candidate: an entry of the run's source, once the run has reached the cap,
    // while another source of its pool is eligible. A grant of this cycle is not in the grouping
    // state yet: one that continues the run counts one more; one of another source restarts the
    // run at 1 (capped when the cap is 1), and as that source is not compared every entry not of
    // the old source is hidden for this load.
    if (!gnt_here_i) begin
      pc_hide = grp_en_i && !pc.prio && pc.same && other && mode_cap_i;
    end else if (gnt_same_i) begin
      pc_hide = grp_en_i && !pc.prio && pc.same && other && (mode_cap_i || at_cap1_i);
    end else begin
      pc_hide = cap_one_i && !pc.prio && !pc.same;
    end
    // Next candidate: taken in the cycle the candidate's grant is seen, before the grouping state
    // has it. The candidate continues the run (same source) or starts one at 1; an entry of the
    // run's source after that grant is hidden as above; when the candidate is of another source
    // and the cap is 1, every entry not of the old source is hidden.
    if (pc.same) begin
      pn_hide = grp_en_i && !pn.prio && pn.same && other && (mode_cap_i || at_cap1_i);
    end else begin
      pn_hide = cap_one_i && !pn.prio && !pn.same;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Candidate and next-candidate registers
  // ------------------------------------------------------------------------------------------
  logic c_valid_q;
  logic c_write_q;
  logic n_valid_q;
  logic [1:0] hold_q;
  logic [ENTRY_W-1:0] c_idx_q;
  logic [KEY_W-1:0] c_key_q;
  logic c_hit_q;
  logic c_hp_q;
  logic c_top_q;
  logic c_more_q;
  logic c_grp_q;
  logic [ENTRY_W-1:0] n_idx_q;
  logic n_hit_q;
  logic n_more_q;
  logic n_grp_q;
  logic c_valid_d;
  logic c_write_d;
  logic n_valid_d;
  logic [1:0] hold_d;
  logic c_load;
  logic [ENTRY_W-1:0] c_idx_d;
  logic [KEY_W-1:0] c_key_d;
  logic c_hit_d;
  logic c_hp_d;
  logic c_top_d;
  logic c_more_d;
  logic c_grp_d;

  always_comb begin
    c_load = 1'b1;
    hold_d = '0;
    c_valid_d = pk_valid && !pc_hide;
    n_valid_d = pn_valid && !pn_hide && !pc_hide;
    c_write_d = choose_wr_i;
    c_idx_d = pc.idx;
    c_key_d = pc.key;
    c_hit_d = pc.hit;
    c_hp_d = pc.hp;
    c_top_d = pc.top;
    c_more_d = pc_more;
    c_grp_d = pc.hit && pc.same && mode_run_i;
    if (fp_rd_i || fp_wr_i) begin
      hold_d = 2'(HOLD);
      c_valid_d = 1'b1;
      n_valid_d = 1'b0;
      c_write_d = !fp_rd_i;
      c_idx_d = fp_rd_i ? ENTRY_W'(fp_rd_idx_i) : ENTRY_W'(fp_wr_idx_i);
      c_key_d = fp_key_i;
      c_hit_d = fp_hit_i;
      c_hp_d = fp_rd_i && fp_rd_hp_i;
      c_top_d = fp_rd_i && fp_rd_hp_i;
      c_more_d = 1'b0;
      c_grp_d = 1'b0;
    end else if (hold_q != '0) begin
      // The pick does not see the fast-path entry yet; an open-row event of the bank may change
      // its row hit, so it is hidden until the pick loads it; a grant of it retires it.
      c_load = 1'b0;
      hold_d = hold_q - 2'd1;
      n_valid_d = 1'b0;
      c_valid_d = c_valid_q && !row_evt_i
          && !(gnt_here_i && (gnt_write_i == c_write_q) && (gnt_entry_i == c_idx_q));
      c_write_d = c_write_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_write_q <= 1'b0;
      n_valid_q <= 1'b0;
      hold_q <= '0;
    end else begin
      c_valid_q <= c_valid_d;
      c_write_q <= c_write_d;
      n_valid_q <= n_valid_d;
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk) begin
    if (c_load) begin
      c_idx_q  <= c_idx_d;
      c_key_q  <= c_key_d;
      c_hit_q  <= c_hit_d;
      c_hp_q   <= c_hp_d;
      c_top_q  <= c_top_d;
      c_more_q <= c_more_d;
      c_grp_q  <= c_grp_d;
    end
  end

  // The next candidate's fields: loaded with every pick load (its valid bit says when it counts).
  always_ff @(posedge clk) begin
    n_idx_q  <= pn.idx;
    n_hit_q  <= pn.hit;
    n_more_q <= pn_more;
    n_grp_q  <= pn.hit && pn.same && pc.same && mode_run_i && !at_cap1_i;
  end

  always_comb begin
    cand_o = '0;
    cand_o.write = c_write_q;
    cand_o.hp = c_hp_q;
    cand_o.top = c_top_q;
    cand_o.row_hit = c_hit_q;
    cand_o.more_hits = c_more_q;
    cand_o.grp = c_grp_q;
    cand_o.ts = {c_key_q, AGE_LSB'(0)};
    cand_o.entry = c_idx_q;
    cand_next_o = '0;
    cand_next_o.write = c_write_q;
    cand_next_o.hp = c_hp_q;
    cand_next_o.top = c_top_q;
    cand_next_o.row_hit = n_hit_q;
    cand_next_o.more_hits = n_more_q;
    cand_next_o.grp = n_grp_q;
    cand_next_o.ts = {c_key_q, AGE_LSB'(0)};
    cand_next_o.entry = n_idx_q;
  end

  assign cand_valid_o = c_valid_q;
  assign cand_next_valid_o = n_valid_q;

`ifndef SYNTHESIS
  a_choice :
  assert property (@(posedge clk) disable iff (!rst_n) !(choose_rd_i && choose_wr_i))
  else $error("elb_txn_cand_bank: the bank chooses both pools");

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rd_load_i & rd_member_i
  ) && $onehot0(
      rd_load_next_i & rd_member_i
  ) && $onehot0(
      wr_load_i & wr_member_i
  ) && $onehot0(
      wr_load_next_i & wr_member_i
  ))
  else $error("elb_txn_cand_bank: more than one entry of a pool chosen for the bank");

  a_fp_one_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !(fp_rd_i && fp_wr_i))
  else $error("elb_txn_cand_bank: fast path of a read and a write at once");

  a_cand_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_valid_q |-> (c_write_q ? wr_member_i[WR_IW'(c_idx_q)] : rd_member_i[RD_IW'(c_idx_q)]))
  else $error("elb_txn_cand_bank: the candidate names an entry of another bank");

  a_next_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    n_valid_q |-> (c_write_q ? wr_member_i[WR_IW'(n_idx_q)] : rd_member_i[RD_IW'(n_idx_q)]))
  else $error("elb_txn_cand_bank: the next candidate names an entry of another bank");

  a_next_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) n_valid_q |-> (n_idx_q != c_idx_q))
  else $error("elb_txn_cand_bank: candidate and next candidate name one entry");
`endif

endmodule : elb_txn_cand_bank
