// tb_bank_env: one configuration of the bank machine unit test. Drives elb_bank_ctrl as the
// transaction scheduler and the command scheduler would (tb_bank_stim): index-form candidates
// and next candidates whose row-hit bits lag the bank's row by up to HIT_LAG cycles, close_req_i,
// and grants in the command scheduler's timing (doc/units/bank.rst, "Cycle conventions"): the
// bank's request register shown in q + 1 is granted in q + 1 at the earliest from that register,
// never in the cycle after the bank's last grant, none to a rank within two cycles of a
// maintenance grant to it; the grant shown on row_gnt_i / col_gnt_i in the next cycle, the
// command on row_issue_i / col_issue_i one cycle after that. In the cycle a bank sees its own RD
// or WR grant its candidate may still show the granted entry ("Candidate rule"). The test bench
// keeps the reference model (tb_bank_ref) from the grants as the unit sees them, and checks every
// cycle, at the falling edge: each bank's request register against the request computed by the
// request rule, rule 1 and the page policy in the cycle before (command and payload, the
// candidate selected by the candidate rule, policy precharges with ts 0), the order keys
// key_*_o of the cycle, rank_idle_o and row_hit_o. tb_bank_timing_chk checks the issued commands
// on its own. Inputs change at the rising edge (registered). Phases: register reset timing under
// each page policy, idle-bank close under every policy (the banks end closed), random timing and
// traffic with maintenance, close requests and a reset in traffic, long timing values, the
// largest auto-precharge bound. Each phase also requires a minimum of ACT, PRE, column,
// auto-precharge, policy-precharge grants and of requests taken from the next candidate, so a
// phase that exercised nothing fails.
`include "elb_typedefs.svh"

module tb_bank_env #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "vision_main",
    parameter bit DASHCAM = 1'b0,
    parameter int unsigned HALF_PERIOD = 1250,
    parameter int unsigned PHASE_CYCLES = 8000,
    parameter int HIT_LAG = 4
) (
    output logic        done_o,
    output int unsigned n_pass_o,
    output int unsigned n_fail_o
);
  import elb_pkg::*;
  import tb_bank_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned BPR = CFG.num_bg * CFG.banks_per_bg;
  localparam int unsigned ROW_W = CFG.row_w;
  localparam int unsigned MAX_PRINT = 30;

  logic clk;
  logic rst_n;
  elb_csr_t csr;
  knobs_t knobs;
  bit running;

  // Unit inputs (registered) and their next values
  logic [NB-1:0] cand_valid;
  elb_cand_t [NB-1:0] cand;
  logic [NB-1:0] cand_next_valid;
  elb_cand_t [NB-1:0] cand_next;
  logic [NB-1:0] bank_hit;
  logic close_req;
  elb_gnt_t row_gnt;
  elb_gnt_t col_gnt;
  elb_row_issue_t row_issue;
  elb_col_issue_t col_issue;
  logic [NB-1:0] nx_cand_valid;
  elb_cand_t [NB-1:0] nx_cand;
  logic [NB-1:0] nx_cand_next_valid;
  elb_cand_t [NB-1:0] nx_cand_next;
  logic [NB-1:0] nx_bank_hit;
  logic nx_close_req;
  elb_gnt_t nx_row_gnt;
  elb_gnt_t nx_col_gnt;
  elb_row_issue_t nx_row_issue;
  elb_col_issue_t nx_col_issue;
  elb_row_issue_t iss_row_q;  // issue register contents one cycle before row_issue
  elb_col_issue_t iss_col_q;

  // Unit outputs
  logic [NB-1:0] bank_req_valid;
  elb_bank_req_t [NB-1:0] bank_req;
  logic [NB-1:0] key_real;
  logic [NB-1:0] key_hp;
  logic [NB-1:0] key_top;
  logic [NB-1:0][ELB_TS_W-1:0] key_ts;
  logic [NR-1:0] rank_idle;
  logic row_hit;

  // Expected request registers (computed in the cycle before), the selected candidate's
  // more_hits and policy flag of the request of the cycle before, and the banks granted in it
  bit [NB-1:0] exp_v_q;
  elb_bank_req_t [NB-1:0] exp_r_q;
  string exp_ctx_q[NB];
  bit [NB-1:0] s1_more;
  bit [NB-1:0] more_now;
  bit [NB-1:0] s1_pol;  // the stage-1 request is a policy precharge
  bit [NB-1:0] pol_now;
  bit [NB-1:0] granted_prev;
  bit exp_row_hit_q1;

  int t;
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned own_pass;
  int unsigned own_fail;
  int unsigned tchk_err;
  int unsigned tchk_cmd;
  bit cyc_ok;

  // Grant statistics of the running phase
  int unsigned n_act;
  int unsigned n_next;  // requests computed from the next candidate
  int unsigned n_pre;
  int unsigned n_col;
  int unsigned n_ap;
  int unsigned n_pol;
  int unsigned n_maint;
  int unsigned n_rowhit;

  tb_bank_ref m;
  tb_bank_stim st;

  assign n_pass_o = n_pass + own_pass;
  assign n_fail_o = n_fail + own_fail + tchk_err;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ------------------------------------------------------------------------------------------
  // Unit under test and the independent timing checker
  // ------------------------------------------------------------------------------------------
  elb_bank_ctrl #(
      .CFG        (CFG),
      .cand_t     (elb_cand_t),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .row_issue_t(elb_row_issue_t),
      .HIT_LAG    (HIT_LAG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_i            (csr),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_next_valid_i(cand_next_valid),
      .cand_next_i      (cand_next),
      .bank_hit_i       (bank_hit),
      .close_req_i      (close_req),
      .bank_req_valid_o (bank_req_valid),
      .bank_req_o       (bank_req),
      .key_real_o       (key_real),
      .key_vic_o        (),
      .key_hp_o         (key_hp),
      .key_top_o        (key_top),
      .key_ts_o         (key_ts),
      .row_gnt_i        (row_gnt),
      .col_gnt_i        (col_gnt),
      .row_issue_i      (row_issue),
      .rank_idle_o      (rank_idle),
      .rank_closed_o    (),
      .row_hit_o        (row_hit),
      // Victim refresh off: activation counting has its own tests
      .vic_req_i        ('0),
      .vic_done_o       ()
  );

  tb_bank_timing_chk #(
      .CFG        (CFG),
      .NAME       (NAME),
      .row_issue_t(elb_row_issue_t),
      .col_issue_t(elb_col_issue_t)
  ) u_tchk (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr_i      (csr),
      .row_issue_i(row_issue),
      .col_issue_i(col_issue),
      .n_err_o    (tchk_err),
      .n_cmd_o    (tchk_cmd)
  );

  // ------------------------------------------------------------------------------------------
  // Registered inputs and the cycle index (0 in the cycle in which reset is released)
  // ------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t <= 0;
      cand_valid <= '0;
      cand <= '0;
      cand_next_valid <= '0;
      cand_next <= '0;
      bank_hit <= '0;
      close_req <= 1'b0;
      row_gnt <= '0;
      col_gnt <= '0;
      row_issue <= '0;
      col_issue <= '0;
      iss_row_q <= '0;
      iss_col_q <= '0;
    end else begin
      t <= t + 1;
      cand_valid <= nx_cand_valid;
      cand <= nx_cand;
      cand_next_valid <= nx_cand_next_valid;
      cand_next <= nx_cand_next;
      bank_hit <= nx_bank_hit;
      close_req <= nx_close_req;
      row_gnt <= nx_row_gnt;
      col_gnt <= nx_col_gnt;
      iss_row_q <= nx_row_issue;
      iss_col_q <= nx_col_issue;
      row_issue <= iss_row_q;
      col_issue <= iss_col_q;
    end
  end

  function automatic void fail(input string msg);
    n_fail++;
    cyc_ok = 1'b0;
    if (n_fail <= MAX_PRINT) $display("[%s] ERROR cycle %0d: %s", NAME, t, msg);
    if (n_fail == MAX_PRINT) $display("[%s] further errors not printed", NAME);
  endfunction

  // The request of a policy precharge (doc/units/bank.rst, request rule 3: write, hp, entry and
  // ts 0).
  function automatic elb_bank_req_t pol_req();
    elb_bank_req_t r;
    r = '0;
    r.cmd = ELB_CMD_PRE;
    return r;
  endfunction

  function automatic string req_str(input elb_bank_req_t r);
    return
        $sformatf("%s wr %0d hp %0d entry %0d ts %0h", r.cmd.name(), r.write, r.hp, r.entry, r.ts);
  endfunction

  function automatic string got_str(input int b);
    return (bank_req_valid[b] === 1'b1) ? req_str(bank_req[b]) : "nothing";
  endfunction

  function automatic string ctx_str(input int b);
    string s;
    s = m.bank_str(b, t);
    s = {
      s,
      cand_valid[b] ? $sformatf(
          "; candidate entry %0d hit %0d more %0d wr %0d",
          cand[b].entry,
          cand[b].row_hit,
          cand[b].more_hits,
          cand[b].write
      ) : "; no candidate"
    };
    s = {
      s,
      bank_hit[b] ? "; hit" : "; no hit",
      close_req ? "; close" : "",
      m.rgnt[b] ? "; row grant seen" : "",
      m.cgnt[b] ? "; column grant seen" : "",
      m.mhit[b] ? "; maintenance in issue" : ""
    };
    return s;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Checks of cycle t, against the reference model; then the events seen in t are applied
  // ------------------------------------------------------------------------------------------
  // The candidate bank b uses in cycle t (doc/units/bank.rst, "Candidate rule"): in a cycle in
  // which col_gnt_i shows an RD or WR of the bank, the next candidate when it is valid and does
  // not name the granted entry (else none); otherwise the candidate.
  function automatic bit sel_next(input int b);
    return col_gnt.valid && (int'(col_gnt.bank) == b) &&
        ((col_gnt.cmd == ELB_CMD_RD) || (col_gnt.cmd == ELB_CMD_WR));
  endfunction

  function automatic bit sel_valid(input int b);
    if (sel_next(b))
      return cand_next_valid[b] && !((cand_next[b].entry == col_gnt.entry) &&
                                     (cand_next[b].write == col_gnt.write));
    return cand_valid[b];
  endfunction

  function automatic elb_cand_t sel_cand(input int b);
    return sel_next(b) ? cand_next[b] : cand[b];
  endfunction

  task automatic check_cycle();
    automatic bit is_m = (row_issue.valid === 1'b1) && (row_issue.maint === 1'b1);
    // The request registers of t hold the requests computed in t - 1 (request register, rule of
    // "Cycle conventions").
    for (int b = 0; b < NB; b++) begin
      if (!exp_v_q[b]) begin
        if (bank_req_valid[b] !== 1'b0) begin
          automatic string gs = got_str(b);
          fail($sformatf(
               "bank %0d request register %s, expected nothing; in the cycle before: %s",
               b,
               gs,
               exp_ctx_q[b]
               ));
        end
      end else if ((bank_req_valid[b] !== 1'b1) || (bank_req[b] !== exp_r_q[b])) begin
        automatic string gs = got_str(b);
        automatic string es = req_str(exp_r_q[b]);
        fail($sformatf(
             "bank %0d request register %s, expected %s; in the cycle before: %s",
             b,
             gs,
             es,
             exp_ctx_q[b]
             ));
      end
    end
    m.close_req = close_req;
    for (int b = 0; b < NB; b++) begin
      automatic elb_cand_t c = sel_cand(b);
      m.c_valid[b] = sel_valid(b);
      m.c_hit[b] = c.row_hit;
      m.c_write[b] = c.write;
      m.c_more[b] = c.more_hits;
      m.hit[b] = bank_hit[b];
      m.mhit[b] = is_m &&
          m.maint_hits(row_issue.cmd, 8'(row_issue.cs), int'(row_issue.bg), int'(row_issue.ba), b);
      m.rgnt[b] = row_gnt.valid && (int'(row_gnt.bank) == b);
      m.cgnt[b] = col_gnt.valid && (int'(col_gnt.bank) == b);
      m.cgnt_ap[b] = m.cgnt[b] && ((col_gnt.cmd == ELB_CMD_RDA) || (col_gnt.cmd == ELB_CMD_WRA));
    end
    for (int b = 0; b < NB; b++) begin
      automatic bit pol;
      automatic bit now;
      automatic elb_cand_t c = sel_cand(b);
      automatic elb_cmd_e ex = m.expect_cmd(b, t, pol, now);
      pol_now[b]   = pol;
      exp_ctx_q[b] = ctx_str(b);
      exp_v_q[b]   = (ex != ELB_CMD_NOP);
      exp_r_q[b]   = '0;
      more_now[b]  = c.more_hits;
      if (ex != ELB_CMD_NOP) begin
        if (pol) exp_r_q[b] = pol_req();
        else begin
          exp_r_q[b].cmd = ex;
          exp_r_q[b].write = c.write;
          exp_r_q[b].hp = c.hp;
          exp_r_q[b].ts = c.ts;
          exp_r_q[b].entry = c.entry;
          if (sel_next(b)) n_next++;
        end
      end
      // Order keys of the request computed now (doc/units/bank.rst, "Request rule"): they
      // describe the request only when one is made; a policy precharge has key_real 0.
      if (exp_v_q[b] && ((key_real[b] !== !pol) || (!pol && ((key_hp[b] !== c.hp) ||
          (key_top[b] !== c.top) || (key_ts[b] !== c.ts))))) begin
        automatic string cs = ctx_str(b);
        fail($sformatf(
             {
               "bank %0d keys real %b hp %b top %b ts %0h, ",
               "expected real %0d hp %0d top %0d ts %0h; %s"
             },
             b,
             key_real[b],
             key_hp[b],
             key_top[b],
             key_ts[b],
             !pol,
             c.hp,
             c.top,
             c.ts,
             cs
             ));
      end
    end
    for (int r = 0; r < NR; r++) begin
      automatic bit rp = 1'b0;
      automatic bit ei;
      for (int k = 0; k < BPR; k++) rp |= (bank_req_valid[r*BPR+k] === 1'b1);
      ei = m.rank_idle(r, t, rp);
      if (rank_idle[r] !== ei) begin
        automatic string why = rp ? "a request register valid" : "";
        for (int k = 0; k < BPR; k++) begin
          automatic int b = r * BPR + k;
          if (m.open_b[b] || !m.act_ok(b, t) || m.ev_prev[b] || m.mhit[b] || m.rgnt[b] || m.cgnt[b])
            why = {why, $sformatf("; %s", m.bank_str(b, t))};
        end
        fail($sformatf("rank_idle[%0d] %b, expected %0d: %s", r, rank_idle[r], ei, why));
      end
    end
    // row_hit_o in g + 2 for a column grant of g, which was seen in g + 1 (the cycle before).
    if (row_hit !== exp_row_hit_q1)
      fail($sformatf("row_hit_o %b, expected %0d", row_hit, exp_row_hit_q1));
    if (exp_row_hit_q1) n_rowhit++;
    // Events seen in t take effect at its end: maintenance issued now, own grants of t - 1.
    exp_row_hit_q1 = 1'b0;
    if (is_m) m.maint(row_issue.cmd, 8'(row_issue.cs), int'(row_issue.bg), int'(row_issue.ba), t);
    if (row_gnt.valid) void'(m.own_grant(int'(row_gnt.bank), row_gnt.cmd, t - 1, t));
    if (col_gnt.valid) exp_row_hit_q1 = m.own_grant(int'(col_gnt.bank), col_gnt.cmd, t - 1, t);
    for (int b = 0; b < NB; b++) m.ev_prev[b] = m.mhit[b] || m.rgnt[b] || m.cgnt[b];
  endtask

  // ------------------------------------------------------------------------------------------
  // Grants of cycle t (as the command scheduler), then the inputs of the next cycle
  // ------------------------------------------------------------------------------------------
  function automatic elb_gnt_t gnt_of(input int b, input elb_bank_req_t r);
    elb_gnt_t g;
    g.valid = 1'b1;
    g.cmd   = r.cmd;
    g.write = r.write;
    g.bank  = ELB_BANK_W'(b);
    g.entry = r.entry;
    return g;
  endfunction

  task automatic grant_cycle();
    automatic bit mg = st.maint_try(t);
    automatic int rows_c[$];
    automatic int cols_c[$];
    automatic int rb = -1;
    automatic int cb = -1;
    automatic elb_bank_req_t rr;
    automatic elb_bank_req_t cr;
    for (int b = 0; b < NB; b++) begin
      automatic int r = m.rank_of(b);
      automatic elb_cmd_e c = bank_req[b].cmd;
      automatic bit stopped = st.rank_stopped(r);
      if (granted_prev[b] || st.rank_blocked(r, t) || (mg && st.m_cs[r])) continue;
      // Stage 2 takes the request registers of this cycle (no idle-bank ACT bypass).
      if (bank_req_valid[b] === 1'b1) begin
        if ((c == ELB_CMD_PRE) || ((c == ELB_CMD_ACT) && !stopped)) rows_c.push_back(b);
        if (tb_bank_stim::is_col(c) && !stopped) cols_c.push_back(b);
      end
    end
    if (!mg && (rows_c.size() > 0) && tb_bank_stim::pct(int'(knobs.row_gnt_pct))) begin
      rb = rows_c[$urandom%rows_c.size()];
      rr = bank_req[rb];
    end
    if ((cols_c.size() > 0) && tb_bank_stim::pct(int'(knobs.col_gnt_pct))) begin
      cb = cols_c[$urandom%cols_c.size()];
      if (cb == rb) cb = -1;
      else cr = bank_req[cb];
    end
    nx_row_gnt   = '0;
    nx_col_gnt   = '0;
    nx_row_issue = '0;
    nx_col_issue = '0;
    granted_prev = '0;
    if (rb >= 0) begin
      nx_row_gnt = gnt_of(rb, rr);
      granted_prev[rb] = 1'b1;
      st.last_bank_grant[m.rank_of(rb)] = t;
    end
    if (cb >= 0) begin
      nx_col_gnt = gnt_of(cb, cr);
      granted_prev[cb] = 1'b1;
      st.last_bank_grant[m.rank_of(cb)] = t;
    end

    // Issue register contents (on row_issue_i / col_issue_i two cycles after the grant).
    if (mg) begin
      automatic int r0 = 0;
      for (int r = NR - 1; r >= 0; r--) if (st.m_cs[r]) r0 = r;
      nx_row_issue.valid = 1'b1;
      nx_row_issue.cmd = st.m_cmd;
      nx_row_issue.maint = 1'b1;
      nx_row_issue.cs = NR'(st.m_cs);
      nx_row_issue.bg = ELB_BG_W'(st.m_bg);
      nx_row_issue.ba = ELB_BA_W'(st.m_ba);
      nx_row_issue.bank = ELB_BANK_W'(m.flat(r0, st.m_bg, st.m_ba));
      nx_row_issue.a = (st.m_cmd == ELB_CMD_ACT) ? 18'(st.m_row) : 18'($urandom);
      if (st.m_cmd == ELB_CMD_PREA) nx_row_issue.a[10] = 1'b1;
      if (st.m_cmd == ELB_CMD_PRE) nx_row_issue.a[10] = 1'b0;
      n_maint++;
    end else if (rb >= 0) begin
      automatic int row = st.entry_row(rb, int'(rr.entry));
      nx_row_issue.valid = 1'b1;
      nx_row_issue.cmd = rr.cmd;
      nx_row_issue.maint = 1'b0;
      nx_row_issue.cs = NR'(1) << m.rank_of(rb);
      nx_row_issue.bank = ELB_BANK_W'(rb);
      nx_row_issue.bg = ELB_BG_W'(m.bg_of(rb));
      nx_row_issue.ba = ELB_BA_W'(m.ba_of(rb));
      nx_row_issue.a = '0;
      if (rr.cmd == ELB_CMD_ACT) begin
        if (row < 0)
          fail($sformatf("ACT grant to bank %0d for entry %0d, not queued", rb, rr.entry));
        nx_row_issue.a = 18'(row);
        st.row_event(rb, t, 1'b1, row);
        n_act++;
      end else begin
        st.row_event(rb, t, 1'b0, 0);
        n_pre++;
        if (s1_pol[rb]) n_pol++;
      end
    end
    if (cb >= 0) begin
      automatic int i = st.entry_idx(cb, int'(cr.entry));
      automatic elb_sched_req_t q = '0;
      if (i < 0) begin
        fail($sformatf("column grant to bank %0d for entry %0d, not queued", cb, cr.entry));
      end else begin
        q.write = cr.write;
        q.hp = cr.hp;
        q.more_hits = s1_more[cb];
        q.entry = cr.entry;
        q.ts = cr.ts;
        q.addr.rank = ELB_RANK_W'(m.rank_of(cb));
        q.addr.bg = ELB_BG_W'(m.bg_of(cb));
        q.addr.ba = ELB_BA_W'(m.ba_of(cb));
        q.addr.row = ELB_ROW_W'(st.q_row[cb*tb_bank_stim::QD+i]);
        q.addr.col = ELB_GCOL_W'(st.q_col[cb*tb_bank_stim::QD+i]);
        // The entry retires with its column grant.
        st.retire(cb, i);
      end
      nx_col_issue.valid = 1'b1;
      nx_col_issue.cmd   = cr.cmd;
      nx_col_issue.req   = q;
      if ((cr.cmd == ELB_CMD_RDA) || (cr.cmd == ELB_CMD_WRA)) st.row_event(cb, t, 1'b0, 0);
      n_col++;
      if ((cr.cmd == ELB_CMD_RDA) || (cr.cmd == ELB_CMD_WRA)) n_ap++;
    end

    // The request registers of the next cycle carry this cycle's policy flags and more_hits.
    s1_pol  = pol_now;
    s1_more = more_now;

    // Candidates and next candidates of the next cycle.
    st.next_inputs(t + 1);
    for (int b = 0; b < NB; b++) begin
      automatic elb_cand_t c = elb_cand_t'({$urandom, $urandom});
      automatic elb_cand_t n = elb_cand_t'({$urandom, $urandom});
      automatic int i = b * tb_bank_stim::QD + st.cand_idx[b];
      automatic int j = b * tb_bank_stim::QD + st.next_idx[b];
      nx_cand_valid[b] = (st.cand_idx[b] >= 0);
      if (st.cand_idx[b] >= 0) begin
        c.write = st.q_wr[i];
        c.hp = st.q_hp[i];
        c.row_hit = st.cand_hit[b];
        c.more_hits = st.cand_more[b];
        c.entry = ELB_ENTRY_W'(st.q_entry[i]);
        c.ts = ELB_TS_W'(st.q_ts[i]);
      end
      nx_cand_next_valid[b] = (st.next_idx[b] >= 0);
      if (st.next_idx[b] >= 0) begin
        n.write = st.q_wr[j];
        n.hp = st.q_hp[j];
        n.row_hit = st.next_hit[b];
        n.more_hits = st.next_more[b];
        n.entry = ELB_ENTRY_W'(st.q_entry[j]);
        n.ts = ELB_TS_W'(st.q_ts[j]);
      end
      // In the cycle the bank sees its column grant the candidate may still show the granted
      // entry (doc/units/bank.rst, "Candidate rule"): the bank must take the next candidate.
      if ((cb == b) && !((cr.cmd == ELB_CMD_RDA) || (cr.cmd == ELB_CMD_WRA)) && st.stale_show[b])
      begin
        nx_cand_next_valid[b] = nx_cand_valid[b];
        n = c;
        nx_cand_valid[b] = 1'b1;
        c.write = cr.write;
        c.hp = cr.hp;
        c.ts = cr.ts;
        c.entry = cr.entry;
        c.row_hit = 1'b1;
        c.more_hits = $urandom;
      end
      nx_cand[b] = c;
      nx_cand_next[b] = n;
      nx_bank_hit[b] = st.hit_n[b];
    end
    if ((knobs.close_pm != 0) && (($urandom % 1000) < knobs.close_pm)) nx_close_req = !close_req;
    else if (knobs.close_pm == 0) nx_close_req = knobs.close_on;
  endtask

  always @(negedge clk) begin
    if ((rst_n === 1'b1) && running) begin
      cyc_ok = 1'b1;
      check_cycle();
      grant_cycle();
      if (cyc_ok) n_pass++;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  function automatic knobs_t base_knobs(input elb_page_e pol);
    knobs_t k;
    k = '0;
    k.policy = pol;
    k.arr_pct = 8'd15;
    k.wr_pct = 8'd35;
    k.hp_pct = 8'd10;
    k.nrows = 8'd2;
    k.cand_off_pct = 8'd10;
    k.swap_pct = 8'd10;
    k.hit_flip_pct = 8'd3;
    k.row_gnt_pct = 8'd70;
    k.col_gnt_pct = 8'd70;
    k.maint_pct = 8'd4;
    k.rst_at = '0;
    return k;
  endfunction

  function automatic knobs_t rand_knobs();
    knobs_t k;
    k = base_knobs(elb_page_e'($urandom % 4));
    k.arr_pct = 8'(urange(2, 60));
    k.wr_pct = 8'(urange(0, 100));
    k.hp_pct = 8'(urange(0, 40));
    k.nrows = 8'(urange(1, 7));
    k.cand_off_pct = 8'(urange(0, 40));
    k.swap_pct = 8'(urange(0, 30));
    k.hit_flip_pct = 8'(urange(0, 15));
    k.row_gnt_pct = 8'(urange(20, 100));
    k.col_gnt_pct = 8'(urange(20, 100));
    k.maint_pct = 8'(urange(0, 20));
    k.close_pm = (($urandom % 2) == 0) ? 8'(urange(1, 20)) : 8'd0;
    k.rst_at = (($urandom % 2) == 0) ? 16'(urange(500, PHASE_CYCLES - 500)) : '0;
    return k;
  endfunction

  task automatic hold_reset();
    rst_n = 1'b0;
    m.reset();
    st.reset();
    exp_v_q = '0;
    exp_r_q = '0;
    s1_more = '0;
    s1_pol = '0;
    granted_prev = '0;
    exp_row_hit_q1 = 1'b0;
    repeat (3) @(posedge clk);
    // Release between the edges: the next falling edge is cycle 0.
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;
  endtask

  // Minimum grants of a phase: ACT and column (when traffic is set), PRE, auto-precharge and
  // policy precharges. With close_end, the phase ends with arrivals stopped and close_req_i high
  // until every bank is closed (checked).
  task automatic run_phase(input string what, input elb_timing_t tm, input knobs_t k,
                           input int unsigned cycles, input int unsigned min_ap,
                           input int unsigned min_pol, input bit traffic = 1'b1,
                           input bit close_end = 1'b0);
    automatic int unsigned f0 = n_fail + tchk_err;
    automatic string miss = "";
    @(posedge clk);
    #(HALF_PERIOD / 2);
    running = 1'b0;
    csr = '0;
    csr.tm = tm;
    csr.sched.page_policy = k.policy;
    knobs = k;
    m.tm = tm;
    m.policy = int'(k.policy);
    st.k = k;
    st.lag = (($urandom % 2) == 0) ? HIT_LAG : int'(urange(1, HIT_LAG));
    st.new_rows();
    nx_close_req = 1'b0;
    running = 1'b1;
    hold_reset();
    n_act = 0;
    n_next = 0;
    n_rowhit = 0;
    n_pre = 0;
    n_col = 0;
    n_ap = 0;
    n_pol = 0;
    n_maint = 0;
    if (k.rst_at != 0) begin
      repeat (int'(k.rst_at)) @(posedge clk);
      #(HALF_PERIOD / 2);
      hold_reset();
      repeat (int'(cycles) - int'(k.rst_at)) @(posedge clk);
    end else begin
      repeat (cycles) @(posedge clk);
    end
    if (close_end) begin
      automatic int unsigned n_open = 0;
      knobs.arr_pct = 8'd0;
      knobs.maint_pct = 8'd0;
      knobs.hit_flip_pct = 8'd0;
      knobs.cand_off_pct = 8'd0;
      knobs.close_pm = 8'd0;
      knobs.close_on = 1'b1;
      knobs.row_gnt_pct = 8'd100;
      knobs.col_gnt_pct = 8'd100;
      st.k = knobs;
      repeat (1500) @(posedge clk);
      for (int b = 0; b < NB; b++) n_open += int'(m.open_b[b]);
      for (int b = 0; b < NB; b++) n_open += int'(st.qn[b] != 0);
      if (n_open != 0) begin
        own_fail++;
        $display("[%s] ERROR phase %s: close request: %0d banks open or with requests", NAME, what,
                 n_open);
      end else begin
        own_pass++;
      end
    end
    if (traffic && (n_act == 0)) miss = {miss, " ACT"};
    if (traffic && (n_next == 0)) miss = {miss, " next-candidate request"};
    if (n_pre == 0) miss = {miss, " PRE"};
    if (traffic && (n_col == 0)) miss = {miss, " column"};
    if (n_ap < min_ap) miss = {miss, " auto-precharge"};
    if (n_pol < min_pol) miss = {miss, " policy precharge"};
    if (miss != "") begin
      own_fail++;
      $display("[%s] ERROR phase %s: too few grants of:%s", NAME, what, miss);
    end else begin
      own_pass++;
    end
    $display("[%s] phase %-30s policy %0d lag %0d %5d cycles: %5d ACT (%4d next cand.) %5d PRE \
(%4d policy) %5d column (%4d auto-precharge, %4d row-hit events) %4d maintenance%s, %0d errors",
             NAME, what, k.policy, st.lag, cycles, n_act, n_next, n_pre, n_pol, n_col, n_ap,
             n_rowhit, n_maint, (k.rst_at != 0) ? $sformatf(", reset at %0d", k.rst_at) : "",
             n_fail + tchk_err - f0);
  endtask

  initial begin
    automatic knobs_t k;
    automatic elb_timing_t tm;
    done_o = 1'b0;
    n_pass = 0;
    n_fail = 0;
    own_pass = 0;
    own_fail = 0;
    running = 1'b0;
    rst_n = 1'b0;
    csr = '0;
    knobs = '0;
    row_gnt = '0;
    col_gnt = '0;
    nx_cand_valid = '0;
    nx_cand = '0;
    nx_cand_next_valid = '0;
    nx_cand_next = '0;
    nx_bank_hit = '0;
    nx_row_issue = '0;
    nx_col_issue = '0;
    m = new(NR, CFG.num_bg, CFG.banks_per_bg, HIT_LAG);
    st = new(NR, CFG.num_bg, CFG.banks_per_bg, ROW_W, ELB_ENTRY_W, m);

    // Register reset timing under each policy.
    run_phase("reset timing, open", reset_timing(DASHCAM), base_knobs(ELB_PAGE_OPEN), PHASE_CYCLES,
              0, 0);
    run_phase("reset timing, closed", reset_timing(DASHCAM), base_knobs(ELB_PAGE_CLOSED),
              PHASE_CYCLES, 1, 1);
    k = base_knobs(ELB_PAGE_ADAPTIVE);
    k.cand_off_pct = 8'd30;
    run_phase("reset timing, adaptive", reset_timing(DASHCAM), k, PHASE_CYCLES, 0, 1);
    run_phase("reset timing, policy code 3", reset_timing(DASHCAM), base_knobs(elb_page_e'(3)),
              PHASE_CYCLES / 2, 0, 0);

    // Idle-bank close under every page policy: traffic, then close_req_i with the arrivals
    // stopped until every bank is closed; and close requests toggling in traffic.
    for (int p = 0; p < 4; p++) begin
      k = base_knobs(elb_page_e'(p));
      k.close_pm = 8'd10;
      // Under the closed policy auto-precharges may close every bank before a policy PRE.
      run_phase($sformatf("close request, policy %0d", p), reset_timing(DASHCAM), k,
                PHASE_CYCLES / 2, 0, (p == 1) ? 0 : 1, 1'b1, 1'b1);
    end

    // Random timing, traffic, grants and maintenance.
    for (int p = 0; p < 10; p++) begin
      k  = rand_knobs();
      tm = rand_timing(1'b0);
      run_phase($sformatf("random %0d", p), tm, k, PHASE_CYCLES, 0, 0);
    end
    k = rand_knobs();
    k.policy = ELB_PAGE_ADAPTIVE;
    k.cand_off_pct = 8'd30;
    run_phase("random, adaptive", rand_timing(1'b0), k, PHASE_CYCLES, 0, 1);
    k = rand_knobs();
    k.policy = ELB_PAGE_CLOSED;
    run_phase("random, closed", rand_timing(1'b0), k, PHASE_CYCLES, 1, 0);

    // Least-recently-used order from reset: banks opened by maintenance ACTs only (which do
    // not change the order) are precharged by the adaptive policy in bank-index order.
    for (int p = 0; p < 2; p++) begin
      k = base_knobs(ELB_PAGE_ADAPTIVE);
      k.arr_pct = 8'd0;
      k.hit_flip_pct = 8'd0;
      k.row_gnt_pct = 8'd4;
      k.maint_pct = 8'd250;
      k.maint_act_only = 1'b1;
      k.rst_at = 16'(PHASE_CYCLES / 8);
      run_phase($sformatf("reset order, adaptive %0d", p), reset_timing(DASHCAM), k,
                PHASE_CYCLES / 4, 0, 1, 1'b0);
    end

    // Long values, and the largest auto-precharge bound (closed policy, RDA / WRA early).
    k = rand_knobs();
    k.arr_pct = 8'd30;
    run_phase("long timing", rand_timing(1'b1), k, PHASE_CYCLES, 0, 0);
    k = base_knobs(ELB_PAGE_CLOSED);
    k.arr_pct = 8'd40;
    k.row_gnt_pct = 8'd100;
    k.col_gnt_pct = 8'd100;
    k.maint_pct = 8'd2;
    run_phase("auto-precharge bound 509", extreme_timing(), k, PHASE_CYCLES, 1, 0);

    @(posedge clk);
    #(HALF_PERIOD / 2);
    running = 1'b0;
    rst_n   = 1'b0;
    repeat (2) @(posedge clk);
    $display("[%s] timing checker: %0d commands checked, %0d errors; %0d maintenance steps \
dropped in traffic", NAME,
             tchk_cmd, tchk_err, st.n_gave_up);
    done_o = 1'b1;
  end

endmodule : tb_bank_env
