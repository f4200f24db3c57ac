// elb_txn_cand_bank: candidate registers of one bank of the transaction scheduler.
//
// Function: a current candidate C1 and a next candidate C2 (entry indices, valid bits, one pool
//   bit). Each cycle they load, in priority order, (1) the request inserted in this cycle into
//   the bank when it holds no entry (empty-bank fast path, read before write), (2) the same C1
//   in the cycle after a fast-path load, (3) the stage-2 winners W1, W2 of the pool chosen for
//   the bank, corrected for the entry col_rd_i retires in this cycle. The bank shows C2 in the
//   cycle col_rd_i retires C1 (the next entry moves up), else C1; the candidate bits (hp, row
//   hit, grouping, time stamp) are read by the shown index, more_hits from the registered count
//   of the bank's queued row hits. A shown entry of a capped grouping source is hidden while
//   another source waits. Also the grouping look-ahead of the picks: C1 and the bank's mode
//   after a grant of C1.
// Latency: stage-2 winners of t -> C1, C2 in t + 1; a fast-path load in k shows in k + 1; the
//   shown select and the bit reads are combinational from registers and col_rd_i.
// Handshakes: none; the candidate is level information.
// Timing: col_rd_i (register) -> index compare -> 2:1 index select -> N:1 bit reads.
module elb_txn_cand_bank #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RD_IW = elb_pkg::idx_w(CFG.rd_pool),
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned TS_W = CFG.ts_w
) (
    // Clock and reset
    input  logic                          clk,
    input  logic                          rst_n,
    // Fast-path loads of this bank and the inserted entries' indices
    input  logic                          fp_rd_i,
    input  logic                          fp_wr_i,
    input  logic  [  RD_IW-1:0]           rd_idx_i,
    input  logic  [  WR_IW-1:0]           wr_idx_i,
    // Read/write choice of the bank and the stage-2 winners of both pools
    input  logic                          choose_rd_i,
    input  logic                          choose_wr_i,
    input  logic                          rd_w1_valid_i,
    input  logic  [  RD_IW-1:0]           rd_w1_idx_i,
    input  logic                          rd_w2_valid_i,
    input  logic  [  RD_IW-1:0]           rd_w2_idx_i,
    input  logic                          wr_w1_valid_i,
    input  logic  [  WR_IW-1:0]           wr_w1_idx_i,
    input  logic                          wr_w2_valid_i,
    input  logic  [  WR_IW-1:0]           wr_w2_idx_i,
    // Column grant: a column command (any bank), one of this bank, and the granted entry's
    // same-source and row-hit bits and whether another source of its pool waits in its bank
    input  logic                          col_col_i,
    input  gnt_t                          col_rd_i,
    input  logic                          gnt_here_i,
    input  logic                          gnt_same_i,
    input  logic                          gnt_hit_i,
    input  logic                          gnt_other_i,
    // Bits a candidate shows, per entry of each pool
    input  logic  [     RN-1:0]           rd_hp_i,
    input  logic  [     RN-1:0]           rd_prio_i,
    input  logic  [     RN-1:0]           rd_hit_now_i,
    input  logic  [     RN-1:0]           rd_same_now_i,
    input  logic  [     RN-1:0]           rd_gnt_src_i,
    input  logic  [     RN-1:0][TS_W-1:0] rd_ts_i,
    input  logic  [     WN-1:0]           wr_hp_i,
    input  logic  [     WN-1:0]           wr_hit_now_i,
    input  logic  [     WN-1:0]           wr_same_now_i,
    input  logic  [     WN-1:0]           wr_gnt_src_i,
    input  logic  [     WN-1:0][TS_W-1:0] wr_ts_i,
    // Row hits of the bank's entries in the next cycle, per pool
    input  logic  [     RN-1:0]           rd_hitv_next_i,
    input  logic  [     WN-1:0]           wr_hitv_next_i,
    // Grouping state of the bank
    input  logic                          grp_en_i,
    input  logic                          cap_one_i,
    input  logic                          mode_run_i,
    input  logic                          mode_cap_i,
    input  logic                          at_cap1_i,
    input  logic                          last_write_i,
    input  logic                          rd_other_i,
    input  logic                          wr_other_i,
    // To the bank machine
    output logic                          cand_valid_o,
    output cand_t                         cand_o,
    output logic                          bank_hit_o,
    // Queued row hits: at least one, at least two (for the pool read ports)
    output logic                          hits_ge1_o,
    output logic                          hits_ge2_o,
    // C1 (valid, pool, index) and the bank's mode after a grant of C1 (look-ahead)
    output logic                          c1_valid_o,
    output logic                          c1_write_o,
    output logic  [ENTRY_W-1:0]           c1_idx_o,
    output logic                          next_run_o,
    output logic                          next_cap_o
);

  localparam int unsigned NE = RN + WN;

  // Number of set bits, saturated at 3, by a balanced tree of 2-bit saturating adders.
  function automatic logic [1:0] count_sat3(input logic [NE-1:0] v);
    logic [NE-1:0][1:0] c;
    for (int unsigned i = 0; i < NE; i++) begin
      c[i] = {1'b0, v[i]};
    end
    for (int unsigned w = 1; w < NE; w = w * 2) begin
      for (int unsigned i = 0; i + w < NE; i = i + 2 * w) begin
        c[i] = ((3'(c[i]) + 3'(c[i+w])) > 3'd3) ? 2'd3 : 2'(c[i] + c[i+w]);
      end
    end
    return c[0];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Candidate registers C1, C2
  // ------------------------------------------------------------------------------------------
  logic c1_valid_q;
  logic c2_valid_q;
  logic cw_q;
  logic fp_hold_q;
  logic [ENTRY_W-1:0] c1_idx_q;
  logic [ENTRY_W-1:0] c2_idx_q;
  logic c1_valid_next;
  logic c2_valid_next;
  logic cw_next;
  logic [ENTRY_W-1:0] c1_idx_next;
  logic [ENTRY_W-1:0] c2_idx_next;
  logic c1_ret;

  // col_rd_i retires the entry C1 shows: the bank shows C2 in this cycle.
  assign c1_ret = col_col_i && c1_valid_q && (col_rd_i.write == cw_q)
      && (ENTRY_W'(col_rd_i.entry) == c1_idx_q);

  always_comb begin
    logic pw;
    logic w1_v;
    logic w2_v;
    logic [ENTRY_W-1:0] w1_i;
    logic [ENTRY_W-1:0] w2_i;
    logic ret_here;
    pw = choose_wr_i;
    w1_v = choose_wr_i ? wr_w1_valid_i : (choose_rd_i && rd_w1_valid_i);
    w2_v = choose_wr_i ? wr_w2_valid_i : (choose_rd_i && rd_w2_valid_i);
    w1_i = choose_wr_i ? ENTRY_W'(wr_w1_idx_i) : ENTRY_W'(rd_w1_idx_i);
    w2_i = choose_wr_i ? ENTRY_W'(wr_w2_idx_i) : ENTRY_W'(rd_w2_idx_i);
    ret_here = col_col_i && (col_rd_i.write == pw);
    if (fp_rd_i) begin
      c1_valid_next = 1'b1;
      c2_valid_next = 1'b0;
      cw_next = 1'b0;
      c1_idx_next = ENTRY_W'(rd_idx_i);
      c2_idx_next = c2_idx_q;
    end else if (fp_wr_i) begin
      c1_valid_next = 1'b1;
      c2_valid_next = 1'b0;
      cw_next = 1'b1;
      c1_idx_next = ENTRY_W'(wr_idx_i);
      c2_idx_next = c2_idx_q;
    end else if (fp_hold_q) begin
      // Stage 2 does not see the fast-path entry yet.
      c1_valid_next = c1_valid_q && !c1_ret;
      c2_valid_next = 1'b0;
      cw_next = cw_q;
      c1_idx_next = c1_idx_q;
      c2_idx_next = c2_idx_q;
    end else if (w1_v && ret_here && (ENTRY_W'(col_rd_i.entry) == w1_i)) begin
      // Stage 2 has not seen this cycle's retirement of W1: W2 moves up.
      c1_valid_next = w2_v;
      c2_valid_next = 1'b0;
      cw_next = pw;
      c1_idx_next = w2_i;
      c2_idx_next = c2_idx_q;
    end else begin
      c1_valid_next = w1_v;
      c2_valid_next = w2_v && !(ret_here && (ENTRY_W'(col_rd_i.entry) == w2_i));
      cw_next = pw;
      c1_idx_next = w1_i;
      c2_idx_next = w2_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      cw_q <= 1'b0;
      fp_hold_q <= 1'b0;
    end else begin
      c1_valid_q <= c1_valid_next;
      c2_valid_q <= c2_valid_next;
      cw_q <= cw_next;
      fp_hold_q <= fp_rd_i || fp_wr_i;
    end
  end

  always_ff @(posedge clk) begin
    c1_idx_q <= c1_idx_next;
    c2_idx_q <= c2_idx_next;
  end

  // ------------------------------------------------------------------------------------------
  // Queued row hits of the bank, registered from the next entry state (saturated at 3)
  // ------------------------------------------------------------------------------------------
  logic [1:0] hits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_q <= '0;
    end else begin
      hits_q <= count_sat3({wr_hitv_next_i, rd_hitv_next_i});
    end
  end

  assign bank_hit_o = (hits_q != '0);
  assign hits_ge1_o = (hits_q != '0);
  assign hits_ge2_o = (hits_q >= 2'd2);

  // ------------------------------------------------------------------------------------------
  // Shown candidate and its bits
  // ------------------------------------------------------------------------------------------
  always_comb begin
    logic [ENTRY_W-1:0] idx;
    logic v;
    logic hp;
    logic prio;
    logic hit;
    logic same;
    logic [TS_W-1:0] ts;
    logic ret_hit;
    logic [1:0] need;
    logic other;
    logic gsrc;
    logic hide;
    idx = c1_ret ? c2_idx_q : c1_idx_q;
    v   = c1_ret ? c2_valid_q : c1_valid_q;
    if (cw_q) begin
      hp   = wr_hp_i[WR_IW'(idx)];
      prio = hp;
      hit  = wr_hit_now_i[WR_IW'(idx)];
      same = wr_same_now_i[WR_IW'(idx)];
      gsrc = wr_gnt_src_i[WR_IW'(idx)];
      ts   = wr_ts_i[WR_IW'(idx)];
    end else begin
      hp   = rd_hp_i[RD_IW'(idx)];
      prio = rd_prio_i[RD_IW'(idx)];
      hit  = rd_hit_now_i[RD_IW'(idx)];
      same = rd_same_now_i[RD_IW'(idx)];
      gsrc = rd_gnt_src_i[RD_IW'(idx)];
      ts   = rd_ts_i[RD_IW'(idx)];
    end
    // more_hits: hits of the bank beyond the shown entry and the entry retired now.
    ret_hit = gnt_here_i && gnt_hit_i;
    need = 2'(hit) + 2'(ret_hit);
    // Grouping cap: hide an entry of the bank's run source once the run has reached the cap
    // while another source of that pool is eligible. In a grant cycle the run source is the
    // granted one: the last-served source when the grant continues its run (then the cap is
    // reached with this grant from one below it), else the granted source with a run of 1
    // (the cap is reached when it is 1; gsrc: the entry has the granted source).
    other = last_write_i ? wr_other_i : rd_other_i;
    if (!gnt_here_i) begin
      hide = grp_en_i && !prio && same && other && mode_cap_i;
    end else if (gnt_same_i) begin
      hide = grp_en_i && !prio && same && other && (mode_cap_i || at_cap1_i);
    end else begin
      hide = grp_en_i && !prio && gsrc && gnt_other_i && cap_one_i;
    end
    cand_valid_o = v && !hide;
    cand_o = '0;
    cand_o.write = cw_q;
    cand_o.hp = hp;
    cand_o.row_hit = hit;
    cand_o.more_hits = (hits_q > need);
    cand_o.grp = hit && same && mode_run_i;
    cand_o.ts = ts;
    cand_o.entry = idx;
  end

  // ------------------------------------------------------------------------------------------
  // Grouping look-ahead: C1 is the entry granted next; the mode its grant leaves the bank in
  // ------------------------------------------------------------------------------------------
  logic c1_same;

  assign c1_same = cw_q ? wr_same_now_i[WR_IW'(c1_idx_q)] : rd_same_now_i[RD_IW'(c1_idx_q)];
  // After the grant the run is one longer (same source) or restarts at 1.
  assign next_cap_o = grp_en_i && c1_valid_q && (c1_same ? (mode_cap_i || at_cap1_i) : cap_one_i);
  assign next_run_o = grp_en_i && c1_valid_q && !next_cap_o;
  assign c1_valid_o = c1_valid_q;
  assign c1_write_o = cw_q;
  assign c1_idx_o = c1_idx_q;

  // Grant fields this bank does not read (valid and command are decoded by the caller).
  logic unused;
  assign unused = ^{col_rd_i};

`ifndef SYNTHESIS
  a_c1_c2_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (c1_valid_q && c2_valid_q) |-> (c1_idx_q != c2_idx_q))
  else $error("elb_txn_cand_bank: one entry is current and next candidate");

  a_c2_needs_c1 :
  assert property (@(posedge clk) disable iff (!rst_n) c2_valid_q |-> c1_valid_q)
  else $error("elb_txn_cand_bank: a next candidate without a current one");

  a_choice :
  assert property (@(posedge clk) disable iff (!rst_n) !(choose_rd_i && choose_wr_i))
  else $error("elb_txn_cand_bank: the bank chooses both pools");
`endif

endmodule : elb_txn_cand_bank
