// tb_txn_sched_bank_model: bank machines and command scheduler of the transaction scheduler unit
// test, in index form. Each bank acts on its candidate (entry index and bits): ACT when closed,
// PRE when open and the candidate's row-hit bit is 0, a column command (RD/RDA, WR/WRA) when it
// is 1, with rcd / rp waits; in the cycle its RD or WR grant shows, where the candidate may
// still name the granted entry, a bank takes the next candidate instead (when valid and not the
// granted entry) and may then decide only a column command (doc/units/bank.rst, "Candidate
// rule"), so one bank decides a column every second cycle at most; random stalls and idle
// precharges. Per cycle one row and one column command are decided
// (random bank order); as the bank machine's request register and the command scheduler's
// stage 2 do, a decision on the candidate of cycle q shows two cycles later, in q + 2, on the
// grant registers row_gnt_o / col_gnt_o (the transaction scheduler's row_rd_i / col_rd_i); one
// cycle after that the issue registers row_issue_o / col_issue_o carry them with the pool-read
// payload (row_rd_i / col_rd_i of the design: the ACT row, the column request). The model learns
// the row of its ACT from that pool read. After an ACT it waits until the candidate register
// has loaded the row-hit bit after the ACT's issue before it trusts it. Rare rank maintenance in
// the row slot, through the same registers: PREA, REF (closed rank) and a maintenance ACT. A
// column hold (knobs_i.col_hold) stops read columns and write columns beyond a budget.
`include "elb_typedefs.svh"

module tb_txn_sched_bank_model #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    parameter type sched_req_t = logic,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned ROW_W = CFG.row_w
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  tb_txn_sched_pkg::knobs_t          knobs_i,
    input  logic                              en_i,
    input  logic                     [NB-1:0] cand_valid_i,
    input  cand_t                    [NB-1:0] cand_i,
    input  logic                     [NB-1:0] cand_next_valid_i,
    input  cand_t                    [NB-1:0] cand_next_i,
    output gnt_t                              row_gnt_o,
    output gnt_t                              col_gnt_o,
    input  sched_req_t                        row_rd_i,
    input  sched_req_t                        col_rd_i,
    output row_issue_t                        row_issue_o,
    output col_issue_t                        col_issue_o
);
  import elb_pkg::*;
  import tb_txn_sched_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned BPR = elb_pkg::banks_per_rank(CFG);
  localparam int unsigned BPG = CFG.banks_per_bg;

  typedef enum int {
    W_NONE,
    W_ACT,
    W_PRE,
    W_COL
  } want_e;

  int cyc;
  bit open_q[NB];
  int act_ok[NB];
  int col_ok[NB];
  int pre_ok[NB];
  int wr_cols;
  row_issue_t maint_q;  // maintenance command in the grant-register stage
  row_issue_t maint_d;  // ... in the request-register stage
  gnt_t row_d;  // decisions in the request-register stage (shown on the grants next cycle)
  gnt_t col_d;

  function automatic row_issue_t row_cmd(input elb_cmd_e c, input int unsigned b, input int row,
                                         input bit maint);
    row_issue_t r;
    r = '0;
    r.valid = 1'b1;
    r.cmd = c;
    r.maint = maint;
    r.cs = '0;
    r.cs[b/BPR] = 1'b1;
    r.bank = ELB_BANK_W'(b);
    r.bg = ELB_BG_W'((b / BPG) % CFG.num_bg);
    r.ba = ELB_BA_W'(b % BPG);
    r.a = '0;
    if (c == ELB_CMD_ACT) r.a[ROW_W-1:0] = ROW_W'(row);
    if (c == ELB_CMD_PREA) r.a[10] = 1'b1;
    return r;
  endfunction

  function automatic gnt_t gnt(input elb_cmd_e c, input int unsigned b, input cand_t k);
    gnt_t g;
    g.valid = 1'b1;
    g.cmd   = c;
    g.write = k.write;
    g.bank  = ELB_BANK_W'(b);
    g.entry = k.entry;
    return g;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc = 0;
      wr_cols = 0;
      for (int b = 0; b < NB; b++) begin
        open_q[b] = 1'b0;
        act_ok[b] = 0;
        col_ok[b] = 0;
        pre_ok[b] = 0;
      end
      maint_q <= '0;
      maint_d <= '0;
      row_d <= '0;
      col_d <= '0;
      row_gnt_o <= '0;
      col_gnt_o <= '0;
      row_issue_o <= '0;
      col_issue_o <= '0;
    end else begin
      want_e want[NB];
      cand_t sel[NB];
      int row_b;
      int col_b;
      int b0;
      gnt_t rg;
      gnt_t cg;
      row_issue_t mi;
      row_issue_t ri;
      col_issue_t ci;
      // Issue registers of the next cycle from the grants shown now and their pool reads.
      ri = maint_q;
      if (row_gnt_o.valid) begin
        ri = row_cmd(row_gnt_o.cmd, int'(row_gnt_o.bank), int'(row_rd_i.addr.row), 1'b0);
      end
      ci = '0;
      if (col_gnt_o.valid) begin
        ci.valid = 1'b1;
        ci.cmd   = col_gnt_o.cmd;
        ci.req   = col_rd_i;
      end
      row_issue_o <= ri;
      col_issue_o <= ci;
      // Decisions of this cycle, on the candidates shown now: in the cycle a bank's RD or WR
      // grant shows, on its next candidate (a column only); none in the cycle its row or
      // auto-precharge grant shows.
      for (int b = 0; b < NB; b++) begin
        bit own_col;
        bit sv;
        own_col = col_gnt_o.valid && int'(col_gnt_o.bank) == b &&
            (col_gnt_o.cmd == ELB_CMD_RD || col_gnt_o.cmd == ELB_CMD_WR);
        sel[b] = own_col ? cand_next_i[b] : cand_i[b];
        sv = own_col ? (cand_next_valid_i[b] && !(cand_next_i[b].write == col_gnt_o.write &&
                                                  cand_next_i[b].entry == col_gnt_o.entry))
                     : cand_valid_i[b];
        want[b] = W_NONE;
        if (!en_i || chance(knobs_i.stall_pct)) continue;
        if (row_gnt_o.valid && int'(row_gnt_o.bank) == b) continue;
        if (col_gnt_o.valid && int'(col_gnt_o.bank) == b && !own_col) continue;
        if (sv) begin
          if (!open_q[b]) begin
            if (!own_col && cyc >= act_ok[b]) want[b] = W_ACT;
          end else if (sel[b].row_hit) begin
            // Column hold: reads wait, writes only within the budget.
            if (cyc >= col_ok[b] && !(knobs_i.col_hold != 0 && (!sel[b].write ||
                wr_cols >= knobs_i.wr_col_budget)))
              want[b] = W_COL;
          end else if (!own_col && cyc >= pre_ok[b]) begin
            want[b] = W_PRE;
          end
        end else if (!own_col && open_q[b] && cyc >= pre_ok[b] && chance_pm(
                knobs_i.idle_pre_pct
            )) begin
          want[b] = W_PRE;
        end
      end
      row_b = -1;
      col_b = -1;
      b0 = int'($urandom % NB);
      for (int d = 0; d < NB; d++) begin
        int b;
        b = (b0 + d) % NB;
        if (row_b < 0 && (want[b] == W_ACT || want[b] == W_PRE)) row_b = b;
        if (col_b < 0 && want[b] == W_COL) col_b = b;
      end
      if (!knobs_i.greedy && !chance(knobs_i.cmd_pct)) row_b = -1;
      if (!knobs_i.greedy && !chance(knobs_i.cmd_pct)) col_b = -1;
      rg = '0;
      cg = '0;
      mi = '0;
      if (en_i && chance_pm(knobs_i.prea_pct)) begin
        // Rank maintenance in the row slot instead of a bank's row command.
        int unsigned rk;
        bit closed;
        int unsigned kind;
        rk = $urandom % NR;
        closed = 1'b1;
        for (int unsigned b = rk * BPR; b < (rk + 1) * BPR; b++) closed &= !open_q[b];
        kind = $urandom % 3;
        if (kind == 2) begin
          int unsigned mb;
          mb = rk * BPR + ($urandom % BPR);
          if (!open_q[mb] && cyc >= act_ok[mb] && (col_b != int'(mb))) begin
            mi = row_cmd(ELB_CMD_ACT, mb, int'(mb * 37 + ($urandom % 3)), 1'b1);
            open_q[mb] = 1'b1;
            col_ok[mb] = cyc + 5 + knobs_i.rcd;
            pre_ok[mb] = cyc + 5 + knobs_i.rcd;
          end
        end else if (closed && kind == 1) begin
          mi = row_cmd(ELB_CMD_REF, rk * BPR, 0, 1'b1);
          mi.bank = '0;
          for (int unsigned b = rk * BPR; b < (rk + 1) * BPR; b++) act_ok[b] = cyc + 9;
        end else begin
          mi = row_cmd(ELB_CMD_PREA, rk * BPR, 0, 1'b1);
          for (int unsigned b = rk * BPR; b < (rk + 1) * BPR; b++) begin
            if (int'(b) == col_b) col_b = -1;
            open_q[b] = 1'b0;
            act_ok[b] = cyc + 2 + knobs_i.rp;
          end
        end
        row_b = -1;
      end
      if (row_b >= 0) begin
        if (want[row_b] == W_ACT) begin
          rg = gnt(ELB_CMD_ACT, row_b, sel[row_b]);
          open_q[row_b] = 1'b1;
          // The row-hit bits see the ACT at the end of its issue cycle (cyc + 3); the candidate
          // register shows the bit from cyc + 4.
          col_ok[row_b] = cyc + 4 + knobs_i.rcd;
          pre_ok[row_b] = cyc + 4 + knobs_i.rcd;
        end else begin
          rg = gnt(ELB_CMD_PRE, row_b, sel[row_b]);
          rg.write = 1'b0;
          rg.entry = '0;
          open_q[row_b] = 1'b0;
          act_ok[row_b] = cyc + 2 + knobs_i.rp;
        end
      end
      if (col_b >= 0) begin
        bit ap;
        if (sel[col_b].write) wr_cols++;
        ap = chance(knobs_i.ap_pct);
        if (sel[col_b].write) cg = gnt(ap ? ELB_CMD_WRA : ELB_CMD_WR, col_b, sel[col_b]);
        else cg = gnt(ap ? ELB_CMD_RDA : ELB_CMD_RD, col_b, sel[col_b]);
        // The grant shows in cyc + 2, where the bank decides again from its next candidate.
        col_ok[col_b] = cyc + 2;
        pre_ok[col_b] = cyc + 4;
        if (ap) begin
          open_q[col_b] = 1'b0;
          act_ok[col_b] = cyc + 4 + knobs_i.rp;
        end
      end
      row_d     <= rg;
      col_d     <= cg;
      maint_d   <= mi;
      row_gnt_o <= row_d;
      col_gnt_o <= col_d;
      maint_q   <= maint_d;
      cyc = cyc + 1;
    end
  end
endmodule : tb_txn_sched_bank_model
