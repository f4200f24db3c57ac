// elb_cmd_sched: command scheduler, the second level of the Elbe-DDRC scheduler, in two stages.
// Function: stage 1 is the bank machines' request registers (bank_req_*, legal by the banks' own
//   timers in the cycle shown) and the registered pairwise order of their keys (elb_cmd_order:
//   candidate before policy precharge, victim refresh, top (class HIGH or REG read, with its run
//   guard), high priority, wrap-safe ts; the type PRE > ACT > RD > WR and the bank index applied
//   in stage 2). Stage 2 sees only registers: it masks the requests with the rank and bank-group
//   constraints (elb_cmd_rank_timing), the maintenance timing (elb_cmd_maint_timing),
//   maint_stop_i, act_block_i and the stale-request rule, and picks one row-slot and one column
//   command (elb_cmd_pick). Maintenance ports (fixed
//   priority, index 0 highest) enter at stage 2 and take the row slot first. A bypass guard
//   bounds how often the oldest column request can be passed over. A victim-refresh ACT takes its
//   row from vic_row_i.
// Latency: request registered in q, pick in q + 1, index-form grants row_gnt_o / col_gnt_o
//   registered in q + 2 (they drive the pool reads row_rd_i / col_rd_i of the transaction
//   scheduler), issue registers row_issue_o / col_issue_o (the DFI command output register) in
//   q + 3. maint_ready_o is combinational in the cycle of the pick.
// Handshakes: bank requests are level information; maintenance requests are valid/ready (valid
//   and payload held until maint_ready_o). Grants are one-hot or zero.
// Rules: doc/units/cmd.rst gives every constraint and its csr field.
`include "elb_typedefs.svh"

module elb_cmd_sched #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type bank_req_t = logic,
    parameter type gnt_t = logic,
    parameter type sched_req_t = logic,
    parameter type col_issue_t = logic,
    parameter type row_issue_t = logic,
    parameter type maint_req_t = logic,
    parameter int unsigned AGE_W = CFG.ts_w,  // width of bank_req_t's ts field (checked)
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT,
    localparam int unsigned ROW_W = CFG.row_w
) (
    // Clock and reset
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Register outputs (csr.tm)
    input  elb_pkg::elb_csr_t                     csr_i,
    // Bank machines: request registers in index form (stage 1), order keys of the requests they
    // register in this cycle, per-rank ACT block
    input  logic              [NB-1:0]            bank_req_valid_i,
    input  bank_req_t         [NB-1:0]            bank_req_i,
    input  logic              [NB-1:0]            key_real_i,
    input  logic              [NB-1:0]            key_vic_i,
    input  logic              [NB-1:0]            key_hp_i,
    input  logic              [NB-1:0]            key_top_i,
    input  logic              [NB-1:0][AGE_W-1:0] key_ts_i,
    input  logic              [NR-1:0]            act_block_i,
    // Registered grants in index form, and the pool reads of their entries (same cycle)
    output gnt_t                                  row_gnt_o,
    output gnt_t                                  col_gnt_o,
    input  sched_req_t                            row_rd_i,
    input  sched_req_t                            col_rd_i,
    // Victim rows of the banks (elb_rhm registers): the row of a victim-refresh ACT
    input  logic              [NB-1:0][ROW_W-1:0] vic_row_i,
    // Maintenance ports (elb_pkg::elb_maint_src_e order) and per-rank issue stop
    input  logic              [NM-1:0]            maint_valid_i,
    input  maint_req_t        [NM-1:0]            maint_i,
    output logic              [NM-1:0]            maint_ready_o,
    input  logic              [NM-1:0][   NR-1:0] maint_stop_i,
    // Issued commands
    output row_issue_t                            row_issue_o,
    output col_issue_t                            col_issue_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and encodings
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NBG = CFG.num_bg;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned BPR = elb_pkg::banks_per_rank(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG);
  localparam int unsigned ADDR_W = elb_pkg::ELB_DFI_ADDR_W;
  localparam int unsigned CMD_W = $bits(elb_pkg::elb_cmd_e);
  localparam int unsigned CLS_RD = 0;
  localparam int unsigned CLS_WR = 1;
  // Bypass guard: after this many column grants that passed over the oldest eligible column
  // request, only that request may be granted until it is.
  localparam int unsigned STARVE_LIMIT = 16;
  localparam int unsigned STARVE_W = $clog2(STARVE_LIMIT + 1);

  // Type order of the pick (higher first).
  localparam logic [1:0] TYPE_PRE = 2'd3;
  localparam logic [1:0] TYPE_ACT = 2'd2;
  localparam logic [1:0] TYPE_RD = 2'd1;
  localparam logic [1:0] TYPE_WR = 2'd0;

  localparam int unsigned BANK_REQ_W = CMD_W + 3 + AGE_W + ENTRY_W;
  localparam int unsigned GNT_W = 1 + CMD_W + 2 + BANK_W + ENTRY_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_cmd_sched: configuration outside the supported bounds");
  end
  if ((1 << BG_W) != NBG || (1 << BA_W) != BPG) begin : g_chk_pow2
    $error("elb_cmd_sched: bank groups and banks per group must be powers of two");
  end
  if (CFG.row_w > ADDR_W) begin : g_chk_row
    $error("elb_cmd_sched: row address wider than the DFI address");
  end
  if (NM <= int'(elb_pkg::ELB_MAINT_INIT)) begin : g_chk_maint
    $error("elb_cmd_sched: maintenance ports do not include the init sequencer");
  end
  if ($bits(bank_req_t) != BANK_REQ_W) begin : g_chk_bank_req_t
    $error("elb_cmd_sched: bank_req_t does not match the configuration");
  end
  if ($bits(gnt_t) != GNT_W) begin : g_chk_gnt_t
    $error("elb_cmd_sched: gnt_t does not match the configuration");
  end
  if (($bits(bank_req_i[0].ts) != AGE_W) || (AGE_W < 2)) begin : g_chk_age_w
    $error("elb_cmd_sched: AGE_W must be the width of bank_req_t's ts field, at least 2");
  end

  // ------------------------------------------------------------------------------------------
  // Grant and issue registers (elb_cmd_gnt). row_pre is the row-slot command picked in the
  // cycle before, in issue form without the ACT row; the timing units read it and col_gnt.
  // ------------------------------------------------------------------------------------------
  row_issue_t row_pre;
  gnt_t col_gnt;
  col_issue_t col_issue_gnt;  // issue register of elb_cmd_gnt, before the slip is added
  logic row_src_init_q;
  logic row_iss_src_init_q;

  assign col_gnt_o = col_gnt;


  // ------------------------------------------------------------------------------------------
  // Constraint tracking (from the grant registers)
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0][NBG-1:0][1:0] col_ok;
  logic [NR-1:0][NBG-1:0] act_ok;
  logic [NR-1:0] rank_row_ok;
  logic [NR-1:0] rank_col_ok;
  logic [NR-1:0] ok_mrs;
  logic [NR-1:0] ok_idle_cmd;
  logic [NR-1:0] ok_mpr_rd;
  logic [NR-1:0] ok_lp_entry;
  logic [NR-1:0] ok_prea;
  logic [NR-1:0] ok_pdx;
  logic [NR-1:0] ok_srx;
  logic [NB-1:0] bank_idle;
  // Write CRC: slip of a write granted now, its copy beside the grant and issue registers, and
  // the row slot taken by a slipped write on the next cycle's row phase.
  logic [elb_pkg::ELB_SLIP_W-1:0] wr_slip;
  logic [elb_pkg::ELB_SLIP_W-1:0] col_slip_gnt_q;
  logic [elb_pkg::ELB_SLIP_W-1:0] col_slip_iss_q;
  logic row_blk;

  elb_cmd_rank_timing #(
      .CFG        (CFG),
      .row_issue_t(row_issue_t),
      .gnt_t      (gnt_t)
  ) u_rank_timing (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_i         (csr_i),
      .row_gnt_i     (row_pre),
      .col_gnt_i     (col_gnt),
      .col_gnt_slip_i(col_slip_gnt_q),
      .col_ok_o      (col_ok),
      .act_ok_o      (act_ok),
      .wr_slip_o     (wr_slip),
      .row_blk_o     (row_blk)
  );

  elb_cmd_maint_timing #(
      .CFG        (CFG),
      .row_issue_t(row_issue_t),
      .gnt_t      (gnt_t)
  ) u_maint_timing (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_i         (csr_i),
      .row_gnt_i     (row_pre),
      .row_src_init_i(row_src_init_q),
      .col_gnt_i     (col_gnt),
      .rank_row_ok_o (rank_row_ok),
      .rank_col_ok_o (rank_col_ok),
      .ok_mrs_o      (ok_mrs),
      .ok_idle_cmd_o (ok_idle_cmd),
      .ok_mpr_rd_o   (ok_mpr_rd),
      .ok_lp_entry_o (ok_lp_entry),
      .ok_prea_o     (ok_prea),
      .ok_pdx_o      (ok_pdx),
      .ok_srx_o      (ok_srx),
      .bank_idle_o   (bank_idle)
  );

  // The bank machines see a maintenance command on row_issue_o, two cycles after its grant: its
  // ranks take no bank-machine command in those two cycles (the first is covered by the
  // maintenance timing through the grant register, the second here).
  logic [NR-1:0] maint_in_issue;

  assign maint_in_issue = {NR{row_issue_o.valid && row_issue_o.maint}} & row_issue_o.cs;

  // ------------------------------------------------------------------------------------------
  // Maintenance ports: legality and fixed-priority grant (stage 2, from held requests)
  // ------------------------------------------------------------------------------------------
  logic maint_gnt_any;
  logic [NR-1:0] maint_col_blk;  // ranks of the granted maintenance command
  row_issue_t row_maint;  // the granted maintenance command in issue form
  logic [NR-1:0] stop;

  elb_cmd_maint_arb #(
      .CFG        (CFG),
      .maint_req_t(maint_req_t),
      .row_issue_t(row_issue_t)
  ) u_maint_arb (
      .maint_valid_i(maint_valid_i & ~{NM{row_blk}}),
      .maint_i      (maint_i),
      .maint_ready_o(maint_ready_o),
      .maint_stop_i (maint_stop_i),
      .rank_row_ok_i(rank_row_ok),
      .act_ok_i     (act_ok),
      .bank_idle_i  (bank_idle),
      .ok_mrs_i     (ok_mrs),
      .ok_idle_cmd_i(ok_idle_cmd),
      .ok_mpr_rd_i  (ok_mpr_rd),
      .ok_lp_entry_i(ok_lp_entry),
      .ok_prea_i    (ok_prea),
      .ok_pdx_i     (ok_pdx),
      .ok_srx_i     (ok_srx),
      .gnt_any_o    (maint_gnt_any),
      .gnt_cs_o     (maint_col_blk),
      .gnt_cmd_o    (row_maint),
      .stop_o       (stop)
  );

  // ------------------------------------------------------------------------------------------
  // Stage 1: the bank machines' request registers, and the registered order of their keys with
  // the type of the registered commands applied in stage 2
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] s1_valid;
  elb_pkg::elb_cmd_e [NB-1:0] s1_cmd;
  logic [NB-1:0] s1_write;
  entry_t [NB-1:0] s1_entry;
  logic [NB-1:0] s1_vic;
  logic [NB-1:0][1:0] s1_type;
  logic [NB-1:0][NB-1:0] s1_ahead;

  function automatic logic [1:0] cmd_type(elb_pkg::elb_cmd_e c);
    case (c)
      elb_pkg::ELB_CMD_PRE: return TYPE_PRE;
      elb_pkg::ELB_CMD_ACT: return TYPE_ACT;
      elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA: return TYPE_RD;
      default: return TYPE_WR;
    endcase
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      s1_valid[b] = bank_req_valid_i[b];
      s1_cmd[b]   = bank_req_i[b].cmd;
      s1_write[b] = bank_req_i[b].write;
      s1_entry[b] = bank_req_i[b].entry;
      s1_vic[b]   = bank_req_i[b].vic;
      s1_type[b]  = cmd_type(bank_req_i[b].cmd);
    end
  end

  logic [NB-1:0] col_elig;  // stage 2 (below): eligible column requests
  logic [NB-1:0] col_win;  // column grant: the pick's winner unless a maintenance grant blocks it

  elb_cmd_order #(
      .N    (NB),
      .AGE_W(AGE_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .real_i    (key_real_i),
      .vic_i     (key_vic_i),
      .top_i     (key_top_i),
      .hp_i      (key_hp_i),
      .ts_i      (key_ts_i),
      .type_i    (s1_type),
      .col_win_i (col_win),
      .col_elig_i(col_elig),
      .ahead_o   (s1_ahead)
  );

  // The requests' hp and ts reached the order one cycle earlier, through the keys.
  logic unused_req_keys;
  assign unused_req_keys = ^bank_req_i;

  // ------------------------------------------------------------------------------------------
  // Stage 2: per-bank legality (rank and bank group of b are constants of its index)
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] is_act;
  logic [NB-1:0] is_pre;
  logic [NB-1:0] is_rd;
  logic [NB-1:0] is_wr;
  logic [NB-1:0] stale_q;  // granted in the cycle before: its stage-1 request is stale
  logic [NB-1:0] row_legal;
  logic [NB-1:0] col_legal;
  logic [NB-1:0] act_free;  // an ACT of bank b is legal now by the rank rules
  logic [NB-1:0] col_oldest;
  logic [NB-1:0] col_oldest_q;
  logic [STARVE_W-1:0] starve_q;
  logic [STARVE_W-1:0] starve_d;
  logic col_hold;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      is_act[b] = (s1_cmd[b] == elb_pkg::ELB_CMD_ACT);
      is_pre[b] = (s1_cmd[b] == elb_pkg::ELB_CMD_PRE);
      is_rd[b]  = (s1_cmd[b] == elb_pkg::ELB_CMD_RD) || (s1_cmd[b] == elb_pkg::ELB_CMD_RDA);
      is_wr[b]  = (s1_cmd[b] == elb_pkg::ELB_CMD_WR) || (s1_cmd[b] == elb_pkg::ELB_CMD_WRA);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      int unsigned r;
      int unsigned g;
      logic row_slot_ok;
      r = b / BPR;
      g = (b / BPG) % NBG;
      row_slot_ok = !stale_q[b] && rank_row_ok[r] && !maint_in_issue[r] && !row_blk;
      act_free[b] = row_slot_ok && act_ok[r][g] && !stop[r] && !act_block_i[r];
      row_legal[b] = s1_valid[b] && ((is_act[b] && act_free[b]) || (is_pre[b] && row_slot_ok));
      // Eligible: a column request whose rank takes column commands now; legal when its column
      // distances allow it too (and the bypass guard does not hold it back).
      col_elig[b] = s1_valid[b] && (is_rd[b] || is_wr[b]) && !stale_q[b] && rank_col_ok[r]
                 && !maint_in_issue[r] && !stop[r];
      col_legal[b] = col_elig[b] && (!col_hold || col_oldest_q[b])
                  && ((is_rd[b] && col_ok[r][g][CLS_RD]) || (is_wr[b] && col_ok[r][g][CLS_WR]));
    end
  end

  // Bypass guard. Age order applies among legal requests, so an older column request that
  // waits on a turnaround (read to write, write to read, rank switch) could be passed forever by
  // a stream of younger ones. The guard counts grants that pass over the oldest eligible
  // request; at STARVE_LIMIT only the oldest of the previous cycle may be granted: no other
  // column command issues, its distances run down and it is granted within the longest column
  // distance. The count restarts when the oldest eligible request is granted or none waits.
  assign col_hold = (starve_q == STARVE_W'(STARVE_LIMIT));

  always_comb begin
    logic served;
    logic passed;
    served   = (col_oldest == '0) || ((col_win & col_oldest) != '0);
    passed   = (col_win != '0) && !served;
    starve_d = starve_q;
    if (served) begin
      starve_d = '0;
    end else if (passed && !col_hold) begin
      starve_d = starve_q + STARVE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_q <= '0;
      col_oldest_q <= '0;
    end else begin
      starve_q <= starve_d;
      col_oldest_q <= col_oldest;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: pick over the registered order
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] row_win;  // row grant: the pick's winner unless a maintenance grant takes the slot
  logic [NB-1:0] row_pick;
  logic [NB-1:0] col_pick;

  elb_cmd_pick #(
      .N(NB)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .ahead_i     (s1_ahead),
      .row_legal_i (row_legal),
      .col_legal_i (col_legal),
      .col_elig_i  (col_elig),
      .row_win_o   (row_pick),
      .col_win_o   (col_pick),
      .col_oldest_o(col_oldest)
  );

  // The picks run beside the maintenance arbitration; its grant drops their winners at the end, so
  // the pick path does not wait for it. A dropped column winner leaves the column slot empty.
  always_comb begin
    row_win = maint_gnt_any ? '0 : row_pick;
    for (int unsigned b = 0; b < NB; b++) begin
      col_win[b] = col_pick[b] && !maint_col_blk[b/BPR];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      stale_q <= row_win | col_win;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Grant registers and issue registers
  // ------------------------------------------------------------------------------------------
  elb_cmd_gnt #(
      .CFG        (CFG),
      .gnt_t      (gnt_t),
      .sched_req_t(sched_req_t),
      .col_issue_t(col_issue_t),
      .row_issue_t(row_issue_t)
  ) u_gnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .row_win_i         (row_win),
      .col_win_i         (col_win),
      .s1_cmd_i          (s1_cmd),
      .s1_write_i        (s1_write),
      .s1_entry_i        (s1_entry),
      .s1_vic_i          (s1_vic),
      .vic_row_i         (vic_row_i),
      .maint_gnt_any_i   (maint_gnt_any),
      .row_maint_i       (row_maint),
      .maint_init_gnt_i  (maint_ready_o[elb_pkg::ELB_MAINT_INIT]),
      .row_rd_i          (row_rd_i),
      .col_rd_i          (col_rd_i),
      .row_gnt_o         (row_gnt_o),
      .col_gnt_o         (col_gnt),
      .row_pre_o         (row_pre),
      .row_src_init_o    (row_src_init_q),
      .row_issue_o       (row_issue_o),
      .col_issue_o       (col_issue_gnt),
      .row_iss_src_init_o(row_iss_src_init_q)
  );

  // The slip follows the column grant into the grant register and the issue register; only a
  // write carries it.
  always_ff @(posedge clk) begin
    if (col_win != '0) begin
      col_slip_gnt_q <= wr_slip;
    end
    if (col_gnt.valid) begin
      col_slip_iss_q <= col_slip_gnt_q;
    end
  end

  always_comb begin
    col_issue_o = col_issue_gnt;
    col_issue_o.slip = ((col_issue_gnt.cmd == elb_pkg::ELB_CMD_WR)
                     || (col_issue_gnt.cmd == elb_pkg::ELB_CMD_WRA)) ? col_slip_iss_q : '0;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Winners: one-hot, each implies its request, slot rules of the same cycle.
  a_row_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_win))
  else $error("elb_cmd_sched: row grant not one-hot");
  a_col_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_win))
  else $error("elb_cmd_sched: column grant not one-hot");
  a_maint_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(maint_ready_o))
  else $error("elb_cmd_sched: maintenance grant not one-hot");
  a_row_win_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_win & ~(s1_valid & (is_act | is_pre))) == '0)
  else $error("elb_cmd_sched: row grant without a row request");
  a_col_win_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      (col_win & ~(s1_valid & (is_rd | is_wr))) == '0)
  else $error("elb_cmd_sched: column grant without a column request");
  a_no_stale_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) ((row_win | col_win) & stale_q) == '0)
  else $error("elb_cmd_sched: grant to a bank granted in the cycle before");
  a_row_col_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (row_win & col_win) == '0)
  else $error("elb_cmd_sched: row and column grant to one bank");
  a_maint_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) (maint_ready_o & ~maint_valid_i) == '0)
  else $error("elb_cmd_sched: maintenance grant without a request");
  a_maint_row_excl :
  assert property (@(posedge clk) disable iff (!rst_n) maint_gnt_any |-> (row_win == '0))
  else $error("elb_cmd_sched: maintenance and bank row grant in one cycle");

  // Bank commands to ranks of recent maintenance commands, stopped and blocked ranks.
  logic [NR-1:0] win_row_rank;
  logic [NR-1:0] win_act_rank;
  logic [NR-1:0] win_col_rank;
  logic [NR-1:0] maint_recent;

  always_comb begin
    win_row_rank = '0;
    win_act_rank = '0;
    win_col_rank = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      win_row_rank[b/BPR] |= row_win[b];
      win_act_rank[b/BPR] |= row_win[b] && is_act[b];
      win_col_rank[b/BPR] |= col_win[b];
    end
  end

  assign maint_recent = maint_in_issue | ({NR{row_pre.valid && row_pre.maint}} & row_pre.cs);

  a_maint_col_excl :
  assert property (@(posedge clk) disable iff (!rst_n) (win_col_rank & maint_col_blk) == '0)
  else $error("elb_cmd_sched: column grant to the rank of a maintenance grant");
  a_maint_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((win_row_rank | win_col_rank) & maint_recent) == '0)
  else $error("elb_cmd_sched: bank command within two cycles of a maintenance command");
  a_act_block :
  assert property (@(posedge clk) disable iff (!rst_n) (win_act_rank & (act_block_i | stop)) == '0)
  else $error("elb_cmd_sched: ACT to a blocked or stopped rank");
  a_col_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (win_col_rank & stop) == '0)
  else $error("elb_cmd_sched: column command to a stopped rank");

  // Maintenance ports: valid/ready, known commands.
  logic [NM-1:0] maint_stall;
  assign maint_stall = maint_valid_i & ~maint_ready_o;

  for (genvar s = 0; s < NM; s++) begin : g_maint_chk
    a_maint_hold :
    assert property (@(posedge clk) disable iff (!rst_n) maint_stall[s] |=> maint_valid_i[s])
    else $error("elb_cmd_sched: maintenance valid dropped before ready (port %0d)", s);
    a_maint_stable :
    assert property (@(posedge clk) disable iff (!rst_n) maint_stall[s] |=> $stable(maint_i[s]))
    else $error("elb_cmd_sched: maintenance request changed before ready (port %0d)", s);
    a_maint_cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        maint_valid_i[s] |-> (maint_i[s].cs != '0) && (maint_i[s].cmd inside {
        elb_pkg::ELB_CMD_ACT, elb_pkg::ELB_CMD_PRE, elb_pkg::ELB_CMD_PREA, elb_pkg::ELB_CMD_REF,
        elb_pkg::ELB_CMD_MRS, elb_pkg::ELB_CMD_ZQCL, elb_pkg::ELB_CMD_ZQCS, elb_pkg::ELB_CMD_SRE,
        elb_pkg::ELB_CMD_SRX, elb_pkg::ELB_CMD_PDE, elb_pkg::ELB_CMD_PDX}
        || ((maint_i[s].cmd == elb_pkg::ELB_CMD_RD) && (s == int'(elb_pkg::ELB_MAINT_INIT)))))
    else $error("elb_cmd_sched: maintenance port %0d requests an unsupported command", s);
  end

  // Bank requests: known commands.
  for (genvar b = 0; b < NB; b++) begin : g_bank_chk
    a_bank_cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_req_valid_i[b] |-> (bank_req_i[b].cmd inside {elb_pkg::ELB_CMD_ACT,
        elb_pkg::ELB_CMD_PRE, elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA, elb_pkg::ELB_CMD_WR,
        elb_pkg::ELB_CMD_WRA}))
    else $error("elb_cmd_sched: bank %0d requests an unsupported command", b);
  end

  // Issued commands follow the grants: the column read addresses the granted bank.
  logic [BANK_W-1:0] col_iss_bank;
  assign col_iss_bank = BANK_W'({
    col_issue_o.req.addr.rank, col_issue_o.req.addr.bg, col_issue_o.req.addr.ba
  });

  a_col_issue_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_gnt.valid |=> (col_issue_o.valid && (col_iss_bank == $past(
      col_gnt.bank
  )) && (col_issue_o.req.write == $past(
      col_gnt.write
  )) && (col_issue_o.req.entry == $past(
      col_gnt.entry
  ))))
  else $error("elb_cmd_sched: issued column command differs from its grant or pool read");
  a_row_issue_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_pre.valid |=> (row_issue_o.valid && (row_issue_o.bank == $past(
      row_pre.bank
  )) && (row_issue_o.cmd == $past(
      row_pre.cmd
  ))))
  else $error("elb_cmd_sched: issued row command differs from its grant");

  // Independent checker: issue-time histories and every distance of doc/units/cmd.rst.
  elb_cmd_issue_chk #(
      .CFG        (CFG),
      .row_issue_t(row_issue_t),
      .col_issue_t(col_issue_t)
  ) u_issue_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_i         (csr_i),
      .row_issue_i   (row_issue_o),
      .col_issue_i   (col_issue_o),
      .row_src_init_i(row_iss_src_init_q)
  );
`endif

endmodule : elb_cmd_sched
