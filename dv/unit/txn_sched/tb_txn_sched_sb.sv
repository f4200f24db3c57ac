// tb_txn_sched_sb: reference model and checkers of the transaction scheduler unit test, written
// from the unit specification (pools, insertion, index-form candidates with the next candidate,
// pick levels with the top level of class HIGH or REG reads and its per-bank run guard, source
// grouping, read/write choice and drain runs, ordering, forwarding,
// row-hit and same-source bits, the open-row table, pool read ports, age monitors, reset). The
// model keeps both pools entry by entry (lowest free index, insertion stamps, row-hit and
// same-source bits by event, RAW / WAR / WAW state, flags), per bank the open-row table, the
// last-served source and the grouping run, a DRAM image of write tokens and the write-slot
// owners. Each cycle it checks the exact outputs (free count, readies, empty, snoop, bank_hit_o,
// rank_pend_o, status, cap_hit_o, timeout pulses, forwarding handshake, the pool reads of the
// grants), every shown candidate (doc/units/txn.rst, "Candidates": a register; a valid entry of
// its bank and pool, the age key, its fields as loaded at the end of the cycle before: row_hit
// after that cycle's events, hp, more_hits and grp from the state of that cycle, no dependency,
// never an entry retired in the cycle before, insertion timing with the fast-path hold, the
// grouping-cap hide decided at the load) and, when a bank's inputs have been stable long enough
// for the stated pipeline depth, that the candidate is the model's choice by the pick levels
// under the read/write rules; after a column grant, that the bank shows the next entry W2 in
// the two following cycles (timing rule 2); the next candidate register (a valid, eligible
// entry of the bank beside the candidate, the next entry in a grant cycle). The
// drain runs are checked against their start and end rules (watermarks, writes per run, read
// wait, the hold after a limit). Column grants (col_rd_i) retire entries and are checked for
// data order: a read returns the token of the youngest earlier write of its address; a column
// grant beyond the grouping cap while another source's entry is eligible in the bank fails.
// Normal and low reads are inserted only above the read reserve.
`include "elb_typedefs.svh"

module tb_txn_sched_sb #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "vision_main",
    parameter type req_t = logic,
    parameter type sched_req_t = logic,
    parameter type cand_t = logic,
    parameter type gnt_t = logic,
    parameter type col_issue_t = logic,
    parameter type row_issue_t = logic,
    parameter type fwd_req_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned NR = CFG.num_ranks
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  elb_pkg::elb_csr_t                   csr_i,
    // Design under test, all ports
    input  logic                                ins_rd_valid_i,
    input  req_t                                ins_rd_i,
    input  logic                                ins_rd_ready_i,
    input  logic                                ins_wr_valid_i,
    input  req_t                                ins_wr_i,
    input  logic                                ins_wr_ready_i,
    input  logic                    [ENTRY_W:0] rd_free_i,
    input  logic                    [   NB-1:0] cand_valid_i,
    input  cand_t                   [   NB-1:0] cand_i,
    input  logic                    [   NB-1:0] cand_next_valid_i,
    input  cand_t                   [   NB-1:0] cand_next_i,
    input  logic                    [   NB-1:0] bank_hit_i,
    input  gnt_t                                row_rd_i,
    input  sched_req_t                          row_rd_o,
    input  gnt_t                                col_rd_i,
    input  sched_req_t                          col_rd_o,
    input  row_issue_t                          row_issue_i,
    input  col_issue_t                          col_issue_i,
    input  logic                                fwd_valid_i,
    input  fwd_req_t                            fwd_i,
    input  logic                                fwd_ready_i,
    input  logic                                snoop_valid_i,
    input  dram_addr_t                          snoop_addr_i,
    input  logic                                drain_req_i,
    input  logic                                drain_i,
    input  logic                    [   NR-1:0] rank_pend_i,
    input  logic                                cap_hit_i,
    input  elb_pkg::elb_sched_sts_t             sts_i,
    input  logic                                empty_i,
    input  logic                                flt_wr_timeout_i,
    // Data-buffer model: slot read and free
    input  logic                                slot_free_valid_i,
    input  logic                    [      7:0] slot_free_i,
    // Results
    output int unsigned                         n_pass_o,
    output int unsigned                         n_fail_o,
    output int unsigned                         n_valid_o,
    output int unsigned                         n_retire_o
);
  import elb_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned RN = CFG.rd_pool;
  localparam int unsigned WN = CFG.wr_pool;
  localparam int unsigned NSLOT = CFG.wr_pool;
  localparam int unsigned TS_W = CFG.ts_w;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned NBG = CFG.num_bg;
  localparam int unsigned BPR = elb_pkg::banks_per_rank(CFG);
  localparam int unsigned ROW_W = CFG.row_w;
  localparam int unsigned GHIST = 8;
  localparam int unsigned BHIST = 4;
  // A change of a bank's state shows in its candidate at most 4 cycles after the event cycle,
  // that is in the fourth cycle in which the model holds the new state (doc/units/txn.rst,
  // timing rule 5).
  localparam int unsigned PICK_WIN = 4;
  // Low bits of the insertion stamp that the candidate's age key leaves at 0 (doc/units/txn.rst,
  // "Age key").
  localparam int unsigned AGE_LSB = 4;
  localparam int unsigned MAX_MSG = 40;

  // Dependency kinds of a read.
  localparam int DEP_NONE = 0;
  localparam int DEP_WAIT = 1;
  localparam int DEP_FWD = 2;
  // Fast-path admission of an entry inserted into an empty bank.
  localparam int ADM_NO = 0;
  localparam int ADM_YES = 1;
  localparam int ADM_UNKNOWN = 2;

  // ------------------------------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------------------------------
  int cyc;
  bit r_v[RN];
  int r_ins[RN];
  elb_dram_addr_t r_a[RN];
  int r_port[RN];
  int r_id[RN];
  bit r_same[RN];
  int r_buf[RN];
  bit r_hpc[RN];
  int r_b[RN];
  bit r_fast[RN];
  int r_adm[RN];
  bit r_hit[RN];
  int r_dep[RN];
  int r_depw[RN];
  int r_fslot[RN];
  bit r_fgone[RN];
  int r_hold[RN];
  int r_exp[RN];

  bit w_v[WN];
  int w_ins[WN];
  elb_dram_addr_t w_a[WN];
  int w_port[WN];
  int w_id[WN];
  bit w_same[WN];
  int w_buf[WN];
  bit w_full[WN];
  int w_b[WN];
  bit w_fast[WN];
  int w_adm[WN];
  bit w_hit[WN];
  bit w_urg[WN];
  int w_waw[WN];
  int w_tok[WN];

  bit s_busy[NSLOT];
  int s_tok[NSLOT];
  int s_wcol[NSLOT];

  int mem[int];
  int lastw[int];
  int tok_serial;

  // Per bank: open-row table, last-served source (pool, port, id) and grouping run.
  bit ob_open[NB];
  int ob_row[NB];
  bit ls_v[NB];
  int ls_pool[NB];
  int ls_port[NB];
  int ls_id[NB];
  int run_b[NB];

  // Drain runs: watermark state (history), run counters, hold snapshot.
  bit wm_q;
  bit wm_h[4];
  bit drq_h[4];
  bit drain_prev;
  int run_start;
  int run_wr;
  int run_rdw;
  bit re_norm_prev;
  bit hold_snap[RN];
  bit hold_on;
  bit exp_cap_hit;
  bit oth_prev[NB];  // another source than the last-served one had an eligible entry last cycle
  bit oth_h2[NB];  // ... two cycles before
  bit oth_h3[NB];  // ... three cycles before
  bit drain_now;
  bit re_now;
  bit we_now;
  logic [2:0] g_hist[GHIST];
  longint b_sig[NB][BHIST];

  // Per-cycle derived values (state at the current cycle).
  bit r_el[RN];
  bit w_el[WN];
  bit w_held[WN];
  int exp_pool[NB];  // -1 none, 0 read, 1 write
  int exp_idx[NB];
  int prev_pool[NB];  // the choice of the previous cycle
  int prev_idx[NB];
  int nxt_idx[NB];  // next candidate: the best other entry of the chosen pool
  int prev_nxt[NB];
  int best_r[NB][6];  // per level 0..5, the oldest eligible entry of the bank
  int best_w[NB][6];
  // Top-level guard per bank (doc/units/txn.rst, "Pick"): the run count's lowest and highest
  // value the model allows (a promotion flag undecided in a grant cycle leaves it open); the
  // bank's top level is off when the lowest has reached the limit.
  int t_lo[NB];
  int t_hi[NB];
  bit prev_w_ins;
  elb_dram_addr_t prev_w_addr;
  bit fwd_prev_v;
  bit fwd_prev_x;
  fwd_req_t fwd_prev;
  int fwd_load;
  int tmo_lo[$];
  int tmo_hi[$];
  int tmo_ret[$];
  int tmo_tok[$];

  int unsigned n_msg;
  int unsigned c_cand;
  int unsigned c_pick;
  int unsigned c_fast;
  int unsigned c_rule2;
  int unsigned c_data;
  int unsigned c_fwd;
  int unsigned c_wait;
  int unsigned c_war;
  int unsigned c_waw;
  int unsigned c_tmo;
  int unsigned c_promo;
  int unsigned c_hit;
  int unsigned c_mh;
  int unsigned c_rfull;
  int unsigned c_wfull;
  int unsigned c_res;
  int unsigned c_wmd;
  int unsigned c_drq;
  int unsigned c_opp;
  int unsigned c_hpr;
  int unsigned c_hitr;
  int unsigned c_mh2;
  int unsigned c_grp;
  int unsigned c_capev;
  int unsigned c_tguard;
  int unsigned c_toffp;
  int unsigned c_runs;
  int unsigned c_mwr;
  int unsigned c_rdw;
  int unsigned c_hold;
  int unsigned c_prd;
  int unsigned c_hide;
  int unsigned c_gshow;  // candidates still showing the entry granted in their cycle
  int unsigned c_next;  // next candidates checked
  int unsigned c_next_rate;  // next candidates that named the entry shown after the grant

  // Loaded-field snapshot of the cycle before (the candidate register is loaded at the end of a
  // cycle with that cycle's state; doc/units/txn.rst, "Candidates"): per entry grp and the
  // grouping-cap hide, per write the urgency, per bank the queued row hits (saturated at 3, less
  // a retiring hit; lo without, hi with reads on fwd_o whose write has retired).
  bit sn_grp_r[RN];
  bit sn_grp_w[WN];
  bit sn_gs_r[RN];  // same source and run below the cap (grp without the row-hit term)
  bit sn_gs_w[WN];
  bit sn_hide_r[RN];
  bit sn_hide_w[WN];
  bit sn_urg_w[WN];
  int sn_cnt_lo[NB];
  int sn_cnt_hi[NB];
  bit sn_ok;  // the snapshot was taken in the cycle before
  // Open-row table events per bank: the last cycle with one (fast-path hold, timing rule 3).
  int orev_c[NB];
  // Column grants per bank: the last cycle; the next-entry check of timing rule 2.
  int lastcol_c[NB];
  bit rt_v[NB];
  int rt_g[NB];
  int rt_pool[NB];
  int rt_idx[NB];
  int rt_nx[NB];

  // ------------------------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------------------------
  task automatic fail(input string msg);
    n_fail_o++;
    if (n_msg < MAX_MSG) $display("[%s] ERROR cycle %0d: %s", NAME, cyc, msg);
    if (n_msg == MAX_MSG) $display("[%s] further errors not shown", NAME);
    n_msg++;
  endtask

  task automatic check(input bit ok, input string msg);
    if (ok) n_pass_o++;
    else fail(msg);
  endtask

  function automatic int bank_of(input elb_dram_addr_t a);
    return (int'(a.rank) * NBG + int'(a.bg)) * BPG + int'(a.ba);
  endfunction

  function automatic int akey(input elb_dram_addr_t a);
    return int'(a);
  endfunction

  function automatic int pthr();
    return int'(csr_i.sched.promote_cycles);
  endfunction

  // High priority as the model sees it: promotion is visible for certain two cycles after the
  // threshold (flag at the end of k + T or k + T + 1, visible the cycle after).
  function automatic bit r_hp(input int r);
    return r_hpc[r] || ((pthr() != 0) && (cyc >= r_ins[r] + pthr() + 2));
  endfunction

  // The promotion flag of read r may or may not be visible in this cycle (threshold + 1).
  function automatic bit hp_open(input int r);
    return !r_hpc[r] && (pthr() != 0) && (cyc - r_ins[r] == pthr() + 1);
  endfunction

  function automatic bit w_urgent(input int w);
    return w_urg[w] || ((pthr() != 0) && (cyc >= w_ins[w] + pthr() + 2));
  endfunction

  function automatic bit r_prio(input int r);
    return r_hp(r) || (r_hold[r] >= 0);
  endfunction

  // Some entry of the bank may or may not carry its age flag in cycle cyc - d: the flag of an
  // entry inserted in k is set at the end of k + T or k + T + 1 (doc/units/txn.rst, "Age
  // monitors"), so it is undecided in k + T + 1 only.
  function automatic bit age_flag_open(input int b, input int d);
    if (pthr() == 0) return 1'b0;
    for (int r = 0; r < RN; r++) begin
      if (r_v[r] && r_b[r] == b && !r_hpc[r] && cyc - d - r_ins[r] == pthr() + 1) return 1'b1;
    end
    for (int w = 0; w < WN; w++) begin
      if (w_v[w] && w_b[w] == b && !w_urg[w] && cyc - d - w_ins[w] == pthr() + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Timing rule 2 compares, for a grant in g, N[b] of g and C[b] of g + 1 and g + 2, loaded from
  // the pick results of the states of g - 3, g - 2 and g - 1 ("the pick's W2 of the result the
  // loads of g - 1 and g use, unless ... the pick's order changed"; a promotion or write aging
  // flag set at the end of e orders the pick from e + 4). A flag undecided in one of those three
  // cycles may reorder the bank there without a change of the model's state before g.
  function automatic bit pick_flag_open(input int b);
    return age_flag_open(b, 1) || age_flag_open(b, 2) || age_flag_open(b, 3);
  endfunction

  // Row-hit update of one entry by the commands shown in the current cycle.
  function automatic bit hit_event(input elb_dram_addr_t a, input bit hit);
    bit h;
    h = hit;
    if (row_issue_i.valid && row_issue_i.cs[a.rank]) begin
      case (row_issue_i.cmd)
        ELB_CMD_ACT: begin
          if (row_issue_i.bg == a.bg && row_issue_i.ba == a.ba)
            h = (row_issue_i.a[ROW_W-1:0] == a.row);
        end
        ELB_CMD_PRE: begin
          if (row_issue_i.bg == a.bg && row_issue_i.ba == a.ba) h = 1'b0;
        end
        ELB_CMD_PREA, ELB_CMD_REF, ELB_CMD_SRE: h = 1'b0;
        default: ;
      endcase
    end
    if (col_issue_i.valid && (col_issue_i.cmd == ELB_CMD_RDA || col_issue_i.cmd == ELB_CMD_WRA)
        && col_issue_i.req.addr.rank == a.rank && col_issue_i.req.addr.bg == a.bg
        && col_issue_i.req.addr.ba == a.ba)
      h = 1'b0;
    return h;
  endfunction

  // The column grant of this cycle (col_rd_i) retires its entry.
  function automatic bit col_retire();
    return col_rd_i.valid && (col_rd_i.cmd == ELB_CMD_RD || col_rd_i.cmd == ELB_CMD_RDA
        || col_rd_i.cmd == ELB_CMD_WR || col_rd_i.cmd == ELB_CMD_WRA);
  endfunction

  function automatic bit retiring(input int pool, input int idx);
    return col_retire() && (int'(col_rd_i.write) == pool) && (int'(col_rd_i.entry) == idx);
  endfunction

  // Grouping: on, and the bank's mode (from the run after the grants up to the last cycle).
  function automatic bit grp_on();
    return (csr_i.sched.pick_mode == ELB_PICK_GROUPING) && (csr_i.sched.group_cap != 0);
  endfunction
  function automatic bit capped(input int b);
    return grp_on() && (run_b[b] >= int'(csr_i.sched.group_cap));
  endfunction

  // Same-source bit: in its insertion stage (shown only by the fast path) an entry has no
  // registered bit yet; the design uses the last-served table's answer of that cycle for it.
  function automatic bit same_of(input int pool, input int idx);
    if (pool == 0) begin
      if (r_ins[idx] == cyc - 1) return ls_src(r_b[idx], 0, r_port[idx], r_id[idx]);
      return r_same[idx];
    end
    if (w_ins[idx] == cyc - 1) return ls_src(w_b[idx], 1, w_port[idx], w_id[idx]);
    return w_same[idx];
  endfunction
  function automatic bit hit_of(input int pool, input int idx);
    return (pool == 0) ? r_hit[idx] : w_hit[idx];
  endfunction
  function automatic bit prio_of(input int pool, input int idx);
    return (pool == 0) ? r_prio(idx) : w_urgent(idx);
  endfunction

  // The top level of bank b is off (its guard's run reached ELB_TOP_RUN_BANK), or open.
  function automatic bit top_off(input int b);
    return t_lo[b] >= int'(ELB_TOP_RUN_BANK);
  endfunction
  function automatic bit top_open(input int b);
    return (t_lo[b] < int'(ELB_TOP_RUN_BANK)) && (t_hi[b] >= int'(ELB_TOP_RUN_BANK));
  endfunction

  // Pick level of an eligible entry of bank b (doc/units/txn.rst, "Pick").
  function automatic int level_of(input int pool, input int idx, input int b);
    bit h;
    bit sm;
    if (pool == 0 && r_hpc[idx] && !top_off(b)) return 0;
    if (prio_of(pool, idx)) return 1;
    h  = hit_of(pool, idx);
    sm = same_of(pool, idx);
    if (grp_on() && !capped(b) && h && sm) return 2;
    if (capped(b) && h && !sm) return 2;
    if (capped(b) && !sm) return 3;
    if (h) return 4;
    return 5;
  endfunction

  // The read shown on fwd_o, or -1.
  function automatic int fwd_read();
    for (int r = 0; r < RN; r++) begin
      if (r_v[r] && r_port[r] == int'(fwd_i.port) && r_buf[r] == int'(fwd_i.buf_idx)) return r;
    end
    return -1;
  endfunction

  function automatic bit g_stable(input int from, input int to);
    for (int i = from; i < to; i++) begin
      if (g_hist[i] != g_hist[i+1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit b_stable(input int b);
    for (int i = 0; i < PICK_WIN - 1; i++) begin
      if (b_sig[b][i] != b_sig[b][i+1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The bank's state was stable up to the previous cycle (the cycle of a grant).
  function automatic bit b_stable_prev(input int b);
    for (int i = 1; i < BHIST - 1; i++) begin
      if (b_sig[b][i] != b_sig[b][i+1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string ent_str(input int pool, input int idx);
    if (pool < 0) return "none";
    return $sformatf("%s %0d", (pool != 0) ? "write" : "read", idx);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Eligibility, per-bank FR-FCFS choice and stability signatures of the current state
  // ------------------------------------------------------------------------------------------
  // Eligibility excludes the entry that the column grant of this cycle retires.
  function automatic void derive();
    longint h[NB];
    for (int w = 0; w < WN; w++) w_held[w] = 1'b0;
    for (int r = 0; r < RN; r++) if (r_v[r] && r_hold[r] >= 0) w_held[r_hold[r]] = 1'b1;
    re_now = 1'b0;
    we_now = 1'b0;
    for (int b = 0; b < NB; b++) begin
      for (int c = 0; c < 6; c++) begin
        best_r[b][c] = -1;
        best_w[b][c] = -1;
      end
      h[b] = 64'd1469598103934665603;
      h[b] = (h[b] ^ longint'({run_b[b], ls_v[b], ls_pool[b][0], 8'(ls_port[b]), 16'(ls_id[b])})) *
          64'd1099511628211;
      h[b] = (h[b] ^ longint'({8'(t_lo[b]), 8'(t_hi[b])})) * 64'd1099511628211;
    end
    for (int r = 0; r < RN; r++) begin
      int b;
      int lv;
      r_el[r] = r_v[r] && !(r_ins[r] == cyc - 1 && !r_fast[r]) && (r_dep[r] == DEP_NONE) &&
          !retiring(0, r);
      if (!r_v[r]) continue;
      b = r_b[r];
      if (r_el[r]) begin
        re_now = 1'b1;
        lv = level_of(0, r, b);
        if (best_r[b][lv] < 0 || r_ins[r] < r_ins[best_r[b][lv]]) best_r[b][lv] = r;
      end
      h[b] = (h[b] ^ longint'({r, r_el[r], r_prio(r), r_hp(r), r_hit[r], r_same[r], r_dep[r][1:0],
                               r_fgone[r], 1'b0})) * 64'd1099511628211;
    end
    for (int w = 0; w < WN; w++) begin
      int b;
      int lv;
      w_el[w] = w_v[w] && !(w_ins[w] == cyc - 1 && !w_fast[w]) && (w_waw[w] < 0) && !w_held[w] &&
          !retiring(1, w);
      if (!w_v[w]) continue;
      b = w_b[w];
      if (w_el[w]) begin
        we_now = 1'b1;
        lv = level_of(1, w, b);
        if (best_w[b][lv] < 0 || w_ins[w] < w_ins[best_w[b][lv]]) best_w[b][lv] = w;
      end
      h[b] = (h[b] ^ longint'({w, w_el[w], w_urgent(w), w_hit[w], w_same[w], w_held[w], 1'b1})) *
          64'd1099511628211;
    end
    drain_now = drain_i;
    for (int b = 0; b < NB; b++) begin
      int pr;
      int pw;
      bit prio_r;
      bit top_r;
      pr = -1;
      pw = -1;
      for (int c = 5; c >= 0; c--) begin
        if (best_r[b][c] >= 0) pr = best_r[b][c];
        if (best_w[b][c] >= 0) pw = best_w[b][c];
      end
      // Level 0 holds reads only; an urgent write is at level 1 of its pool.
      top_r = (best_r[b][0] >= 0);
      prio_r = (best_r[b][0] >= 0) || (best_r[b][1] >= 0);
      prev_pool[b] = exp_pool[b];
      prev_idx[b] = exp_idx[b];
      prev_nxt[b] = nxt_idx[b];
      exp_pool[b] = -1;
      exp_idx[b] = -1;
      if (!drain_now) begin
        if (top_r) begin
          exp_pool[b] = 0;
          exp_idx[b]  = pr;
        end else if (best_w[b][1] >= 0) begin
          exp_pool[b] = 1;
          exp_idx[b]  = pw;
        end else if (pr >= 0) begin
          exp_pool[b] = 0;
          exp_idx[b]  = pr;
        end else if (pw >= 0 && !re_now) begin
          exp_pool[b] = 1;
          exp_idx[b]  = pw;
        end
      end else begin
        if (top_r) begin
          exp_pool[b] = 0;
          exp_idx[b]  = pr;
        end else if (best_w[b][1] >= 0) begin
          exp_pool[b] = 1;
          exp_idx[b]  = pw;
        end else if (prio_r) begin
          exp_pool[b] = 0;
          exp_idx[b]  = pr;
        end else if (pw >= 0) begin
          exp_pool[b] = 1;
          exp_idx[b]  = pw;
        end else if (pr >= 0 && !we_now) begin
          exp_pool[b] = 0;
          exp_idx[b]  = pr;
        end
      end
      // Next candidate: the best other eligible entry of the chosen pool, with the look-ahead of
      // one grant in grouping mode.
      nxt_idx[b] = (exp_pool[b] >= 0) ? next_cand(exp_pool[b], b, exp_idx[b]) : -1;
      h[b] = (h[b] ^ longint'({exp_pool[b], exp_idx[b]})) * 64'd1099511628211;
      for (int i = BHIST - 1; i > 0; i--) b_sig[b][i] = b_sig[b][i-1];
      b_sig[b][0] = h[b];
    end
    for (int i = GHIST - 1; i > 0; i--) g_hist[i] = g_hist[i-1];
    g_hist[0][0] = drain_now;
    g_hist[0][1] = re_now;
    g_hist[0][2] = we_now;
  endfunction

  // Next entry W2 of bank b when W1 is entry w1 of the pool: the second entry of the bank in the
  // pick order, with no look-ahead over the grouping state (doc/units/txn.rst, "Pick", "Next
  // entry W2").
  function automatic int next_cand(input int pool, input int b, input int w1);
    return next_best(pool, b, w1);
  endfunction

  // The best eligible entry of a pool in bank b by the pick levels, other than skip; -1 if none.
  function automatic int next_best(input int pool, input int b, input int skip);
    int best;
    int best_lv;
    best = -1;
    best_lv = 6;
    for (int i = 0; i < ((pool == 0) ? RN : WN); i++) begin
      int lv;
      bit el;
      int bi;
      int ins;
      el  = (pool == 0) ? r_el[i] : w_el[i];
      bi  = (pool == 0) ? r_b[i] : w_b[i];
      ins = (pool == 0) ? r_ins[i] : w_ins[i];
      if (!el || bi != b || i == skip) continue;
      lv = level_of(pool, i, b);
      if (lv < best_lv || (lv == best_lv && ins < ((pool == 0) ? r_ins[best] : w_ins[best]))) begin
        best = i;
        best_lv = lv;
      end
    end
    return best;
  endfunction

  // Another queued request of the bank (either pool, not in forwarding mode, not the shown one
  // and not the one retired in this cycle) hits the open row.
  function automatic bit more_hits_of(input int b, input int pool, input int idx);
    for (int r = 0; r < RN; r++) begin
      if (r_v[r] && r_b[r] == b && r_hit[r] && r_dep[r] != DEP_FWD && !(pool == 0 && r == idx) &&
          !retiring(
              0, r
          ))
        return 1'b1;
    end
    for (int w = 0; w < WN; w++) begin
      if (w_v[w] && w_b[w] == b && w_hit[w] && !(pool == 1 && w == idx) && !retiring(1, w))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read of bank b other than the shown one hits the row and is on fwd_o after its write
  // retired (in forwarding mode until its transfer).
  function automatic bit fgone_hit(input int b, input int pool, input int idx);
    for (int r = 0; r < RN; r++) begin
      if (r_v[r] && r_b[r] == b && r_hit[r] && r_dep[r] == DEP_FWD && r_fgone[r] &&
          !(pool == 0 && r == idx))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Another source than the bank's last-served one has an eligible entry of the pool in bank b.
  function automatic bit other_src_eligible(input int pool, input int b);
    if (pool == 0) begin
      for (int r = 0; r < RN; r++) if (r_el[r] && r_b[r] == b && !same_of(0, r)) return 1'b1;
    end else begin
      for (int w = 0; w < WN; w++) if (w_el[w] && w_b[w] == b && !same_of(1, w)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Model state after a pick mismatch, with +TXN_DEBUG only (first few mismatches).
  int unsigned n_dump;
  function automatic void dump_state();
    if (!$test$plusargs("TXN_DEBUG") || n_dump >= 6) return;
    n_dump++;
    $display("[%s]   cycle %0d: drain %0d (wm %0d req %0d) RE %0d WE %0d hist %p", NAME, cyc,
             drain_now, wm_q, drain_req_i, re_now, we_now, g_hist);
    for (int r = 0; r < RN; r++) begin
      if (!r_v[r]) continue;
      $display("[%s]   read %0d: bank %0d ins %0d el %0d fast %0d dep %0d/%0d hp %0d hit %0d \
hold %0d",
               NAME, r, r_b[r], r_ins[r], r_el[r], r_fast[r], r_dep[r], r_depw[r], r_hp(r),
               r_hit[r], r_hold[r]);
    end
    for (int w = 0; w < WN; w++) begin
      if (!w_v[w]) continue;
      $display("[%s]   write %0d: bank %0d ins %0d el %0d fast %0d urg %0d waw %0d held %0d \
hit %0d", NAME,
               w, w_b[w], w_ins[w], w_el[w], w_fast[w], w_urgent(w), w_waw[w], w_held[w], w_hit[w]);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------------------------------
  task automatic model_reset();
    cyc = 0;
    for (int r = 0; r < RN; r++) begin
      r_v[r] = 1'b0;
      r_hold[r] = -1;
      r_dep[r] = DEP_NONE;
    end
    for (int w = 0; w < WN; w++) begin
      w_v[w]   = 1'b0;
      w_waw[w] = -1;
    end
    for (int r = 0; r < RN; r++) hold_snap[r] = 1'b0;
    hold_on = 1'b0;
    drain_prev = 1'b0;
    run_start = -1;
    run_wr = 0;
    run_rdw = 0;
    re_norm_prev = 1'b0;
    exp_cap_hit = 1'b0;
    for (int i = 0; i < 4; i++) begin
      wm_h[i]  = 1'b0;
      drq_h[i] = 1'b0;
    end
    for (int s = 0; s < NSLOT; s++) begin
      s_busy[s] = 1'b0;
      s_wcol[s] = -1;
      s_tok[s]  = 0;
    end
    // Writes lost in the reset never reached DRAM: the address history is the DRAM image.
    lastw = mem;
    wm_q  = 1'b0;
    for (int i = 0; i < GHIST; i++) g_hist[i] = 3'b000;
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < BHIST; i++) b_sig[b][i] = longint'(i);
      exp_pool[b]  = -1;
      exp_idx[b]   = -1;
      nxt_idx[b]   = -1;
      prev_nxt[b]  = -1;
      ob_open[b]   = 1'b0;
      ob_row[b]    = 0;
      ls_v[b]      = 1'b0;
      ls_pool[b]   = 0;
      ls_port[b]   = 0;
      ls_id[b]     = 0;
      run_b[b]     = 0;
      t_lo[b]      = 0;
      t_hi[b]      = 0;
      orev_c[b]    = -100;
      lastcol_c[b] = -100;
      rt_v[b]      = 1'b0;
    end
    sn_ok = 1'b0;
    prev_w_ins = 1'b0;
    fwd_prev_v = 1'b0;
    fwd_prev_x = 1'b0;
    fwd_load = -1;
    tmo_lo.delete();
    tmo_hi.delete();
    tmo_ret.delete();
    tmo_tok.delete();
  endtask

  initial begin
    n_pass_o = 0;
    n_fail_o = 0;
    n_msg = 0;
    n_dump = 0;
    tok_serial = 0;
    n_retire_o = 0;
    {c_cand, c_pick, c_fast, c_rule2, c_data, c_fwd, c_wait, c_war, c_waw} = '0;
    {c_tmo, c_promo, c_hit, c_mh} = '0;
    {c_rfull, c_wfull, c_res} = '0;
    {c_wmd, c_drq, c_opp, c_hpr, c_hitr, c_mh2} = '0;
    {c_grp, c_capev, c_runs, c_mwr, c_rdw, c_hold, c_prd, c_hide} = '0;
    {c_tguard, c_toffp} = '0;
    c_gshow = 0;
    c_next = 0;
    c_next_rate = 0;
    model_reset();
  end

  // ------------------------------------------------------------------------------------------
  // Per-cycle checks
  // ------------------------------------------------------------------------------------------
  task automatic check_counts();
    int nr;
    int nw;
    nr = 0;
    nw = 0;
    for (int r = 0; r < RN; r++) nr += int'(r_v[r]);
    for (int w = 0; w < WN; w++) nw += int'(w_v[w]);
    n_valid_o = nr + nw;
    check(int'(rd_free_i) == RN - nr, $sformatf("rd_free_o %0d, expected %0d", rd_free_i, RN - nr));
    check(ins_rd_ready_i == (nr < RN), $sformatf(
          "ins_rd_ready_o %0d with %0d reads", ins_rd_ready_i, nr));
    check(ins_wr_ready_i == (nw < WN), $sformatf(
          "ins_wr_ready_o %0d with %0d writes", ins_wr_ready_i, nw));
    check(empty_i == (nr + nw == 0), $sformatf("empty_o %0d with %0d entries", empty_i, nr + nw));
    // Pool capacity: every entry usable; the arbiter side keeps the read reserve for high class.
    if (nr == RN) c_rfull++;
    if (nw == WN) c_wfull++;
    if (ins_rd_valid_i && ins_rd_ready_i) begin
      bit hi;
      hi = (ins_rd_i.cls == ELB_CLS_HIGH) || (ins_rd_i.cls == elb_qos_cls_e'(2'd3));
      if (!hi) begin
        check(RN - nr > int'(csr_i.port.rd_hp_reserve), $sformatf(
              "read of class %0d inserted with %0d free entries, reserve %0d",
              ins_rd_i.cls,
              RN - nr,
              csr_i.port.rd_hp_reserve
              ));
      end else if (RN - nr <= int'(csr_i.port.rd_hp_reserve)) begin
        c_res++;
      end
    end
    check(snoop_valid_i == prev_w_ins, $sformatf(
          "snoop_valid_o %0d, write inserted last cycle %0d", snoop_valid_i, prev_w_ins));
    if (snoop_valid_i && prev_w_ins)
      check(snoop_addr_i == prev_w_addr, $sformatf(
            "snoop_addr_o %h, expected %h", snoop_addr_i, prev_w_addr));
  endtask

  task automatic check_bank_hit();
    for (int b = 0; b < NB; b++) begin
      bit must;
      bit may;
      must = 1'b0;
      may  = 1'b0;
      for (int r = 0; r < RN; r++) begin
        if (!r_v[r] || r_b[r] != b || r_ins[r] > cyc - 2 || !r_hit[r]) continue;
        if (r_dep[r] != DEP_FWD) must = 1'b1;
        else if (r_fgone[r]) may = 1'b1;
      end
      for (int w = 0; w < WN; w++) begin
        if (w_v[w] && w_b[w] == b && w_ins[w] <= cyc - 2 && w_hit[w]) must = 1'b1;
      end
      if (must || !may) begin
        check(bank_hit_i[b] == must, $sformatf(
              "bank_hit_o[%0d] %0d, expected %0d", b, bank_hit_i[b], must));
        c_hit++;
      end
    end
  endtask

  task automatic check_timeout();
    int tw;
    int m;
    tw = int'(csr_i.port.wr_timeout);
    m  = -1;
    if (flt_wr_timeout_i) begin
      for (int i = 0; i < tmo_lo.size(); i++) begin
        if (tmo_lo[i] <= cyc && cyc <= tmo_hi[i] && tmo_ret[i] >= cyc - 1 &&
            (m < 0 || tmo_hi[i] < tmo_hi[m]))
          m = i;
      end
      check(m >= 0, "flt_wr_timeout_o pulse without a write at its timeout");
      if (m >= 0) begin
        c_tmo++;
        tmo_hi[m] = -1;
      end
    end
    for (int i = tmo_lo.size() - 1; i >= 0; i--) begin
      if (tmo_hi[i] == cyc) begin
        check(tmo_ret[i] < tmo_lo[i], $sformatf(
              "no flt_wr_timeout_o pulse for write token %0d", tmo_tok[i]));
      end
      if (tmo_hi[i] <= cyc) begin
        tmo_lo.delete(i);
        tmo_hi.delete(i);
        tmo_ret.delete(i);
        tmo_tok.delete(i);
      end
    end
    if (tw == 0) begin
      check(!flt_wr_timeout_i, "flt_wr_timeout_o with the timeout off");
    end
  endtask

  task automatic check_candidates();
    for (int b = 0; b < NB; b++) begin
      cand_t c;
      int idx;
      int pool;
      int age;
      bit ins_stage;
      bit fast_load;
      bit exp_hit;
      bit exp_hp;
      int key;
      if (!cand_valid_i[b]) continue;
      c = cand_i[b];
      idx = int'(c.entry);
      pool = int'(c.write);
      c_cand++;
      // Timing rule 1: in the cycle of its column grant the candidate may still show the granted
      // entry (the bank machine ignores it); from the next cycle it never does.
      if (retiring(pool, idx)) begin
        c_gshow++;
        continue;
      end
      if ((pool == 0) ? (idx >= RN || !r_v[idx]) : (idx >= WN || !w_v[idx])) begin
        fail($sformatf("bank %0d shows %s, which is not in the pool", b, ent_str(pool, idx)));
        continue;
      end
      age = cyc - ((pool == 0) ? r_ins[idx] : w_ins[idx]);
      ins_stage = (age == 1);
      // Fast-path load (k + 1) or hold (k + 2, k + 3) of an entry inserted into an empty bank.
      fast_load = (age >= 1) && (age <= 3) && ((pool == 0) ? (r_fast[idx] && r_adm[idx] != ADM_NO)
                                                           : (w_fast[idx] && w_adm[idx] != ADM_NO));
      key = ((pool == 0) ? r_ins[idx] : w_ins[idx]) & ~((1 << AGE_LSB) - 1);
      check(((pool == 0) ? r_b[idx] : w_b[idx]) == b && c.ts == TS_W'(key), $sformatf(
            "bank %0d %s: bank %0d, age key %0h, model %0h (insertion stamp %0h, low %0d bits 0)",
            b,
            ent_str(
                pool, idx
            ),
            (pool == 0) ? r_b[idx] : w_b[idx],
            c.ts,
            TS_W'(key),
            TS_W'((pool == 0) ? r_ins[idx] : w_ins[idx]),
            AGE_LSB
            ));
      // row_hit: the entry's bit after the events of the load cycle (its value now); for the
      // fast path the open-row table's answer after the events of the insertion cycle, kept by
      // the hold (an open-row event of the bank hides the held candidate instead).
      if (ins_stage) begin
        automatic elb_dram_addr_t a = (pool == 0) ? r_a[idx] : w_a[idx];
        exp_hit = ob_open[b] && (ob_row[b] == int'(a.row));
      end else begin
        exp_hit = hit_of(pool, idx);
      end
      check(c.row_hit == exp_hit, $sformatf(
            "bank %0d %s row_hit %0d, model %0d", b, ent_str(pool, idx), c.row_hit, exp_hit));
      c_hit++;
      // more_hits and grp: 0 for a fast-path load; else from the state of the load cycle (the
      // bank's queued row hits, saturated at 3, less a retiring hit, exceed the entry's own
      // row_hit; grp = row hit, same source and mode run).
      if (fast_load || !sn_ok) begin
        if (fast_load) begin
          check(!c.more_hits && !c.grp, $sformatf(
                "bank %0d %s fast-path candidate with more_hits %0d grp %0d",
                b,
                ent_str(
                    pool, idx
                ),
                c.more_hits,
                c.grp
                ));
        end
      end else begin
        automatic bit m_lo = (sn_cnt_lo[b] > int'(c.row_hit));
        automatic bit m_hi = (sn_cnt_hi[b] > int'(c.row_hit));
        automatic bit eg = (pool == 0) ? sn_grp_r[idx] : sn_grp_w[idx];
        // grp's row-hit term read as the loaded row_hit field (after the load cycle's events).
        automatic bit eg2 = ((pool == 0) ? sn_gs_r[idx] : sn_gs_w[idx]) && c.row_hit;
        check(c.more_hits == m_lo || c.more_hits == m_hi, $sformatf(
              "bank %0d %s more_hits %0d, model %0d (queued row hits at the load %0d)",
              b,
              ent_str(
                  pool, idx
              ),
              c.more_hits,
              m_lo,
              sn_cnt_lo[b]
              ));
        if (!(c.more_hits == m_lo || c.more_hits == m_hi)) dump_state();
        c_mh++;
        check(c.grp == eg || c.grp == eg2, $sformatf(
              "bank %0d %s grp %0d, model %0d at the load (run %0d%s%s)",
              b,
              ent_str(
                  pool, idx
              ),
              c.grp,
              eg,
              run_b[b],
              (lastcol_c[b] == cyc - 1) ? "; column grant of the bank in the load cycle" : "",
              (orev_c[b] == cyc - 1) ? "; open-row event of the bank in the load cycle" : ""
              ));
        if (c.grp) c_grp++;
      end
      // top: the read's class at insertion (HIGH or REG), 0 for a write.
      check(c.top == ((pool == 0) && r_hpc[idx]), $sformatf(
            "bank %0d %s top %0d, class high %0d",
            b,
            ent_str(
                pool, idx
            ),
            c.top,
            (pool == 0) && r_hpc[idx]
            ));
      if (pool == 0) begin
        check(r_dep[idx] == DEP_NONE, $sformatf("bank %0d shows read %0d with a RAW dependency \
(kind %0d on write %0d)", b, idx, r_dep[idx], r_depw[idx]));
        // hp: the class, or the promotion flag, which reaches cand.hp in the second cycle after
        // it is set (doc/units/txn.rst, "Age monitors").
        if (c.hp && !r_hpc[idx]) begin
          check(!fast_load && (pthr() != 0) && (age >= pthr() + 2), $sformatf(
                "bank %0d read %0d hp at age %0d (threshold %0d)", b, idx, age, pthr()));
          c_promo++;
        end
        if (!c.hp) begin
          check(!r_hpc[idx] && !((pthr() != 0) && (age >= pthr() + 3)), $sformatf(
                "bank %0d read %0d not hp at age %0d (class high %0d, threshold %0d)",
                b,
                idx,
                age,
                r_hpc[idx],
                pthr()
                ));
        end
        if (age < 5) begin
          check(r_fast[idx] && (age >= 1) && (age == 4 || r_adm[idx] != ADM_NO), $sformatf(
                "bank %0d shows read %0d %0d cycles after its insertion (empty bank %0d)",
                b,
                idx,
                age,
                r_fast[idx]
                ));
        end
      end else begin
        check(w_waw[idx] < 0 && !w_held[idx], $sformatf(
              "bank %0d shows write %0d with WAW dependency %0d or WAR hold %0d",
              b,
              idx,
              w_waw[idx],
              w_held[idx]
              ));
        // hp of a write: 0 for a fast-path load, else the urgency of the load cycle.
        exp_hp = fast_load ? 1'b0 : (sn_ok ? sn_urg_w[idx] : w_urgent(idx));
        if (c.hp != exp_hp && !(c.hp && !fast_load && pthr() != 0 && age >= pthr() + 2)) begin
          fail($sformatf(
               "bank %0d write %0d hp %0d, model urgent %0d at the load (age %0d)",
               b,
               idx,
               c.hp,
               exp_hp,
               age
               ));
        end
        if (age < 5) begin
          check(w_fast[idx] && (age >= 1) && (age == 4 || w_adm[idx] != ADM_NO), $sformatf(
                "bank %0d shows write %0d %0d cycles after its insertion (empty bank %0d)",
                b,
                idx,
                age,
                w_fast[idx]
                ));
        end
      end
      // Grouping cap (timing rule 6), decided at the load from the state of the load cycle.
      if (!fast_load && sn_ok && ((pool == 0) ? sn_hide_r[idx] : sn_hide_w[idx])) begin
        fail($sformatf(
             "bank %0d shows %s against the grouping cap %0d (run %0d at the load)",
             b,
             ent_str(
                 pool, idx
             ),
             csr_i.sched.group_cap,
             run_b[b]
             ));
      end
    end
  endtask

  // Next candidate N[b] (doc/units/txn.rst, "Candidates", "Next candidate"): valid only with
  // C[b], of C[b]'s pool, never C[b]'s entry, a valid entry of the bank (or the entry granted in
  // this cycle), eligible, its age key; invalid while C[b] shows a fast-path load or hold. Its
  // more_hits and grp are not checked here.
  task automatic check_next();
    for (int b = 0; b < NB; b++) begin
      cand_t c;
      cand_t n;
      int idx;
      int pool;
      int key;
      int cage;
      bit cfast;
      if (!cand_next_valid_i[b]) continue;
      c = cand_i[b];
      n = cand_next_i[b];
      idx = int'(n.entry);
      pool = int'(n.write);
      c_next++;
      if (!cand_valid_i[b]) begin
        fail($sformatf("bank %0d: next candidate %s without a candidate", b, ent_str(pool, idx)));
        continue;
      end
      check(n.write == c.write && n.entry != c.entry, $sformatf(
            "bank %0d: next candidate %s beside candidate %s",
            b,
            ent_str(
                pool, idx
            ),
            ent_str(
                int'(c.write), int'(c.entry)
            )
            ));
      if (retiring(pool, idx)) continue;
      if ((pool == 0) ? (idx >= RN || !r_v[idx]) : (idx >= WN || !w_v[idx])) begin
        fail($sformatf("bank %0d next candidate %s is not in the pool", b, ent_str(pool, idx)));
        continue;
      end
      // The next candidate carries the candidate's age key (doc/units/txn.rst, "Next candidate").
      key = int'(c.ts);
      check(((pool == 0) ? r_b[idx] : w_b[idx]) == b && n.ts == TS_W'(key), $sformatf(
            "bank %0d next candidate %s: bank %0d, age key %0h, candidate's %0h",
            b,
            ent_str(
                pool, idx
            ),
            (pool == 0) ? r_b[idx] : w_b[idx],
            n.ts,
            TS_W'(key)
            ));
      // Its hp and top are the candidate's too (doc/units/txn.rst, "Next candidate": loaded with
      // the age key, not extracted for N).
      check(n.hp == c.hp && n.top == c.top, $sformatf(
            "bank %0d next candidate %s: hp %0d top %0d, candidate's hp %0d top %0d",
            b,
            ent_str(
                pool, idx
            ),
            n.hp,
            n.top,
            c.hp,
            c.top
            ));
      if (pool == 0) begin
        check(r_dep[idx] == DEP_NONE, $sformatf(
              "bank %0d next candidate read %0d with a RAW dependency", b, idx));
      end else begin
        check(w_waw[idx] < 0 && !w_held[idx], $sformatf(
              "bank %0d next candidate write %0d with a WAW dependency or WAR hold", b, idx));
      end
      if ((int'(c.write) == 0) ? (int'(c.entry) < RN && r_v[c.entry]) :
          (int'(c.entry) < WN && w_v[c.entry])) begin
        cage = cyc - ((int'(c.write) == 0) ? r_ins[c.entry] : w_ins[c.entry]);
        cfast = (cage >= 1) && (cage <= 3) && ((int'(c.write) == 0) ?
            (r_fast[c.entry] && r_adm[c.entry] != ADM_NO) :
            (w_fast[c.entry] && w_adm[c.entry] != ADM_NO));
        check(!cfast, $sformatf(
              "bank %0d: next candidate %s during the fast-path load or hold of %s",
              b,
              ent_str(
                  pool, idx
              ),
              ent_str(
                  int'(c.write), int'(c.entry)
              )
              ));
      end
    end
  endtask

  // Snapshot of the loaded fields for the check of the next cycle (state of this cycle).
  task automatic snapshot();
    for (int b = 0; b < NB; b++) begin
      sn_cnt_lo[b] = 0;
      sn_cnt_hi[b] = 0;
    end
    for (int r = 0; r < RN; r++) begin
      sn_gs_r[r]   = 1'b0;
      sn_grp_r[r]  = 1'b0;
      sn_hide_r[r] = 1'b0;
      if (!r_v[r]) continue;
      if (r_hit[r] && r_dep[r] != DEP_FWD) sn_cnt_lo[r_b[r]]++;
      if (r_hit[r] && (r_dep[r] != DEP_FWD || r_fgone[r])) sn_cnt_hi[r_b[r]]++;
      sn_gs_r[r]   = grp_on() && !capped(r_b[r]) && same_of(0, r);
      sn_grp_r[r]  = sn_gs_r[r] && r_hit[r];
      sn_hide_r[r] = must_hide(r_b[r], 0, r);
    end
    for (int w = 0; w < WN; w++) begin
      sn_gs_w[w]   = 1'b0;
      sn_grp_w[w]  = 1'b0;
      sn_hide_w[w] = 1'b0;
      sn_urg_w[w]  = 1'b0;
      if (!w_v[w]) continue;
      if (w_hit[w]) begin
        sn_cnt_lo[w_b[w]]++;
        sn_cnt_hi[w_b[w]]++;
      end
      sn_gs_w[w]   = grp_on() && !capped(w_b[w]) && same_of(1, w);
      sn_grp_w[w]  = sn_gs_w[w] && w_hit[w];
      sn_hide_w[w] = must_hide(w_b[w], 1, w);
      sn_urg_w[w]  = w_urgent(w);
    end
    for (int b = 0; b < NB; b++) begin
      if (sn_cnt_lo[b] > 3) sn_cnt_lo[b] = 3;
      if (sn_cnt_hi[b] > 3) sn_cnt_hi[b] = 3;
    end
    if (col_retire()) begin
      automatic int cb = int'(col_rd_i.bank);
      automatic
      bit
      rh = (int'(col_rd_i.write) == 0) ?
          (int'(col_rd_i.entry) < RN && r_hit[col_rd_i.entry]) :
          (int'(col_rd_i.entry) < WN && w_hit[col_rd_i.entry]);
      if (rh && cb < NB) begin
        if (sn_cnt_lo[cb] > 0) sn_cnt_lo[cb]--;
        if (sn_cnt_hi[cb] > 0) sn_cnt_hi[cb]--;
      end
    end
    sn_ok = 1'b1;
  endtask

  // Timing rule 6: entry idx of the pool, if loaded into bank b's candidate register at the end
  // of this cycle, is to be hidden.
  function automatic bit must_hide(input int b, input int pool, input int idx);
    int cap;
    cap = int'(csr_i.sched.group_cap);
    if (!grp_on() || prio_of(pool, idx)) return 1'b0;
    if (!(col_retire() && int'(col_rd_i.bank) == b)) begin
      return ls_v[b] && same_of(pool, idx) && other_src_eligible(pool, b) && capped(b);
    end
    if (src_is_last(b)) begin
      // The grant continues the run: the run counted after it.
      return same_of(pool, idx) && other_src_eligible(pool, b) && (run_b[b] + 1 >= cap);
    end
    // A grant of another source G with a cap of 1: the entry is hidden when it is not of the
    // bank's last-served source before the grant (it may be of G; doc/units/txn.rst, timing
    // rule 6, third case).
    if (cap != 1) return 1'b0;
    return !same_of(pool, idx);
  endfunction

  // Entry idx of the pool has the source of this cycle's column grant.
  function automatic bit is_grant_src(input int pool, input int idx);
    if (pool != int'(col_rd_i.write)) return 1'b0;
    if (pool == 0) return r_port[idx] == grant_port() && r_id[idx] == grant_id();
    return w_port[idx] == grant_port() && w_id[idx] == grant_id();
  endfunction

  // The column grant of this cycle is of the bank's last-served source.
  function automatic bit src_is_last(input int b);
    int pool;
    int idx;
    pool = int'(col_rd_i.write);
    idx  = int'(col_rd_i.entry);
    if (!ls_v[b] || ls_pool[b] != pool) return 1'b0;
    if (pool == 0) return idx < RN && r_port[idx] == ls_port[b] && r_id[idx] == ls_id[b];
    return idx < WN && w_port[idx] == ls_port[b] && w_id[idx] == ls_id[b];
  endfunction

  // Stable inputs: the candidate is the model's choice (pick levels, read/write rules).
  task automatic check_pick();
    if (cyc < int'(GHIST) + 2 || !g_stable(0, 6)) return;
    for (int b = 0; b < NB; b++) begin
      if (!b_stable(b)) continue;
      // The model leaves the bank's top level open (an undecided age flag in a guarded grant).
      if (top_open(b)) continue;
      // In the grant cycle and the two after it the register shows the granted entry or W2
      // (timing rules 1 and 2), checked by check_timing.
      if (col_retire() && int'(col_rd_i.bank) == b) continue;
      if (cyc - lastcol_c[b] <= 2) continue;
      c_pick++;
      if (top_off(b)) c_toffp++;
      if (exp_pool[b] < 0) begin
        check(!cand_valid_i[b], $sformatf(
              "bank %0d shows %s, model expects none",
              b,
              ent_str(
                  int'(cand_i[b].write), int'(cand_i[b].entry)
              )
              ));
        if (cand_valid_i[b]) dump_state();
        continue;
      end
      if (!cand_valid_i[b] || int'(cand_i[b].write) != exp_pool[b] ||
          int'(cand_i[b].entry) != exp_idx[b]) begin
        fail($sformatf(
             "bank %0d pick: shows %s, model expects %s (drain %0d RE %0d WE %0d run %0d \
cap %0d mode %0d)",
             b,
             cand_valid_i[b] ? ent_str(
                 int'(cand_i[b].write), int'(cand_i[b].entry)
             ) : "none",
             ent_str(
                 exp_pool[b], exp_idx[b]
             ),
             drain_now,
             re_now,
             we_now,
             run_b[b],
             csr_i.sched.group_cap,
             csr_i.sched.pick_mode
             ));
        dump_state();
        continue;
      end
      n_pass_o++;
      // Which rule decided, for the report: a write shown over an eligible read of the bank in a
      // drain run (by the watermark or a drain request), an opportunistic write, a priority read
      // or a row-hit or grouping read shown over an older eligible read of the bank.
      if (exp_pool[b] == 1 && best_r[b][5] >= 0 && drain_now && !drain_req_i) c_wmd++;
      if (exp_pool[b] == 1 && drain_req_i && drain_now) c_drq++;
      if (exp_pool[b] == 1 && !drain_now && !w_urgent(exp_idx[b])) c_opp++;
      if (exp_pool[b] == 0) begin
        int oldest;
        oldest = -1;
        for (int r = 0; r < RN; r++) begin
          if (r_el[r] && r_b[r] == b && (oldest < 0 || r_ins[r] < r_ins[oldest])) oldest = r;
        end
        if (oldest != exp_idx[b]) begin
          if (r_prio(exp_idx[b])) c_hpr++;
          else c_hitr++;
        end
      end
    end
  endtask

  // Fast path of entries inserted one and two cycles ago, and the supply rule in the cycle of a
  // column grant.
  task automatic check_timing();
    for (int r = 0; r < RN; r++) begin
      int b;
      if (!r_v[r] || !r_fast[r] || r_adm[r] == ADM_UNKNOWN) continue;
      b = r_b[r];
      if (r_ins[r] == cyc - 1) begin
        c_fast++;
        if (r_adm[r] == ADM_YES) begin
          check(
              cand_valid_i[b] && !cand_i[b].write && int'(cand_i[b].entry) == r &&
                !cand_i[b].more_hits,
              $sformatf(
              "fast path: read %0d inserted into empty bank %0d is not its candidate", r, b));
        end else begin
          check(!(cand_valid_i[b] && !cand_i[b].write && int'(cand_i[b].entry) == r), $sformatf(
                "fast path: read %0d shown in bank %0d against the read/write rule", r, b));
        end
      end else if ((r_ins[r] == cyc - 2 || r_ins[r] == cyc - 3) && r_adm[r] == ADM_YES && !retiring(
              0, r
          )) begin
        // Fast-path hold in k + 2 and k + 3, hidden after an open-row event of the bank in
        // k + 1 or k + 2 (timing rule 3).
        c_fast++;
        if (orev_c[b] >= r_ins[r] + 1) begin
          check(!cand_valid_i[b], $sformatf(
                "fast path: read %0d held in bank %0d after an open-row event in cycle %0d",
                r,
                b,
                orev_c[b]
                ));
        end else begin
          check(cand_valid_i[b] && !cand_i[b].write && int'(cand_i[b].entry) == r, $sformatf(
                "fast path: read %0d is not kept as bank %0d candidate in k + %0d",
                r,
                b,
                cyc - r_ins[r]
                ));
        end
      end
    end
    for (int w = 0; w < WN; w++) begin
      int b;
      if (!w_v[w] || !w_fast[w] || w_adm[w] == ADM_UNKNOWN) continue;
      b = w_b[w];
      if (w_ins[w] == cyc - 1) begin
        c_fast++;
        if (w_adm[w] == ADM_YES) begin
          check(
              cand_valid_i[b] && cand_i[b].write && int'(cand_i[b].entry) == w &&
                !cand_i[b].more_hits,
              $sformatf(
              "fast path: write %0d inserted into empty bank %0d is not its candidate (shows %s)",
              w,
              b,
              cand_valid_i[b] ? ent_str(
                  int'(cand_i[b].write), int'(cand_i[b].entry)
              ) : "none"
              ));
          if (!(cand_valid_i[b] && cand_i[b].write && int'(cand_i[b].entry) == w)) dump_state();
        end else begin
          check(!(cand_valid_i[b] && cand_i[b].write && int'(cand_i[b].entry) == w), $sformatf(
                "fast path: write %0d shown in bank %0d against the read/write rule", w, b));
        end
      end else if ((w_ins[w] == cyc - 2 || w_ins[w] == cyc - 3) && w_adm[w] == ADM_YES && !retiring(
              1, w
          )) begin
        c_fast++;
        if (orev_c[b] >= w_ins[w] + 1) begin
          check(!cand_valid_i[b], $sformatf(
                "fast path: write %0d held in bank %0d after an open-row event in cycle %0d",
                w,
                b,
                orev_c[b]
                ));
        end else begin
          check(cand_valid_i[b] && cand_i[b].write && int'(cand_i[b].entry) == w, $sformatf(
                "fast path: write %0d is not kept as bank %0d candidate in k + %0d",
                w,
                b,
                cyc - w_ins[w]
                ));
        end
      end
    end
    // Rate (timing rule 2): after a column grant in g of the entry the bank showed, with the
    // bank stable before the grant, the bank shows the model's next entry W2 of that state in
    // g + 1 and g + 2 (unless the grouping cap hides it, or it is granted in g + 2).
    for (int b = 0; b < NB; b++) begin
      if (!rt_v[b]) continue;
      if (cyc > rt_g[b] + 2) begin
        rt_v[b] = 1'b0;
        continue;
      end
      if (retiring(rt_pool[b], rt_nx[b])) continue;
      c_rule2++;
      if (cand_valid_i[b] && int'(cand_i[b].write) == rt_pool[b] &&
          int'(cand_i[b].entry) == rt_nx[b]) begin
        c_mh2++;
      end else if (grp_on() && !cand_valid_i[b]) begin
        c_hide++;  // the cap may hide W2 at its load (timing rule 6)
      end else begin
        fail($sformatf(
             "bank %0d in g + %0d after the grant of %s: shows %s, expected the next entry %s",
             b,
             cyc - rt_g[b],
             ent_str(
                 rt_pool[b], rt_idx[b]
             ),
             cand_valid_i[b] ? ent_str(
                 int'(cand_i[b].write), int'(cand_i[b].entry)
             ) : "none",
             ent_str(
                 rt_pool[b], rt_nx[b]
             )
             ));
        dump_state();
        rt_v[b] = 1'b0;
      end
    end
    if (col_retire() && cyc >= int'(GHIST) + 2 && g_stable(1, 6)) begin
      int b;
      int pool;
      int idx;
      int nx;
      b = int'(col_rd_i.bank);
      pool = int'(col_rd_i.write);
      idx = int'(col_rd_i.entry);
      nx = prev_nxt[b];
      if (b_stable_prev(
              b
          ) && prev_pool[b] == pool && prev_idx[b] == idx && nx >= 0 && !pick_flag_open(
              b
          ) && lastcol_c[b] < cyc - 1) begin
        // N[b] in g names the entry C[b] shows after the grant (timing rule 2).
        if (!grp_on()) begin
          check(
              cand_next_valid_i[b] && int'(cand_next_i[b].write) == pool &&
                int'(cand_next_i[b].entry) == nx,
              $sformatf(
              "bank %0d in the grant cycle of %s: next candidate %s, expected %s",
              b,
              ent_str(
                  pool, idx
              ),
              cand_next_valid_i[b] ? ent_str(
                  int'(cand_next_i[b].write), int'(cand_next_i[b].entry)
              ) : "none",
              ent_str(
                  pool, nx
              )
              ));
          c_next_rate++;
        end
        rt_v[b] = 1'b1;
        rt_g[b] = cyc;
        rt_pool[b] = pool;
        rt_idx[b] = idx;
        rt_nx[b] = nx;
      end
    end
  endtask

  task automatic check_fwd(output int fr);
    bit load;
    fr = -1;
    if (fwd_prev_v && !fwd_prev_x) begin
      check(fwd_valid_i && fwd_i == fwd_prev, "fwd_valid_o dropped or fwd_o changed before the \
transfer");
    end
    if (!fwd_valid_i) return;
    load = !(fwd_prev_v && !fwd_prev_x);
    if (load) fwd_load = cyc;
    fr = fwd_read();
    if (fr < 0) begin
      fail($sformatf("fwd_o port %0d buf %0d names no read in the pool", fwd_i.port, fwd_i.buf_idx
           ));
      return;
    end
    check(r_dep[fr] == DEP_FWD && (!load || !r_fgone[fr]), $sformatf(
          "fwd_o shows read %0d, not in forwarding mode (dependency kind %0d)", fr, r_dep[fr]));
    check(int'(fwd_i.slot) == r_fslot[fr], $sformatf(
          "fwd_o slot %0d, model %0d for read %0d", fwd_i.slot, r_fslot[fr], fr));
    if (int'(fwd_i.slot) < NSLOT) begin
      check(s_busy[fwd_i.slot] && (s_wcol[fwd_i.slot] < 0 || fwd_load <= s_wcol[fwd_i.slot]),
            $sformatf("fwd_o raised in cycle %0d for slot %0d whose write issued in %0d (slot \
busy %0d)", fwd_load, fwd_i.slot, s_wcol[fwd_i.slot], s_busy[fwd_i.slot]));
    end
    if (load) begin
      for (int r = 0; r < RN; r++) begin
        if (r_v[r] && r != fr && r_dep[r] == DEP_FWD && !r_fgone[r] && r_ins[r] < r_ins[fr] &&
            r_ins[r] + 2 <= cyc - 3)
          fail($sformatf("fwd_o loaded with read %0d while older forwarding read %0d waits", fr, r
               ));
      end
    end
    if (fwd_ready_i) begin
      c_fwd++;
      c_data++;
      check(int'(fwd_i.slot) < NSLOT && s_tok[fwd_i.slot] == r_exp[fr], $sformatf(
            "forwarded read %0d gets write token %0d, expected %0d",
            fr,
            (int'(fwd_i.slot) < NSLOT) ? s_tok[fwd_i.slot] : -1,
            r_exp[fr]
            ));
    end
  endtask

  // Column grant: ordering and data of the entry it retires, and the grouping cap.
  task automatic check_col();
    int idx;
    int key;
    int b;
    idx = int'(col_rd_i.entry);
    b   = int'(col_rd_i.bank);
    // No more than the cap of consecutive grants of one source while another source's entry of
    // the pool (not prio) was eligible in the bank from the load of the candidate to the
    // decision (a bank machine's request is registered and granted two cycles after the
    // candidate it serves, doc/units/bank.rst; the candidate register is loaded one cycle
    // before it shows).
    if (grp_on() && src_is_last(
            b
        ) && capped(
            b
        ) && !prio_of(
            int'(col_rd_i.write), idx
        ) && oth_prev[b] && oth_h2[b] && oth_h3[b]) begin
      fail($sformatf("bank %0d: column grant %0d of one source beyond the grouping cap %0d while \
another source's entry is eligible", b, run_b[b] + 1, csr_i.sched.group_cap));
    end
    if (!col_rd_i.write) begin
      if (idx >= RN || !r_v[idx]) begin
        fail($sformatf("column grant for read %0d, not in the pool", idx));
        return;
      end
      check(r_b[idx] == b, $sformatf(
            "column grant to bank %0d for read %0d of bank %0d", b, idx, r_b[idx]));
      key = akey(r_a[idx]);
      check(r_dep[idx] == DEP_NONE, $sformatf("column command for read %0d with a RAW \
dependency", idx));
      c_data++;
      check((mem.exists(key) ? mem[key] : 0) == r_exp[idx], $sformatf(
            "read %0d (addr %h) returns write token %0d, expected %0d",
            idx,
            r_a[idx],
            mem.exists(
                key
            ) ? mem[key] : 0,
            r_exp[idx]
            ));
    end else begin
      if (idx >= WN || !w_v[idx]) begin
        fail($sformatf("column grant for write %0d, not in the pool", idx));
        return;
      end
      check(w_b[idx] == b, $sformatf(
            "column grant to bank %0d for write %0d of bank %0d", b, idx, w_b[idx]));
      key = akey(w_a[idx]);
      for (int w = 0; w < WN; w++) begin
        if (w_v[w] && w != idx && w_a[w] == w_a[idx] && w_ins[w] < w_ins[idx])
          fail($sformatf(
               "WAW: write %0d (addr %h) issued before the older write %0d", idx, w_a[idx], w));
      end
      for (int r = 0; r < RN; r++) begin
        if (r_v[r] && r_a[r] == w_a[idx] && r_ins[r] <= w_ins[idx])
          fail($sformatf(
               "WAR: write %0d (addr %h) issued before the older read %0d", idx, w_a[idx], r));
      end
      n_pass_o++;
      mem[key] = w_tok[idx];
      if (w_buf[idx] < NSLOT) s_wcol[w_buf[idx]] = cyc;
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // State update at the end of the cycle
  // ------------------------------------------------------------------------------------------
  task automatic insertion_stage();
    for (int r = 0; r < RN; r++) begin
      int yw;
      bit col_w;
      if (!r_v[r] || r_ins[r] != cyc - 1) continue;
      r_hit[r] = hit_event(r_a[r], ob_open[r_b[r]] && (ob_row[r_b[r]] == int'(r_a[r].row)));
      r_same[r] = same_event(r_b[r], 0, r_port[r], r_id[r], ls_src(r_b[r], 0, r_port[r], r_id[r]));
      // RAW: youngest matching write, not inserted with the read, not retiring now.
      yw = -1;
      for (int w = 0; w < WN; w++) begin
        col_w = retiring(1, w);
        if (!w_v[w] || w_ins[w] == cyc - 1 || col_w || w_a[w] != r_a[r]) continue;
        if (yw < 0 || w_ins[w] > w_ins[yw]) yw = w;
      end
      if (yw >= 0) begin
        r_depw[r] = yw;
        if (w_full[yw] && csr_i.sched.fwd_en) begin
          r_dep[r]   = DEP_FWD;
          r_fslot[r] = w_buf[yw];
        end else begin
          r_dep[r] = DEP_WAIT;
          c_wait++;
          for (int w = 0; w < WN; w++) begin
            col_w = retiring(1, w);
            if (w_v[w] && w_ins[w] != cyc - 1 && !col_w && w_a[w] == r_a[r]) w_urg[w] = 1'b1;
          end
        end
      end
    end
    for (int w = 0; w < WN; w++) begin
      int yw;
      bit col_x;
      if (!w_v[w] || w_ins[w] != cyc - 1) continue;
      w_hit[w]  = hit_event(w_a[w], ob_open[w_b[w]] && (ob_row[w_b[w]] == int'(w_a[w].row)));
      w_same[w] = same_event(w_b[w], 1, w_port[w], w_id[w], ls_src(w_b[w], 1, w_port[w], w_id[w]));
      for (int r = 0; r < RN; r++) begin
        col_x = retiring(0, r) || (fwd_valid_i && fwd_ready_i && fwd_read() == r);
        if (r_v[r] && !col_x && r_hold[r] < 0 && r_a[r] == w_a[w]) begin
          r_hold[r] = w;
          c_war++;
        end
      end
      yw = -1;
      for (int x = 0; x < WN; x++) begin
        col_x = retiring(1, x);
        if (x == w || !w_v[x] || col_x || w_a[x] != w_a[w]) continue;
        if (yw < 0 || w_ins[x] > w_ins[yw]) yw = x;
      end
      w_waw[w] = yw;
      if (yw >= 0) c_waw++;
    end
  endtask

  task automatic retire(input int fr);
    if (col_retire()) begin
      int idx;
      idx = int'(col_rd_i.entry);
      n_retire_o++;
      if (!col_rd_i.write && idx < RN) begin
        r_v[idx] = 1'b0;
      end else if (col_rd_i.write && idx < WN) begin
        w_v[idx] = 1'b0;
        for (int i = 0; i < tmo_lo.size(); i++) if (tmo_tok[i] == w_tok[idx]) tmo_ret[i] = cyc;
        for (int r = 0; r < RN; r++) begin
          if (r_hold[r] == idx) r_hold[r] = -1;
          if (r_v[r] && r_dep[r] != DEP_NONE && r_depw[r] == idx) begin
            if (r_dep[r] == DEP_FWD && fwd_valid_i && fr == r) r_fgone[r] = 1'b1;
            else r_dep[r] = DEP_NONE;
          end
        end
        for (int w = 0; w < WN; w++) if (w_waw[w] == idx) w_waw[w] = -1;
      end
    end
    if (fwd_valid_i && fwd_ready_i && fr >= 0) begin
      r_v[fr] = 1'b0;
      n_retire_o++;
    end
  endtask

  task automatic hit_events();
    for (int r = 0; r < RN; r++)
      if (r_v[r] && r_ins[r] != cyc - 1) r_hit[r] = hit_event(r_a[r], r_hit[r]);
    for (int w = 0; w < WN; w++)
      if (w_v[w] && w_ins[w] != cyc - 1) w_hit[w] = hit_event(w_a[w], w_hit[w]);
  endtask

  // The source of the column grant of this cycle (pool, port, id); -1 port when none.
  function automatic int grant_port();
    if (!col_retire()) return -1;
    if (!col_rd_i.write) return (int'(col_rd_i.entry) < RN) ? r_port[col_rd_i.entry] : -1;
    return (int'(col_rd_i.entry) < WN) ? w_port[col_rd_i.entry] : -1;
  endfunction
  function automatic int grant_id();
    if (!col_retire()) return -1;
    if (!col_rd_i.write) return (int'(col_rd_i.entry) < RN) ? r_id[col_rd_i.entry] : -1;
    return (int'(col_rd_i.entry) < WN) ? w_id[col_rd_i.entry] : -1;
  endfunction

  // Same-source bit of an entry of bank b after this cycle's column grant (value s before it).
  function automatic bit same_event(input int b, input int pool, input int port, input int id,
                                    input bit s);
    if (col_retire() && int'(col_rd_i.bank) == b)
      return (int'(col_rd_i.write) == pool) && (grant_port() == port) && (grant_id() == id);
    return s;
  endfunction

  // The last-served table's answer for a source of bank b (before this cycle's grant).
  function automatic bit ls_src(input int b, input int pool, input int port, input int id);
    return ls_v[b] && ls_pool[b] == pool && ls_port[b] == port && ls_id[b] == id;
  endfunction

  // Open-row table, same-source bits, last-served source and grouping run at the end of the
  // cycle; the expected cap_hit_o pulse of the next cycle.
  task automatic bank_events();
    exp_cap_hit = 1'b0;
    if (col_retire()) begin
      int b;
      int pool;
      int np;
      int ni;
      b = int'(col_rd_i.bank);
      pool = int'(col_rd_i.write);
      np = grant_port();
      ni = grant_id();
      if (ls_src(b, pool, np, ni)) run_b[b] = (run_b[b] < 255) ? run_b[b] + 1 : 255;
      else run_b[b] = 1;
      // cap_hit_o: the run reaches the cap exactly while another source waits in the bank (an
      // entry of the pool, valid, not retired now, not in its insertion stage, not forwarding).
      if (grp_on() && run_b[b] == int'(csr_i.sched.group_cap)) begin
        if (pool == 0) begin
          for (int r = 0; r < RN; r++) begin
            if (r_v[r] && r_b[r] == b && !retiring(
                    0, r
                ) && r_ins[r] != cyc - 1 && r_dep[r] != DEP_FWD &&
                    !(r_port[r] == np && r_id[r] == ni))
              exp_cap_hit = 1'b1;
          end
        end else begin
          for (int w = 0; w < WN; w++) begin
            if (w_v[w] && w_b[w] == b && !retiring(
                    1, w
                ) && w_ins[w] != cyc - 1 && !(w_port[w] == np && w_id[w] == ni))
              exp_cap_hit = 1'b1;
          end
        end
      end
      for (int r = 0; r < RN; r++)
      if (r_v[r] && r_b[r] == b && r_ins[r] != cyc - 1)
        r_same[r] = (pool == 0) && (r_port[r] == np) && (r_id[r] == ni);
      for (int w = 0; w < WN; w++)
      if (w_v[w] && w_b[w] == b && w_ins[w] != cyc - 1)
        w_same[w] = (pool == 1) && (w_port[w] == np) && (w_id[w] == ni);
      ls_v[b] = 1'b1;
      ls_pool[b] = pool;
      ls_port[b] = np;
      ls_id[b] = ni;
    end
    if (col_retire() && int'(col_rd_i.bank) < NB) lastcol_c[col_rd_i.bank] = cyc;
    // Top-level guard: a grant of a top read counts while another prio entry of the bank (a
    // level-1 read, an urgent write) is eligible in this cycle's state; a grant of any other
    // entry clears the count. An age flag undecided now may make such an entry prio.
    if (col_retire() && int'(col_rd_i.bank) < NB) begin
      automatic int gb = int'(col_rd_i.bank);
      automatic bit gtop = !col_rd_i.write && r_hpc[int'(col_rd_i.entry)%RN];
      automatic bit oth = (best_r[gb][1] >= 0) || (best_w[gb][1] >= 0);
      automatic bit oth_open = age_flag_open(gb, 0);
      if (!gtop) begin
        t_lo[gb] = 0;
        t_hi[gb] = 0;
      end else begin
        if (oth && t_lo[gb] < int'(ELB_TOP_RUN_BANK)) t_lo[gb]++;
        if ((oth || oth_open) && t_hi[gb] < int'(ELB_TOP_RUN_BANK)) t_hi[gb]++;
        if (oth) c_tguard++;
      end
    end
    // Open-row table from the issued commands of this cycle, and the cycle of each bank's last
    // open-row event.
    if (row_issue_i.valid) begin
      for (int b = 0; b < NB; b++) begin
        automatic int rk = b / int'(BPR);
        automatic int bg = (b / int'(BPG)) % int'(NBG);
        automatic int ba = b % int'(BPG);
        if (!row_issue_i.cs[rk]) continue;
        case (row_issue_i.cmd)
          ELB_CMD_ACT: begin
            if (int'(row_issue_i.bg) == bg && int'(row_issue_i.ba) == ba) begin
              ob_open[b] = 1'b1;
              ob_row[b]  = int'(row_issue_i.a[ROW_W-1:0]);
              orev_c[b]  = cyc;
            end
          end
          ELB_CMD_PRE: begin
            if (int'(row_issue_i.bg) == bg && int'(row_issue_i.ba) == ba) begin
              ob_open[b] = 0;
              orev_c[b]  = cyc;
            end
          end
          ELB_CMD_PREA, ELB_CMD_REF, ELB_CMD_SRE: begin
            ob_open[b] = 1'b0;
            orev_c[b]  = cyc;
          end
          default: ;
        endcase
      end
    end
    if (col_issue_i.valid && (col_issue_i.cmd == ELB_CMD_RDA || col_issue_i.cmd == ELB_CMD_WRA))
    begin
      ob_open[bank_of(col_issue_i.req.addr)] = 1'b0;
      orev_c[bank_of(col_issue_i.req.addr)]  = cyc;
    end
  endtask

  // Fast-path admission as the specification states it, from the state of the insertion cycle;
  // unknown while the drain state or the global eligibility changed in the last cycles.
  function automatic int admit(input bit write, input bit hp, input bit rd_same_bank);
    if (!write && hp) return ADM_YES;
    if (write && rd_same_bank) return ADM_NO;
    if (!g_stable(0, 6)) return ADM_UNKNOWN;
    if (!write) return (!drain_now || !we_now) ? ADM_YES : ADM_NO;
    return (drain_now || !re_now) ? ADM_YES : ADM_NO;
  endfunction

  task automatic insert(input int r_new, input int w_new, input bit rd_x, input bit wr_x,
                        input bit [NB-1:0] bank_busy);
    int key;
    bit rd_bank_same;
    rd_bank_same = 1'b0;
    if (rd_x && r_new >= 0) begin
      r_v[r_new] = 1'b1;
      r_ins[r_new] = cyc;
      r_a[r_new] = ins_rd_i.addr;
      r_port[r_new] = int'(ins_rd_i.port);
      r_id[r_new] = int'(ins_rd_i.id);
      hold_snap[r_new] = 1'b0;
      r_same[r_new] = 1'b0;
      r_buf[r_new] = int'(ins_rd_i.buf_idx);
      r_hpc[r_new] = (ins_rd_i.cls == ELB_CLS_HIGH) || (ins_rd_i.cls == elb_qos_cls_e'(2'd3));
      r_b[r_new] = bank_of(ins_rd_i.addr);
      r_fast[r_new] = !bank_busy[r_b[r_new]];
      r_adm[r_new] = admit(1'b0, r_hpc[r_new], 1'b0);
      r_hit[r_new] = 1'b0;
      r_dep[r_new] = DEP_NONE;
      r_depw[r_new] = -1;
      r_fslot[r_new] = -1;
      r_fgone[r_new] = 1'b0;
      r_hold[r_new] = -1;
      key = akey(ins_rd_i.addr);
      r_exp[r_new] = lastw.exists(key) ? lastw[key] : 0;
      rd_bank_same = 1'b1;
    end
    if (wr_x && w_new >= 0) begin
      bit same;
      same = rd_bank_same && (bank_of(ins_wr_i.addr) == r_b[r_new]);
      w_v[w_new] = 1'b1;
      w_ins[w_new] = cyc;
      w_a[w_new] = ins_wr_i.addr;
      w_port[w_new] = int'(ins_wr_i.port);
      w_id[w_new] = int'(ins_wr_i.id);
      w_same[w_new] = 1'b0;
      w_buf[w_new] = int'(ins_wr_i.buf_idx);
      w_full[w_new] = ins_wr_i.full;
      w_b[w_new] = bank_of(ins_wr_i.addr);
      w_fast[w_new] = !bank_busy[w_b[w_new]] && !same;
      w_adm[w_new] = admit(1'b1, 1'b0, same);
      w_hit[w_new] = 1'b0;
      w_urg[w_new] = 1'b0;
      w_waw[w_new] = -1;
      tok_serial++;
      w_tok[w_new] = tok_serial;
      key = akey(ins_wr_i.addr);
      lastw[key] = tok_serial;
      if (w_buf[w_new] < NSLOT) begin
        check(!s_busy[w_buf[w_new]], $sformatf("test bench: slot %0d offered twice", w_buf[w_new]));
        s_busy[w_buf[w_new]] = 1'b1;
        s_tok[w_buf[w_new]]  = tok_serial;
        s_wcol[w_buf[w_new]] = -1;
      end
      if (csr_i.port.wr_timeout != 0) begin
        tmo_lo.push_back(cyc + int'(csr_i.port.wr_timeout) + 1);
        tmo_hi.push_back(cyc + int'(csr_i.port.wr_timeout) + 2);
        tmo_ret.push_back(32'h7fff_ffff);
        tmo_tok.push_back(tok_serial);
      end
    end
    prev_w_ins = wr_x;
    if (wr_x) prev_w_addr = ins_wr_i.addr;
  endtask

  // Pool read ports: the entry a grant names, with more_hits of the grant's bank.
  task automatic check_reads();
    for (int k = 0; k < 2; k++) begin
      gnt_t g;
      sched_req_t q;
      int idx;
      int b;
      bit mh;
      g = (k == 0) ? row_rd_i : col_rd_i;
      q = (k == 0) ? row_rd_o : col_rd_o;
      if (!g.valid) continue;
      // Row grants of PRE carry no entry; a policy precharge names entry 0.
      if (k == 0 && g.cmd != ELB_CMD_ACT) continue;
      idx = int'(g.entry);
      b   = int'(g.bank);
      if ((g.write == 0) ? (idx >= RN || !r_v[idx]) : (idx >= WN || !w_v[idx])) begin
        fail($sformatf(
             "%s grant names %s, not in the pool",
             (k == 0) ? "row" : "column",
             ent_str(
                 int'(g.write), idx
             )
             ));
        continue;
      end
      mh = 1'b0;
      for (int r = 0; r < RN; r++)
      if (r_v[r] && r_b[r] == b && r_hit[r] && r_dep[r] != DEP_FWD && !(g.write == 0 && r == idx))
        mh = 1'b1;
      for (int w = 0; w < WN; w++)
      if (w_v[w] && w_b[w] == b && w_hit[w] && !(g.write == 1 && w == idx)) mh = 1'b1;
      c_prd++;
      // The row port reads the row only (doc/units/txn.rst, "Pool read ports").
      if (k == 0) begin
        check(
            q.write == g.write && int'(q.entry) == idx && q.addr.row == ((g.write == 0) ?
              r_a[idx].row : w_a[idx].row),
            $sformatf(
            "row pool read of %s: row %h, model %h",
            ent_str(
                int'(g.write), idx
            ),
            q.addr.row,
            (g.write == 0) ? r_a[idx].row : w_a[idx].row
            ));
      end else if (g.write == 0) begin
        check(
            q.write == 1'b0 && int'(q.entry) == idx && q.addr == r_a[idx] &&
              int'(q.port) == r_port[idx] && int'(q.buf_idx) == r_buf[idx] &&
              q.ts == TS_W'(r_ins[idx]) && (q.hp == r_hp(
            idx) || hp_open(idx)), $sformatf(
            "%s pool read of read %0d: addr %h port %0d buf %0d ts %0d hp %0d, model addr %h \
port %0d buf %0d ts %0d hp %0d (inserted %0d, high class %0d)",
            (k == 0) ? "row" : "column",
            idx,
            q.addr,
            q.port,
            q.buf_idx,
            q.ts,
            q.hp,
            r_a[idx],
            r_port[idx],
            r_buf[idx],
            TS_W'(r_ins[idx]),
            r_hp(
                idx
            ),
            r_ins[idx],
            r_hpc[idx]
            ));
      end else begin
        check(
            q.write == 1'b1 && int'(q.entry) == idx && q.addr == w_a[idx] &&
              int'(q.port) == w_port[idx] && int'(q.buf_idx) == w_buf[idx] &&
              q.ts == TS_W'(w_ins[idx]),
            $sformatf(
            "%s pool read of write %0d: addr %h port %0d buf %0d ts %0d, model addr %h port \
%0d buf %0d ts %0d",
            (k == 0) ? "row" : "column",
            idx,
            q.addr,
            q.port,
            q.buf_idx,
            q.ts,
            w_a[idx],
            w_port[idx],
            w_buf[idx],
            TS_W'(w_ins[idx])
            ));
      end
      if (k == 1) begin
        check(q.more_hits == mh || (q.more_hits && fgone_hit(b, int'(g.write), idx)), $sformatf(
              "column pool read of %s: more_hits %0d, model %0d",
              ent_str(
                  int'(g.write), idx
              ),
              q.more_hits,
              mh
              ));
      end
    end
  endtask

  // rank_pend_o, the status and the grouping-cap event.
  task automatic check_status();
    logic [NR-1:0] rp;
    int nr;
    int nw;
    rp = '0;
    nr = 0;
    nw = 0;
    for (int r = 0; r < RN; r++) begin
      if (r_v[r]) begin
        rp[r_a[r].rank] = 1'b1;
        nr++;
      end
    end
    for (int w = 0; w < WN; w++) begin
      if (w_v[w]) begin
        rp[w_a[w].rank] = 1'b1;
        nw++;
      end
    end
    check(rank_pend_i == rp, $sformatf("rank_pend_o %b, expected %b", rank_pend_i, rp));
    check(sts_i.drain == drain_i && int'(sts_i.rd_used) == nr && int'(sts_i.wr_used) == nw,
          $sformatf(
          "status drain %0d rd_used %0d wr_used %0d, expected %0d %0d %0d",
          sts_i.drain,
          sts_i.rd_used,
          sts_i.wr_used,
          drain_i,
          nr,
          nw
          ));
    check(cap_hit_i == exp_cap_hit, $sformatf("cap_hit_o %0d, expected %0d", cap_hit_i, exp_cap_hit
          ));
    if (cap_hit_i) c_capev++;
  endtask

  // Drain runs: a run starts only for a drain request or the watermark and not during the hold
  // after a limit; it ends only for a reason (drain request low and the watermark cleared, or
  // MAX_WRITES write grants, or RD_WAIT cycles with a normal read eligible), and no later than
  // the limit (one cycle of tolerance for the read-wait count, which sees eligibility a cycle
  // late). Counts include the cycle's own grant and eligibility.
  task automatic check_drain(input int nw);
    int mw;
    int tw;
    bit drq;
    bit wm_any;
    bit snap_left;
    mw = int'(csr_i.sched.drain_max_wr);
    tw = int'(csr_i.sched.drain_rd_wait);
    drq = drain_req_i || drq_h[0] || drq_h[1] || drq_h[2];
    wm_any = wm_q || wm_h[0] || wm_h[1] || wm_h[2];
    snap_left = 1'b0;
    for (int r = 0; r < RN; r++) if (hold_snap[r] && r_v[r]) snap_left = 1'b1;
    if (!snap_left) hold_on = 1'b0;
    if (drain_i && !drain_prev) begin
      c_runs++;
      check(drq || wm_any, "a drain run starts without drain request or watermark");
      check(!hold_on || drq, "a drain run starts during the hold after a run limit");
      run_start = cyc;
      run_wr = 0;
      run_rdw = 0;
    end
    if (!drain_i && drain_prev) begin
      bit by_wm;
      bit by_mw;
      bit by_rw;
      by_wm = !wm_q || !wm_h[0] || !wm_h[1];
      by_mw = (mw != 0) && (run_wr >= mw);
      by_rw = (tw != 0) && (run_rdw + 1 >= tw);
      check(!(drq_h[0] && drq_h[1]) && (by_wm || by_mw || by_rw), $sformatf(
            "a drain run ends without a reason: %0d writes (limit %0d), %0d read-wait cycles \
(limit %0d), watermark %0d, drain request %0d", run_wr, mw, run_rdw, tw, wm_q, drq_h[0]));
      if (!by_wm && (by_mw || by_rw)) begin
        hold_on = 1'b1;
        c_hold++;
        for (int r = 0; r < RN; r++)
        hold_snap[r] = r_v[r] && (r_ins[r] <= cyc - 2) && (r_dep[r] != DEP_FWD);
      end
      if (by_mw) c_mwr++;
      if (by_rw) c_rdw++;
    end
    if (drain_i && drain_prev && !drq) begin
      check(!((mw != 0) && (run_wr >= mw)), $sformatf(
            "a drain run goes on after %0d write grants (limit %0d)", run_wr, mw));
      check(!((tw != 0) && (run_rdw >= tw + 1)), $sformatf(
            "a drain run goes on after %0d read-wait cycles (limit %0d)", run_rdw, tw));
    end
    if (drain_i) begin
      if (col_retire() && col_rd_i.write) run_wr++;
      if (re_norm_prev) run_rdw++;
    end
    drain_prev   = drain_i;
    // A normal read (no prio) is eligible in this cycle: counted by the run in the next cycle.
    re_norm_prev = 1'b0;
    for (int r = 0; r < RN; r++) if (r_el[r] && !r_prio(r)) re_norm_prev = 1'b1;
    for (int i = 3; i > 0; i--) begin
      wm_h[i]  = wm_h[i-1];
      drq_h[i] = drq_h[i-1];
    end
    wm_h[0]  = wm_q;
    drq_h[0] = drain_req_i;
  endtask

  // ------------------------------------------------------------------------------------------
  // Cycle loop
  // ------------------------------------------------------------------------------------------
  // Reset values (async reset held over at least one clock edge).
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          int'(rd_free_i) == RN && cand_valid_i == '0 && !fwd_valid_i && !snoop_valid_i &&
            !flt_wr_timeout_i && empty_i && bank_hit_i == '0 && !drain_i && !cap_hit_i &&
            rank_pend_i == '0,
          $sformatf(
          "reset values: rd_free %0d cand_valid %h fwd_valid %0d snoop %0d flt %0d empty %0d \
bank_hit %h",
          rd_free_i,
          cand_valid_i,
          fwd_valid_i,
          snoop_valid_i,
          flt_wr_timeout_i,
          empty_i,
          bank_hit_i
          ));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      int fr;
      int r_new;
      int w_new;
      bit rd_x;
      bit wr_x;
      bit [NB-1:0] bank_busy;
      int nw;
      bit wm_next;
      // Watermark drain state of the next cycle from this cycle's write count (set at or above
      // the high watermark, cleared at or below the low one); the design's extra register
      // stages are covered by the stability window of the pick check.
      nw = 0;
      for (int w = 0; w < WN; w++) nw += int'(w_v[w]);
      derive();
      if (csr_i.sched.wr_hi_wm != 0 && nw >= int'(csr_i.sched.wr_hi_wm)) wm_next = 1'b1;
      else if (nw <= int'(csr_i.sched.wr_lo_wm)) wm_next = 1'b0;
      else wm_next = wm_q;
      check_counts();
      check_bank_hit();
      check_timeout();
      check_candidates();
      check_next();
      check_pick();
      check_timing();
      check_fwd(fr);
      check_reads();
      check_status();
      check_drain(nw);
      if (col_retire()) check_col();
      snapshot();
      for (int b = 0; b < NB; b++) begin
        oth_h3[b]   = oth_h2[b];
        oth_h2[b]   = oth_prev[b];
        oth_prev[b] = ls_v[b] && other_src_eligible(ls_pool[b], b);
      end
      // Allocation from the state at the start of the cycle; banks with an entry that stays.
      r_new = -1;
      w_new = -1;
      for (int r = RN - 1; r >= 0; r--) if (!r_v[r]) r_new = r;
      for (int w = WN - 1; w >= 0; w--) if (!w_v[w]) w_new = w;
      rd_x = ins_rd_valid_i && ins_rd_ready_i;
      wr_x = ins_wr_valid_i && ins_wr_ready_i;
      if (rd_x && r_new < 0) fail("read inserted into a full pool");
      if (wr_x && w_new < 0) fail("write inserted into a full pool");
      insertion_stage();
      retire(fr);
      hit_events();
      bank_events();
      bank_busy = '0;
      for (int r = 0; r < RN; r++) if (r_v[r]) bank_busy[r_b[r]] = 1'b1;
      for (int w = 0; w < WN; w++) if (w_v[w]) bank_busy[w_b[w]] = 1'b1;
      // A read forwarded in this cycle still counts for the fast path (timing rule 3), though
      // retire() has taken it out of the pool.
      if (fwd_valid_i && fwd_ready_i && fr >= 0) bank_busy[r_b[fr]] = 1'b1;
      insert(r_new, w_new, rd_x, wr_x, bank_busy);
      if (slot_free_valid_i && int'(slot_free_i) < NSLOT) s_busy[slot_free_i] = 1'b0;
      fwd_prev_v = fwd_valid_i;
      fwd_prev_x = fwd_valid_i && fwd_ready_i;
      fwd_prev = fwd_i;
      wm_q = wm_next;
      cyc++;
    end
  end

  // Report of the checked events by kind.
  task automatic report();
    $display(
        "[%s] checked: %0d candidates, %0d picks, %0d fast-path, %0d grant-cycle supply, %0d data, \
%0d forwards, %0d RAW waits, %0d WAR holds, %0d WAW, %0d timeouts, %0d promotions, %0d bank_hit, \
%0d more_hits, %0d read-pool-full, %0d write-pool-full, %0d reserve uses, picks decided by: \
%0d watermark drain, %0d drain request, %0d opportunistic write, %0d priority read, %0d row hit; \
%0d next candidates in a grant cycle; grouping: %0d grp candidates, %0d cap events, %0d cap \
hides; %0d granted entries still shown in their grant cycle; %0d next candidates, %0d named \
the entry shown after a grant; drain: %0d runs, %0d ended by \
MAX_WRITES, %0d by RD_WAIT, %0d holds; %0d pool reads; top level: %0d guarded grants, %0d \
picks with the top level off",
        NAME, c_cand, c_pick, c_fast, c_rule2, c_data, c_fwd, c_wait, c_war, c_waw, c_tmo, c_promo,
        c_hit, c_mh, c_rfull, c_wfull, c_res, c_wmd, c_drq, c_opp, c_hpr, c_hitr, c_mh2, c_grp,
        c_capev, c_hide, c_gshow, c_next, c_next_rate, c_runs, c_mwr, c_rdw, c_hold, c_prd,
        c_tguard, c_toffp);
  endtask

  function automatic int unsigned n_kind(input int k);
    case (k)
      0: return c_pick;
      1: return c_fast;
      2: return c_rule2;
      3: return c_data;
      4: return c_fwd;
      5: return c_wait;
      6: return c_war;
      7: return c_waw;
      8: return c_tmo;
      9: return c_promo;
      10: return c_mh;
      12: return c_rfull;
      13: return c_wfull;
      14: return c_res;
      15: return c_wmd;
      16: return c_drq;
      17: return c_opp;
      18: return c_hpr;
      19: return c_hitr;
      20: return c_mh2;
      21: return c_grp;
      22: return c_capev;
      23: return c_runs;
      24: return c_mwr;
      25: return c_rdw;
      26: return c_hold;
      27: return c_prd;
      28: return c_tguard;
      29: return c_toffp;
      default: return c_cand;
    endcase
  endfunction
endmodule : tb_txn_sched_sb
