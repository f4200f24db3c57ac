// tb_cmd_sched_bank_model: models of the bank machines and of the two pool read ports that feed the
// command scheduler (doc/units/bank.rst, "Cycle conventions", "Candidate rule", "Request rule").
// Each bank keeps a small queue of requests, each the content of one pool entry (indices drawn from
// a free list per pool). Per cycle it has a selected candidate, chosen at the end of the cycle
// before (the queue head, or at random another queued request), and a next candidate (another
// queued row hit); in a cycle in which it sees its own RD or WR grant on col_gnt_i it selects the
// next candidate instead, unless that names the granted entry. The order keys key_*_o of the cycle
// are the selected candidate's (real = a candidate is selected, hp, top, ts; top, a read of class
// HIGH or REG, is an hp read with buf_idx bit 0 set, drawn with knobs_i.top_pct, so it stays with
// the request); a policy or drain precharge has real = 0. At the end of the cycle the bank computes
// its request from the selected candidate and its own timers (tRCD, tRP, tRAS, tRC, tRTP, write
// recovery, the auto-precharge bound with the tRAS lockout) and loads it into its request register,
// which bank_req_valid_o / bank_req_o show in the next cycle, legal for a grant in that cycle: ACT
// when closed, the column command when the candidate hits the open row, PRE on a miss. A bank
// learns of its grant on row_gnt_i / col_gnt_i one cycle after the pick and of a maintenance
// command on row_issue_i two cycles after its grant; in the cycle it sees a row grant, an
// auto-precharge grant or a maintenance command of the bank it requests nothing, and after an RD or
// WR only a column command. At random a bank withholds its request. drain_i (test bench only) makes
// the banks of a rank precharge and present nothing else. The pool reads row_rd_o / col_rd_o return
// the entry a grant names, combinationally.
module tb_cmd_sched_bank_model #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type bank_req_t = logic,
    parameter type gnt_t = logic,
    parameter type sched_req_t = logic,
    parameter type row_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  elb_pkg::elb_csr_t                               csr_i,
    input  tb_cmd_sched_pkg::knobs_t                        knobs_i,
    input  int                                              cycle_i,
    input  logic                     [NR-1:0]               drain_i,
    // Command scheduler side
    output logic                     [NB-1:0]               bank_req_valid_o,
    output bank_req_t                [NB-1:0]               bank_req_o,
    output logic                     [NB-1:0]               key_real_o,
    output logic                     [NB-1:0]               key_hp_o,
    output logic                     [NB-1:0]               key_top_o,
    output logic                     [NB-1:0][CFG.ts_w-1:0] key_ts_o,
    input  gnt_t                                            row_gnt_i,
    input  gnt_t                                            col_gnt_i,
    output sched_req_t                                      row_rd_o,
    output sched_req_t                                      col_rd_o,
    input  row_issue_t                                      row_issue_i,
    // Statistics
    output int unsigned                                     queued_o
);
  import elb_pkg::*;
  import tb_cmd_sched_pkg::*;

  localparam int unsigned QD = 4;  // requests queued per bank
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned NBG = CFG.num_bg;
  localparam int unsigned BPR = NBG * BPG;
  localparam int unsigned RN = CFG.rd_pool;
  localparam int unsigned WN = CFG.wr_pool;

  // Pool model: the entries' contents, and which are in use.
  sched_req_t pool_r[RN];
  sched_req_t pool_w[WN];
  bit used_r[RN];
  bit used_w[WN];
  // Entries retired in this cycle become free in the next one: the pool read of their grant is
  // sampled at the same clock edge.
  int free_r_q[$];
  int free_w_q[$];

  // Per-bank state
  bit open_q[NB];
  logic [CFG.row_w-1:0] row_q[NB];
  int next_act[NB];
  int next_col[NB];
  int next_pre[NB];
  int unsigned qn[NB];
  sched_req_t q_req[NB][QD];
  bit q_ap[NB][QD];

  // Request registers (shown in this cycle, computed at the end of the cycle before).
  logic [NB-1:0] v_q;
  bank_req_t [NB-1:0] r_q;
  // Selected candidate and next candidate of this cycle (chosen at the end of the cycle before),
  // as pool entries with their auto-precharge choice.
  bit pc_v[NB];
  sched_req_t pc_r[NB];
  bit pc_ap[NB];
  bit pn_v[NB];
  sched_req_t pn_r[NB];
  bit pn_ap[NB];

  function automatic int rank_of(input int b);
    return b / int'(BPR);
  endfunction
  function automatic int bg_of(input int b);
    return (b / int'(BPG)) % int'(NBG);
  endfunction
  function automatic int ba_of(input int b);
    return b % int'(BPG);
  endfunction
  function automatic int imax(input int a, input int b);
    return (a > b) ? a : b;
  endfunction
  function automatic bit is_col(input elb_cmd_e c);
    return (c == ELB_CMD_RD) || (c == ELB_CMD_RDA) || (c == ELB_CMD_WR) || (c == ELB_CMD_WRA);
  endfunction

  // A new request of bank b in a free entry of its pool; 0 when the pool is full.
  function automatic bit new_req(input int b, output sched_req_t r);
    int e;
    r = sched_req_t'({$urandom, $urandom, $urandom, $urandom});
    r.write = (($urandom % 100) < knobs_i.wr_pct);
    r.hp = (($urandom % 100) < knobs_i.hp_pct);
    r.buf_idx[0] = (($urandom % 100) < knobs_i.top_pct);
    // Insertion stamp: the cycle of the arrival (ts_now of the units), or any value (ages over
    // the whole range).
    if (knobs_i.wild_ts) r.ts = $bits(r.ts)'($urandom);
    else r.ts = $bits(r.ts)'(cycle_i);
    r.addr.rank = $bits(r.addr.rank)'(rank_of(b));
    r.addr.bg = $bits(r.addr.bg)'(bg_of(b));
    r.addr.ba = $bits(r.addr.ba)'(ba_of(b));
    r.addr.row = $bits(r.addr.row)'((b * 37 + int'($urandom % (knobs_i.nrows + 1))) * 5);
    e = -1;
    if (r.write) begin
      for (int i = 0; i < int'(WN) && e < 0; i++) if (!used_w[i]) e = i;
      if (e < 0) return 1'b0;
      used_w[e] = 1'b1;
    end else begin
      for (int i = 0; i < int'(RN) && e < 0; i++) if (!used_r[i]) e = i;
      if (e < 0) return 1'b0;
      used_r[e] = 1'b1;
    end
    r.entry = $bits(r.entry)'(e);
    if (r.write) pool_w[e] = r;
    else pool_r[e] = r;
    return 1'b1;
  endfunction

  function automatic bank_req_t to_req(input elb_cmd_e c, input sched_req_t r);
    bank_req_t q;
    q.cmd = c;
    q.write = r.write;
    q.hp = r.hp;
    q.ts = r.ts;
    q.entry = r.entry;
    return q;
  endfunction

  // Pool reads by the grants (the entry stays in use until its column grant has been seen).
  assign row_rd_o = row_gnt_i.write ? pool_w[row_gnt_i.entry%WN] : pool_r[row_gnt_i.entry%RN];
  assign col_rd_o = col_gnt_i.write ? pool_w[col_gnt_i.entry%WN] : pool_r[col_gnt_i.entry%RN];

  // Rule 1 of the bank machines, in the cycle a grant or a maintenance command is seen.
  function automatic bit maint_hits(input int b);
    if (!(row_issue_i.valid && row_issue_i.maint && row_issue_i.cs[rank_of(b)])) return 1'b0;
    if (row_issue_i.cmd == ELB_CMD_PREA) return 1'b1;
    return ((row_issue_i.cmd == ELB_CMD_PRE) || (row_issue_i.cmd == ELB_CMD_ACT)) &&
        (int'(row_issue_i.bg) == bg_of(
        b
    )) && (int'(row_issue_i.ba) == ba_of(
        b
    ));
  endfunction

  // The candidate a bank uses in this cycle (doc/units/bank.rst, "Candidate rule"): the next
  // candidate in a cycle in which it sees its own RD or WR grant (when that is not the granted
  // entry), else the selected candidate. Valid 0 under drain (a precharge without candidate).
  function automatic bit use_next(input int b);
    return col_gnt_i.valid && (int'(col_gnt_i.bank) == b) &&
        ((col_gnt_i.cmd == ELB_CMD_RD) || (col_gnt_i.cmd == ELB_CMD_WR));
  endfunction

  function automatic bit sel_valid(input int b);
    if (drain_i[rank_of(b)]) return 1'b0;
    if (use_next(b))
      return pn_v[b] && !(pn_r[b].write == col_gnt_i.write && pn_r[b].entry == col_gnt_i.entry);
    return pc_v[b];
  endfunction

  function automatic sched_req_t sel_req(input int b);
    return use_next(b) ? pn_r[b] : pc_r[b];
  endfunction

  function automatic bit sel_ap(input int b);
    return use_next(b) ? pn_ap[b] : pc_ap[b];
  endfunction

  // Order keys of the request computed in this cycle (doc/units/bank.rst, "Request rule": real =
  // a selected candidate, hp and ts of that candidate).
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      sched_req_t sr;
      sr = sel_req(b);
      bank_req_valid_o[b] = v_q[b];
      bank_req_o[b] = r_q[b];
      key_real_o[b] = sel_valid(b);
      key_hp_o[b] = sel_valid(b) ? sel_req(b).hp : 1'b0;
      key_top_o[b] = sel_valid(b) && sr.hp && !sr.write && sr.buf_idx[0];
      key_ts_o[b] = sel_valid(b) ? CFG.ts_w'(sel_req(b).ts) : '0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) begin
        open_q[b] = 1'b0;
        row_q[b] = '0;
        next_act[b] = 0;
        next_col[b] = 0;
        next_pre[b] = 0;
        qn[b] = 0;
        pc_v[b] = 1'b0;
        pn_v[b] = 1'b0;
      end
      for (int i = 0; i < int'(RN); i++) used_r[i] = 1'b0;
      for (int i = 0; i < int'(WN); i++) used_w[i] = 1'b0;
      free_r_q.delete();
      free_w_q.delete();
      v_q <= '0;
      r_q <= '0;
      queued_o <= 0;
    end else begin
      automatic int gg = cycle_i - 1;  // grant cycle of the grants seen in this cycle
      // The request computed now is shown by the register in the next cycle and granted there.
      automatic int tn = cycle_i + 1;
      automatic int unsigned nq = 0;
      automatic logic [NB-1:0] v_n = '0;
      automatic bank_req_t [NB-1:0] r_n = r_q;
      automatic logic [NB-1:0] seen = '0;
      // This cycle's selected candidate and the rule-1 conditions, from the values of the cycle.
      automatic bit s_v[NB];
      automatic sched_req_t s_r[NB];
      automatic bit s_ap[NB];
      automatic bit col_only[NB];
      automatic bit no_req[NB];
      for (int b = 0; b < NB; b++) begin
        s_v[b] = sel_valid(b);
        s_r[b] = sel_req(b);
        s_ap[b] = sel_ap(b);
        col_only[b] = use_next(b);
        no_req[b] = (row_gnt_i.valid && int'(row_gnt_i.bank) == b) ||
            (col_gnt_i.valid && int'(col_gnt_i.bank) == b &&
             (col_gnt_i.cmd == ELB_CMD_RDA || col_gnt_i.cmd == ELB_CMD_WRA)) || maint_hits(b);
      end
      while (free_r_q.size() > 0) used_r[free_r_q.pop_front()] = 1'b0;
      while (free_w_q.size() > 0) used_w[free_w_q.pop_front()] = 1'b0;

      // Maintenance commands issued in this cycle were granted in cycle_i - 2.
      if (row_issue_i.valid && row_issue_i.maint) begin
        automatic int gm = cycle_i - 2;
        automatic int mb = int'(row_issue_i.bank);
        for (int b = 0; b < NB; b++) seen[b] = maint_hits(b);
        case (row_issue_i.cmd)
          ELB_CMD_ACT: begin
            open_q[mb] = 1'b1;
            row_q[mb] = row_issue_i.a[CFG.row_w-1:0];
            next_col[mb] = gm + tdist(csr_i.tm.rcd);
            next_pre[mb] = gm + tdist(csr_i.tm.ras);
            next_act[mb] = gm + tdist(csr_i.tm.rc);
          end
          ELB_CMD_PRE: begin
            open_q[mb]   = 1'b0;
            next_act[mb] = imax(next_act[mb], gm + tdist(csr_i.tm.rp));
          end
          ELB_CMD_PREA: begin
            for (int b = 0; b < NB; b++) begin
              if (row_issue_i.cs[rank_of(b)]) begin
                open_q[b]   = 1'b0;
                next_act[b] = imax(next_act[b], gm + tdist(csr_i.tm.rp));
              end
            end
          end
          default: ;
        endcase
      end

      // Own grants seen in this cycle (granted in gg).
      if (row_gnt_i.valid) begin
        automatic int b = int'(row_gnt_i.bank);
        seen[b] = 1'b1;
        if (row_gnt_i.cmd == ELB_CMD_ACT) begin
          open_q[b] = 1'b1;
          row_q[b] = row_rd_o.addr.row;
          next_col[b] = gg + tdist(csr_i.tm.rcd);
          next_pre[b] = gg + tdist(csr_i.tm.ras);
          next_act[b] = gg + tdist(csr_i.tm.rc);
        end else begin
          open_q[b]   = 1'b0;
          next_act[b] = imax(next_act[b], gg + tdist(csr_i.tm.rp));
        end
      end
      if (col_gnt_i.valid) begin
        automatic int b = int'(col_gnt_i.bank);
        seen[b] = 1'b1;
        case (col_gnt_i.cmd)
          ELB_CMD_RD: next_pre[b] = imax(next_pre[b], gg + tdist(csr_i.tm.rtp));
          ELB_CMD_WR: next_pre[b] = imax(next_pre[b], gg + tdist(csr_i.tm.wtp));
          // Auto-precharge: the internal precharge waits for tRAS from the ACT and for the
          // earlier column commands (tRAS lockout, next_pre) and for the command's own
          // distance; the next ACT waits tRP after it and RDA/WRA to ACT.
          ELB_CMD_RDA: begin
            open_q[b] = 1'b0;
            next_act[b] = imax(next_act[b], gg + tdist(csr_i.tm.rda_act));
            next_act[b] =
                imax(next_act[b], imax(next_pre[b], gg + tdist(csr_i.tm.rtp)) + tdist(csr_i.tm.rp));
          end
          default: begin  // WRA
            open_q[b] = 1'b0;
            next_act[b] = imax(next_act[b], gg + tdist(csr_i.tm.wra_act));
            next_act[b] =
                imax(next_act[b], imax(next_pre[b], gg + tdist(csr_i.tm.wtp)) + tdist(csr_i.tm.rp));
          end
        endcase
        // The request retires with its column command; its entry is free again.
        for (int unsigned k = 0; k < qn[b]; k++) begin
          if (q_req[b][k].write == col_gnt_i.write && q_req[b][k].entry == col_gnt_i.entry) begin
            if (col_gnt_i.write) free_w_q.push_back(int'(col_gnt_i.entry % WN));
            else free_r_q.push_back(int'(col_gnt_i.entry % RN));
            for (int unsigned j = k; j + 1 < QD; j++) begin
              q_req[b][j] = q_req[b][j+1];
              q_ap[b][j]  = q_ap[b][j+1];
            end
            qn[b]--;
            break;
          end
        end
      end

      for (int b = 0; b < NB; b++) begin
        // Arrivals.
        if (knobs_i.bank_mask[b] && (qn[b] < QD) && (($urandom % 100) < knobs_i.arr_pct)) begin
          sched_req_t r;
          if (new_req(b, r)) begin
            q_req[b][qn[b]] = r;
            q_ap[b][qn[b]]  = (($urandom % 100) < knobs_i.ap_pct);
            qn[b]++;
          end
        end
        nq += qn[b];

        // Request computed now, for a grant in tn (doc/units/bank.rst, "Request rule").
        if (no_req[b]) begin
          // Rule 1: no request in the cycle a row, auto-precharge or maintenance command of the
          // bank is seen.
        end else if (drain_i[rank_of(b)]) begin
          if (open_q[b] && !col_only[b] && (tn >= next_pre[b])) begin
            v_n[b] = 1'b1;
            r_n[b] = to_req(ELB_CMD_PRE, '0);
          end
        end else if (s_v[b]) begin
          automatic sched_req_t r = s_r[b];
          automatic bit ap = s_ap[b];
          if (!open_q[b]) begin
            if (!col_only[b] && (tn >= next_act[b])) begin
              v_n[b] = 1'b1;
              r_n[b] = to_req(ELB_CMD_ACT, r);
            end
          end else if (row_q[b] == r.addr.row) begin
            if (tn >= next_col[b]) begin
              v_n[b] = 1'b1;
              r_n[b] = to_req(
                  r.write ? (ap ? ELB_CMD_WRA : ELB_CMD_WR) : (ap ? ELB_CMD_RDA : ELB_CMD_RD), r);
            end
          end else if (!col_only[b] && (tn >= next_pre[b])) begin
            v_n[b] = 1'b1;
            r_n[b] = to_req(ELB_CMD_PRE, r);
          end
        end else if ((qn[b] == 0) && open_q[b] && !col_only[b] && (tn >= next_pre[b]) &&
                     (($urandom % 100) < knobs_i.idle_pre_pct)) begin
          // Policy precharge: no candidate, ts 0 (doc/units/bank.rst, request rule 3).
          v_n[b] = 1'b1;
          r_n[b] = to_req(ELB_CMD_PRE, '0);
        end
        if (v_n[b] && (($urandom % 100) < knobs_i.drop_pct)) v_n[b] = 1'b0;

        // Selected and next candidate of the next cycle: the queue head (or at random another
        // queued request), and another queued request, a row hit of the open row first.
        pc_v[b] = (qn[b] > 0);
        pn_v[b] = 1'b0;
        if (qn[b] > 0) begin
          automatic int unsigned sc = 0;
          automatic int nx = -1;
          if (($urandom % 100) < knobs_i.swap_pct) sc = $urandom % qn[b];
          pc_r[b]  = q_req[b][sc];
          pc_ap[b] = q_ap[b][sc];
          for (int unsigned k = 0; k < qn[b]; k++)
          if (k != sc && nx < 0 && open_q[b] && q_req[b][k].addr.row == row_q[b]) nx = int'(k);
          for (int unsigned k = 0; k < qn[b]; k++) if (k != sc && nx < 0) nx = int'(k);
          if (nx >= 0) begin
            pn_v[b]  = 1'b1;
            pn_r[b]  = q_req[b][nx];
            pn_ap[b] = q_ap[b][nx];
          end
        end
      end
      v_q <= v_n;
      r_q <= r_n;
      queued_o <= nq;
    end
  end

endmodule : tb_cmd_sched_bank_model
