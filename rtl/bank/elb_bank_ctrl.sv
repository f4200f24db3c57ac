// elb_bank_ctrl: the bank machines of Elbe-DDRC: one elb_bank_fsm per bank, one elb_bank_lru
// per rank, the decode of grants and maintenance commands, the per-rank idle summary.
// Function: each bank turns its index-form candidate (cand_next_i in the cycle of its own RD/WR
//   grant) into ACT, PRE or a column command, requests it when its own timers allow a grant in the
//   next cycle, and registers it (bank_req_valid_o / bank_req_o: the command scheduler's stage 1);
//   key_*_o give the order key of the request being registered. Page policy: open; closed (RDA/WRA
//   when no other queued request hits the row, policy precharge of every eligible bank); adaptive
//   (the least recently used eligible bank of a rank); close_req_i: every eligible bank. Eligible:
//   open, no candidate, no queued hit, no own grant seen. A policy precharge has key_real = 0.
//   Maintenance PREA/PRE/ACT on row_issue_i update the banks. vic_req_i puts a bank into victim
//   mode (doc/units/bank.rst, "Victim refresh"); vic_done_o reports each victim row closed.
// Latency: the request register shows in q + 1 the request computed in q from registered inputs;
//   the registered grants (picked in g, seen in g + 1) and maintenance commands (seen on
//   row_issue_i in g + 2) update the banks at the end of the cycle they are seen. row_hit_o pulses
//   in g + 2, with the column command on col_issue_o.
// Handshakes: none; nothing here depends on the command scheduler's pick of the same cycle.
module elb_bank_ctrl #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type cand_t = logic,
    parameter type bank_req_t = logic,
    parameter type gnt_t = logic,
    parameter type row_issue_t = logic,
    parameter int unsigned HIT_LAG = 4,
    parameter int unsigned AGE_W = CFG.ts_w,  // width of the ts fields (checked)
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks
) (
    // Clock and reset
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Registers (csr.tm, csr.sched.page_policy)
    input  elb_pkg::elb_csr_t                     csr_i,
    // Candidates and next candidates of the transaction scheduler (registers there)
    input  logic              [NB-1:0]            cand_valid_i,
    input  cand_t             [NB-1:0]            cand_i,
    input  logic              [NB-1:0]            cand_next_valid_i,
    input  cand_t             [NB-1:0]            cand_next_i,
    input  logic              [NB-1:0]            bank_hit_i,
    // Idle-bank close (timing apply pending or quiesce), level
    input  logic                                  close_req_i,
    // Request registers (the command scheduler's stage 1), order keys of the requests computed now
    output logic              [NB-1:0]            bank_req_valid_o,
    output bank_req_t         [NB-1:0]            bank_req_o,
    output logic              [NB-1:0]            key_real_o,
    output logic              [NB-1:0]            key_vic_o,
    output logic              [NB-1:0]            key_hp_o,
    output logic              [NB-1:0]            key_top_o,
    output logic              [NB-1:0][AGE_W-1:0] key_ts_o,
    // Registered grants of the command scheduler (index form)
    input  gnt_t                                  row_gnt_i,
    input  gnt_t                                  col_gnt_i,
    // Issued row-slot commands (maintenance commands are taken from here)
    input  row_issue_t                            row_issue_i,
    // Rank state: idle for the register block, closed for the refresh and power units
    output logic              [NR-1:0]            rank_idle_o,
    output logic              [NR-1:0]            rank_closed_o,
    // Row-hit event for the counters (one pulse per column command that hits an open row)
    output logic                                  row_hit_o,
    // Victim refresh (elb_rhm): request register per bank, victim row closed (pulse)
    input  logic              [NB-1:0]            vic_req_i,
    output logic              [NB-1:0]            vic_done_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and checks
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned BPR = CFG.num_bg * CFG.banks_per_bg;
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned TM_W = 8;
  localparam int unsigned TMR_W = 9;
  localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned CMD_W = $bits(elb_pkg::elb_cmd_e);
  localparam int unsigned DFI_A_W = elb_pkg::ELB_DFI_ADDR_W;
  // Struct widths of ELB_TYPEDEFS for this configuration.
  localparam int unsigned CAND_W = 6 + AGE_W + ENTRY_W;
  localparam int unsigned BANK_REQ_W = CMD_W + 3 + AGE_W + ENTRY_W;
  localparam int unsigned GNT_W = 1 + CMD_W + 2 + BANK_W + ENTRY_W;
  localparam int unsigned ROW_ISSUE_W = 1 + CMD_W + 2 + NR + BANK_W + BG_W + BA_W + DFI_A_W;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_bank_ctrl: configuration outside the supported bounds");
  end
  if ($bits(cand_t) != CAND_W) begin : g_chk_cand_t
    $error("elb_bank_ctrl: cand_t does not match the configuration");
  end
  if ($bits(bank_req_t) != BANK_REQ_W) begin : g_chk_bank_req_t
    $error("elb_bank_ctrl: bank_req_t does not match the configuration");
  end
  if ($bits(gnt_t) != GNT_W) begin : g_chk_gnt_t
    $error("elb_bank_ctrl: gnt_t does not match the configuration");
  end
  if ($bits(row_issue_t) != ROW_ISSUE_W) begin : g_chk_row_issue_t
    $error("elb_bank_ctrl: row_issue_t does not match the configuration");
  end
  if (($bits(
          cand_i[0].ts
      ) != AGE_W) || ($bits(
          bank_req_o[0].ts
      ) != AGE_W) || (AGE_W < 2)) begin : g_chk_age_w
    $error("elb_bank_ctrl: the ts fields of cand_t and bank_req_t must be AGE_W >= 2 bits");
  end
  if ((HIT_LAG < 1) || (HIT_LAG > 16)) begin : g_chk_hit_lag
    $error("elb_bank_ctrl: HIT_LAG must be within 1..16");
  end

  // ------------------------------------------------------------------------------------------
  // Timer loads shared by all banks. An own command granted in g is seen in g + 1 and loads
  // max(v - 3, 0); a maintenance command is seen in g + 2 and loads max(v - 4, 0); a bank then
  // requests from g + v - 1 for a grant in g + v. After an ACT the column and PRE bounds include
  // the row-hit lag: the candidate's hit bits reflect the ACT only from g + HIT_LAG.
  // ------------------------------------------------------------------------------------------
  typedef logic [TM_W-1:0] tm_t;
  typedef logic [TMR_W-1:0] tmr_t;

  function automatic tmr_t sub_sat(tm_t v, int unsigned k);
    return (int'(v) > int'(k)) ? tmr_t'(v) - tmr_t'(k) : '0;
  endfunction

  function automatic tm_t tm_max(tm_t a, tm_t b);
    return (a > b) ? a : b;
  endfunction

  localparam tm_t LAG_BOUND = tm_t'(HIT_LAG + 1);

  // The load values are registered once for all banks: csr.tm changes only while the channel is
  // quiesced, and no grant is seen within a cycle of that, so the one-cycle lag is never seen.
  // The register keeps the timing registers' fan-out to the 32 banks off the timer paths.
  typedef struct packed {
    tmr_t own_rc;
    tmr_t own_rp;
    tmr_t own_col_act;
    tmr_t own_pre_act;
    tmr_t own_rtp;
    tmr_t own_wtp;
    tmr_t own_rda_act;
    tmr_t own_wra_act;
    tmr_t rp_less1;
    tmr_t mnt_rc;
    tmr_t mnt_rp;
    tmr_t mnt_col_act;
    tmr_t mnt_pre_act;
  } loads_t;

  tm_t col_act_v;
  tm_t pre_act_v;
  loads_t loads_d;
  loads_t loads_q;

  assign col_act_v = tm_max(csr_i.tm.rcd, LAG_BOUND);
  assign pre_act_v = tm_max(csr_i.tm.ras, LAG_BOUND);

  always_comb begin
    loads_d.own_rc = sub_sat(csr_i.tm.rc, 3);
    loads_d.own_rp = sub_sat(csr_i.tm.rp, 3);
    loads_d.own_col_act = sub_sat(col_act_v, 3);
    loads_d.own_pre_act = sub_sat(pre_act_v, 3);
    loads_d.own_rtp = sub_sat(csr_i.tm.rtp, 3);
    loads_d.own_wtp = sub_sat(csr_i.tm.wtp, 3);
    loads_d.own_rda_act = sub_sat(csr_i.tm.rda_act, 3);
    loads_d.own_wra_act = sub_sat(csr_i.tm.wra_act, 3);
    loads_d.rp_less1 = sub_sat(tm_max(csr_i.tm.rp, tm_t'(1)), 1);
    loads_d.mnt_rc = sub_sat(csr_i.tm.rc, 4);
    loads_d.mnt_rp = sub_sat(csr_i.tm.rp, 4);
    loads_d.mnt_col_act = sub_sat(col_act_v, 4);
    loads_d.mnt_pre_act = sub_sat(pre_act_v, 4);
  end

  always_ff @(posedge clk) begin
    loads_q <= loads_d;
  end

  // ------------------------------------------------------------------------------------------
  // Page policy
  // ------------------------------------------------------------------------------------------
  logic policy_closed;
  logic policy_adaptive;

  assign policy_closed   = (csr_i.sched.page_policy == elb_pkg::ELB_PAGE_CLOSED);
  assign policy_adaptive = (csr_i.sched.page_policy == elb_pkg::ELB_PAGE_ADAPTIVE);

  // ------------------------------------------------------------------------------------------
  // Grants seen (picked in the cycle before) and maintenance commands in issue
  // ------------------------------------------------------------------------------------------
  logic row_gnt_act;
  logic row_gnt_pre;
  logic col_gnt_ap;
  logic col_gnt_wr;
  logic maint_valid;
  logic [NR-1:0] maint_prea;
  logic [NR-1:0] maint_ref;
  logic [NR-1:0] maint_any;
  logic maint_pre;
  logic maint_act;

  assign row_gnt_act = row_gnt_i.valid && (row_gnt_i.cmd == elb_pkg::ELB_CMD_ACT);
  assign row_gnt_pre = row_gnt_i.valid && (row_gnt_i.cmd == elb_pkg::ELB_CMD_PRE);
  assign col_gnt_ap = (col_gnt_i.cmd == elb_pkg::ELB_CMD_RDA)
                   || (col_gnt_i.cmd == elb_pkg::ELB_CMD_WRA);
  assign col_gnt_wr = (col_gnt_i.cmd == elb_pkg::ELB_CMD_WR)
                   || (col_gnt_i.cmd == elb_pkg::ELB_CMD_WRA);

  assign maint_valid = row_issue_i.valid && row_issue_i.maint;
  assign maint_pre = maint_valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_PRE);
  assign maint_act = maint_valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_ACT);
  assign maint_prea = {NR{maint_valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_PREA)}}
                    & row_issue_i.cs;
  assign maint_ref = {NR{maint_valid && ((row_issue_i.cmd == elb_pkg::ELB_CMD_REF)
                                         || (row_issue_i.cmd == elb_pkg::ELB_CMD_SRE))}}
                   & row_issue_i.cs;
  assign maint_any = ({NR{maint_pre || maint_act}} & row_issue_i.cs) | maint_prea;

  // ------------------------------------------------------------------------------------------
  // Bank machines
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] state_open;
  logic [NB-1:0] bank_idle;
  logic [NB-1:0] policy_pre;
  logic [NB-1:0] pre_elig;
  logic [NB-1:0] lru_sel;
  logic [NB-1:0] act_use;
  logic [NB-1:0] col_use;
  logic [NB-1:0] own_gnt;
  logic [NB-1:0] maint_open_v;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam int unsigned RANK_IDX = b / BPR;
    localparam int unsigned BG_IDX = (b / BPG) % CFG.num_bg;
    localparam int unsigned BA_IDX = b % BPG;

    logic bank_sel;
    logic maint_close;
    logic row_own;
    logic col_own;

    assign bank_sel = row_issue_i.cs[RANK_IDX] && (row_issue_i.bg == BG_W'(BG_IDX))
                   && (row_issue_i.ba == BA_W'(BA_IDX));
    assign maint_close = maint_prea[RANK_IDX] || (maint_pre && bank_sel);
    assign maint_open_v[b] = maint_act && bank_sel;
    assign row_own = (row_gnt_i.bank == BANK_W'(b));
    assign col_own = col_gnt_i.valid && (col_gnt_i.bank == BANK_W'(b));
    assign act_use[b] = row_gnt_act && row_own;
    assign col_use[b] = col_own;
    assign own_gnt[b] = (row_gnt_i.valid && row_own) || col_own;

    elb_bank_fsm #(
        .CFG       (CFG),
        .BANK      (b),
        .cand_t    (cand_t),
        .bank_req_t(bank_req_t),
        .HIT_LAG   (HIT_LAG),
        .AGE_W     (AGE_W)
    ) u_fsm (
        .clk              (clk),
        .rst_n            (rst_n),
        .tm_i             (csr_i.tm),
        .own_rc_i         (loads_q.own_rc),
        .own_rp_i         (loads_q.own_rp),
        .own_col_act_i    (loads_q.own_col_act),
        .own_pre_act_i    (loads_q.own_pre_act),
        .own_rtp_i        (loads_q.own_rtp),
        .own_wtp_i        (loads_q.own_wtp),
        .own_rda_act_i    (loads_q.own_rda_act),
        .own_wra_act_i    (loads_q.own_wra_act),
        .rp_less1_i       (loads_q.rp_less1),
        .mnt_rc_i         (loads_q.mnt_rc),
        .mnt_rp_i         (loads_q.mnt_rp),
        .mnt_col_act_i    (loads_q.mnt_col_act),
        .mnt_pre_act_i    (loads_q.mnt_pre_act),
        .auto_pre_i       (policy_closed),
        .policy_pre_i     (policy_pre[b]),
        .cand_valid_i     (cand_valid_i[b]),
        .cand_i           (cand_i[b]),
        .cand_next_valid_i(cand_next_valid_i[b]),
        .cand_next_i      (cand_next_i[b]),
        .col_gnt_write_i  (col_gnt_i.write),
        .col_gnt_entry_i  (col_gnt_i.entry),
        .gnt_act_i        (act_use[b]),
        .gnt_pre_i        (row_gnt_pre && row_own),
        .gnt_col_i        (col_own),
        .gnt_ap_i         (col_own && col_gnt_ap),
        .gnt_wr_i         (col_own && col_gnt_wr),
        .maint_close_i    (maint_close),
        .maint_open_i     (maint_open_v[b]),
        .maint_idle_chk_i (maint_ref[RANK_IDX]),
        .vic_req_i        (vic_req_i[b]),
        .gnt_vic_i        (row_gnt_i.vic),
        .vic_done_o       (vic_done_o[b]),
        .req_valid_o      (bank_req_valid_o[b]),
        .req_o            (bank_req_o[b]),
        .key_real_o       (key_real_o[b]),
        .key_vic_o        (key_vic_o[b]),
        .key_hp_o         (key_hp_o[b]),
        .key_top_o        (key_top_o[b]),
        .key_ts_o         (key_ts_o[b]),
        .state_open_o     (state_open[b]),
        .idle_o           (bank_idle[b])
    );

    // Early precharge is considered only for an open bank that nothing queued needs and whose
    // own grant is not in view (its state changes at the end of this cycle).
    assign pre_elig[b] = state_open[b] && !cand_valid_i[b] && !bank_hit_i[b] && !own_gnt[b];
    assign policy_pre[b] = ((policy_closed || close_req_i) && pre_elig[b])
                        || (policy_adaptive && lru_sel[b]);
  end

  // ------------------------------------------------------------------------------------------
  // Per rank: LRU order and early-precharge select, idle summary
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] rank_req;  // a request register of the rank is valid (a request of t - 1)

  for (genvar r = 0; r < NR; r++) begin : g_rank
    elb_bank_lru #(
        .N(BPR)
    ) u_lru (
        .clk      (clk),
        .rst_n    (rst_n),
        .act_use_i(act_use[r*BPR+:BPR]),
        .col_use_i(col_use[r*BPR+:BPR]),
        .elig_i   (pre_elig[r*BPR+:BPR]),
        .sel_o    (lru_sel[r*BPR+:BPR])
    );

    assign rank_req[r] = |bank_req_valid_o[r*BPR+:BPR];

    // bank_idle already excludes a grant or maintenance command of the bank seen this cycle.
    // rank_closed_o has no request term: while a maintenance source stops the rank, its banks
    // keep requesting, and a unit that waits for the rank's banks to close must not wait for that.
    // rank_idle_o adds it.
    assign rank_closed_o[r] = (&bank_idle[r*BPR+:BPR]) && !maint_any[r];
    assign rank_idle_o[r] = rank_closed_o[r] && !rank_req[r];
  end

  // ------------------------------------------------------------------------------------------
  // Row-hit event (ROW_HIT_CNT): a column grant to a bank that has had a column grant since its
  // last ACT. The first column command after an ACT is the access the ACT opened the row for,
  // counted as a row miss through that ACT; a maintenance ACT (training) restarts the count too.
  // The pulse is registered from the grant seen in g + 1, so it shows in g + 2 with col_issue.
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] col_since_act_q;
  logic row_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_since_act_q <= '0;
      row_hit_q <= 1'b0;
    end else begin
      col_since_act_q <= (col_since_act_q | col_use) & ~(act_use | maint_open_v);
      row_hit_q <= |(col_use & col_since_act_q);
    end
  end

  assign row_hit_o = row_hit_q;

  // Fields not used here: other register groups, the upper DFI address bits, the flat bank index
  // of a maintenance command (decoded from cs, bg, ba) and the entry of the grants.
  logic unused_inputs;
  assign unused_inputs = ^{csr_i.dfi, csr_i.map, csr_i.port, csr_i.init, csr_i.maint, csr_i.pwr,
                           csr_i.qos, csr_i.safety, csr_i.cnt, csr_i.train, csr_i.rmw, csr_i.scrub,
                           csr_i.fault_inject, csr_i.tm.rrd_s, csr_i.tm.rrd_l, csr_i.tm.faw,
                           csr_i.tm.ccd_s, csr_i.tm.ccd_l, csr_i.tm.wtr_s, csr_i.tm.wtr_l,
                           csr_i.tm.rtw, csr_i.tm.rd_rd_rank, csr_i.tm.wr_wr_rank,
                           csr_i.tm.rd_wr_rank, csr_i.tm.wr_rd_rank, csr_i.tm.mrd, csr_i.tm.mod,
                           csr_i.tm.xp, csr_i.tm.cke, csr_i.tm.zqcs, csr_i.tm.rfc,
                           csr_i.tm.refi, csr_i.tm.xpr, csr_i.tm.xs, csr_i.tm.xsdll,
                           csr_i.tm.zqinit, csr_i.tm.zqoper, csr_i.sched.pick_mode,
                           csr_i.sched.group_cap, csr_i.sched.wr_hi_wm, csr_i.sched.wr_lo_wm,
                           csr_i.sched.promote_cycles, csr_i.sched.fwd_en, row_issue_i.a,
                           row_issue_i.bank, row_issue_i.vic, row_gnt_i.entry, row_gnt_i.write,
                           col_gnt_i.vic};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A grant seen in t was picked in t - 1 from the request register shown in t - 1; it names
  // that bank, its command and (column) its entry.
  logic [NB-1:0] req_valid_q1;
  bank_req_t [NB-1:0] req_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q1 <= '0;
    end else begin
      req_valid_q1 <= bank_req_valid_o;
    end
  end

  always_ff @(posedge clk) begin
    req_q1 <= bank_req_o;
  end

  logic row_gnt_known;
  logic col_gnt_known;
  always_comb begin
    row_gnt_known = 1'b0;
    col_gnt_known = 1'b0;
    for (int unsigned b = 0; b < NB; b++) begin
      if (row_gnt_i.bank == BANK_W'(b)) begin
        row_gnt_known = req_valid_q1[b] && (req_q1[b].cmd == row_gnt_i.cmd);
      end
      if (col_gnt_i.bank == BANK_W'(b)) begin
        col_gnt_known = req_valid_q1[b] && (req_q1[b].cmd == col_gnt_i.cmd)
                     && (req_q1[b].entry == col_gnt_i.entry)
                     && (req_q1[b].write == col_gnt_i.write);
      end
    end
  end

  a_row_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) row_gnt_i.valid |-> row_gnt_known)
  else $error("elb_bank_ctrl: row grant to a bank that did not request that command");
  a_col_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) col_gnt_i.valid |-> col_gnt_known)
  else $error("elb_bank_ctrl: column grant to a bank that did not request that command");
  a_row_gnt_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) row_gnt_i.valid |-> (row_gnt_act
                                                                          || row_gnt_pre))
  else $error("elb_bank_ctrl: row grant of a command other than ACT or PRE");
  a_row_col_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (row_gnt_i.valid && col_gnt_i.valid) |-> (row_gnt_i.bank != col_gnt_i.bank))
  else $error("elb_bank_ctrl: row and column grant to one bank");
  a_policy_pre_per_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (policy_adaptive && !close_req_i) |-> ((policy_pre & ~lru_sel) == '0))
  else $error("elb_bank_ctrl: adaptive policy precharge of a bank that is not the LRU select");
  // The hit bits of the candidate lag an ACT by HIT_LAG cycles; tRAS covers the lag (the PRE
  // bound after an ACT is raised otherwise, and a DDR4 programming never needs that).
  a_ras_covers_hit_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_gnt_act |-> (int'(csr_i.tm.ras) > int'(HIT_LAG)))
  else
    $error("elb_bank_ctrl: tRAS of %0d core cycles does not cover the row-hit lag", csr_i.tm.ras);
`endif

endmodule : elb_bank_ctrl
