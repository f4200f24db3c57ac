// tb_cmd_sched_chk: independent checker of the command scheduler, written from doc/units/cmd.rst.
// Stage 1 is the bank machines' request registers (legal by their own timers for a grant in the
// cycle they show) and the pairwise order of the keys key_*_i registered at the end of the cycle
// before ("Priority": candidate before policy precharge, top unless the top run guard is off, hp,
// wrap-safe ts; type and bank index applied in stage 2; the top run guard's count follows the
// column grants given). Every cycle g the checker computes the reference pick: which maintenance,
// row and column commands are legal in g (tb_cmd_sched_ref over the history of granted commands,
// the stale-request rule, the maintenance distances to bank commands, act_block_i and
// maint_stop_i), the expected maintenance grant (maint_ready_o, in g), the expected row grant
// (dropped in a cycle with a maintenance grant) and the expected column grant (order with the
// bypass guard; picked beside the maintenance arbitration and dropped when it is to a rank of
// that cycle's maintenance grant), and compares them with row_gnt_o / col_gnt_o in g + 1 (index
// form: cmd, write, bank, entry) when pick_en_i is set. There is no idle-bank ACT bypass. Every
// granted command is checked against the DDR4 column, ACT, tFAW, maintenance and per-bank rules
// and then recorded. The issue registers are checked one cycle after the grant registers (two
// after a maintenance grant): row_issue with the ACT row of the pool read, col_issue with the
// pool-read payload. One-hot and same-cycle rules are checked every cycle. Counted as passed:
// every cycle whose grants and issued commands all check out.
module tb_cmd_sched_chk #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "cfg",
    parameter type bank_req_t = logic,
    parameter type gnt_t = logic,
    parameter type sched_req_t = logic,
    parameter type maint_req_t = logic,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  elb_pkg::elb_csr_t                        csr_i,
    input  int                                       cycle_i,
    input  logic                                     pick_en_i,
    input  logic              [NB-1:0]               bank_req_valid_i,
    input  bank_req_t         [NB-1:0]               bank_req_i,
    input  logic              [NB-1:0]               key_real_i,
    input  logic              [NB-1:0]               key_hp_i,
    input  logic              [NB-1:0]               key_top_i,
    input  logic              [NB-1:0][CFG.ts_w-1:0] key_ts_i,
    input  logic              [NR-1:0]               act_block_i,
    input  gnt_t                                     row_gnt_i,
    input  gnt_t                                     col_gnt_i,
    input  sched_req_t                               row_rd_i,
    input  sched_req_t                               col_rd_i,
    input  logic              [NM-1:0]               maint_valid_i,
    input  maint_req_t        [NM-1:0]               maint_i,
    input  logic              [NM-1:0]               maint_ready_i,
    input  logic              [NM-1:0][      NR-1:0] maint_stop_i,
    input  row_issue_t                               row_issue_i,
    input  col_issue_t                               col_issue_i,
    output int unsigned                              n_pass_o,
    output int unsigned                              n_fail_o,
    output int unsigned                              n_col_o,
    output int unsigned                              n_row_o,
    output int unsigned                              n_maint_o,
    output int unsigned                              n_drop_o,
    output int unsigned                              n_topcol_o,
    output int unsigned                              n_topoff_o
);
  import elb_pkg::*;
  import tb_cmd_sched_pkg::*;

  localparam int unsigned GUARD_LIMIT = 16;
  localparam int unsigned TOP_RUN = 16;  // top run guard (doc/units/cmd.rst, "Priority")
  localparam int unsigned MAX_PRINT = 40;

  tb_cmd_sched_ref m;

  // Order keys registered at the end of the cycle before (doc/units/cmd.rst, "Priority").
  logic [NB-1:0] k_real_q;
  logic [NB-1:0] k_hp_q;
  logic [NB-1:0] k_top_q;  // as the order takes it (0 while the top run guard is off)
  logic [NB-1:0] k_topraw_q;  // key_top of the registered requests
  int unsigned top_run;
  bit [63:0] exp_top;  // key_top of the requests of the expected pick
  bit exp_oth;  // a column request that is not top was eligible there
  logic [NB-1:0][CFG.ts_w-1:0] k_ts_q;

  // Expected grants of the cycle before (compared with the grant registers now).
  bit exp_valid;
  int exp_row;
  int exp_col;
  bank_req_t exp_row_req;
  bank_req_t exp_col_req;
  int exp_oldest;
  int exp_dropped;  // column winner dropped by the maintenance grant of its rank, or -1
  bit [63:0] exp_col_legal;
  bit [63:0] exp_row_legal;
  string exp_why[64];  // why a stage-1 request of the expected pick's cycle was not legal
  bank_req_t exp_s1[64];
  bit [63:0] granted_prev;  // banks granted in the cycle before (stale rule)

  // Grant registers of the cycle before and maintenance grants of the two cycles before (for the
  // issue checks).
  gnt_t prev_row_gnt;
  gnt_t prev_col_gnt;
  sched_req_t prev_row_rd;
  sched_req_t prev_col_rd;
  int msrc_d1;
  int msrc_d2;
  maint_req_t mreq_d1;
  maint_req_t mreq_d2;
  bit [7:0] stop_d1;

  // Bypass-guard model
  int unsigned guard_cnt;
  int guard_bank;

  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_col;
  int unsigned n_row;
  int unsigned n_maint;
  int unsigned n_drop;  // column winners dropped by a maintenance grant of their rank
  int unsigned n_topcol;  // column grants of top requests
  int unsigned n_topoff;  // orders registered with the top run guard off and a top key dropped
  bit cyc_ok;

  assign n_pass_o = n_pass;
  assign n_fail_o = n_fail;
  assign n_col_o = n_col;
  assign n_row_o = n_row;
  assign n_maint_o = n_maint;
  assign n_drop_o = n_drop;
  assign n_topcol_o = n_topcol;
  assign n_topoff_o = n_topoff;

  function automatic void fail(input string msg);
    n_fail++;
    cyc_ok = 1'b0;
    if (n_fail <= MAX_PRINT) $display("[%s] ERROR cycle %0d: %s", NAME, cycle_i, msg);
    if (n_fail == MAX_PRINT) $display("[%s] further errors not printed", NAME);
  endfunction

  function automatic string req_str(input int b, input bank_req_t r);
    return $sformatf("bank %0d %s hp %0d wr %0d ts %0h entry %0d", b, r.cmd.name(), r.hp, r.write,
                     r.ts, r.entry);
  endfunction

  function automatic void reset_state();
    m.reset();
    k_real_q = '0;
    k_top_q = '0;
    k_topraw_q = '0;
    top_run = 0;
    exp_top = '0;
    exp_oth = 1'b0;
    exp_valid = 1'b0;
    exp_row = -1;
    exp_col = -1;
    exp_oldest = -1;
    granted_prev = '0;
    prev_row_gnt = '0;
    prev_col_gnt = '0;
    msrc_d1 = -1;
    msrc_d2 = -1;
    stop_d1 = '0;
    guard_cnt = 0;
    guard_bank = -1;
  endfunction

  initial begin
    m = new(NR, CFG.num_bg, CFG.banks_per_bg, CFG.ts_w);
    n_pass = 0;
    n_fail = 0;
    n_col = 0;
    n_row = 0;
    n_maint = 0;
    n_drop = 0;
    n_topcol = 0;
    n_topoff = 0;
    reset_state();
  end

  function automatic bit gnt_match(input gnt_t g, input int b, input bank_req_t r);
    return g.valid && (int'(g.bank) == b) && (g.cmd == r.cmd) && (g.write == r.write) &&
        (g.entry == r.entry);
  endfunction

  // Issue registers of this cycle: the grant registers of the cycle before with the pool reads,
  // the maintenance grant of two cycles before.
  task automatic check_issue();
    // Row slot
    if (row_issue_i.valid !== (prev_row_gnt.valid || (msrc_d2 >= 0))) begin
      fail($sformatf(
           "row_issue.valid %0b, row grant register %0b, maintenance grant %0d",
           row_issue_i.valid,
           prev_row_gnt.valid,
           msrc_d2
           ));
    end else if (row_issue_i.valid) begin
      automatic row_issue_t ex = '0;
      ex.valid = 1'b1;
      if (msrc_d2 >= 0) begin
        automatic logic [17:0] a = mreq_d2.a;
        automatic int lr = 0;
        if ((mreq_d2.cmd == ELB_CMD_PREA) || (mreq_d2.cmd == ELB_CMD_ZQCL)) a[10] = 1'b1;
        if ((mreq_d2.cmd == ELB_CMD_PRE) || (mreq_d2.cmd == ELB_CMD_ZQCS)) a[10] = 1'b0;
        for (int r = NR - 1; r >= 0; r--) if (mreq_d2.cs[r]) lr = r;
        ex.cmd = mreq_d2.cmd;
        ex.maint = 1'b1;
        ex.cs = mreq_d2.cs;
        ex.bg = mreq_d2.bg;
        ex.ba = mreq_d2.ba;
        ex.a = a;
        ex.bank = $bits(ex.bank)'(m.flat(lr, int'(mreq_d2.bg), int'(mreq_d2.ba)));
      end else begin
        automatic int b = int'(prev_row_gnt.bank);
        ex.cmd = prev_row_gnt.cmd;
        ex.maint = 1'b0;
        ex.cs = NR'(1) << m.rank_of(b);
        ex.bank = prev_row_gnt.bank;
        ex.bg = $bits(ex.bg)'(m.bg_of(b));
        ex.ba = $bits(ex.ba)'(m.ba_of(b));
        ex.a = (prev_row_gnt.cmd == ELB_CMD_ACT) ? 18'(prev_row_rd.addr.row) : '0;
      end
      if (row_issue_i !== ex) fail($sformatf("row_issue %p, expected %p", row_issue_i, ex));
    end
    if ((msrc_d2 >= 0) && prev_row_gnt.valid) begin
      fail("a bank row grant register beside a maintenance grant of the same cycle");
    end
    // Column slot
    if (col_issue_i.valid !== prev_col_gnt.valid) begin
      fail($sformatf(
           "col_issue.valid %0b, column grant register %0b in the cycle before",
           col_issue_i.valid,
           prev_col_gnt.valid
           ));
    end else if (prev_col_gnt.valid) begin
      if ((col_issue_i.cmd !== prev_col_gnt.cmd) || (col_issue_i.req !== prev_col_rd)) begin
        fail($sformatf(
             "col_issue cmd %s req %p, expected %s %p",
             col_issue_i.cmd.name(),
             col_issue_i.req,
             prev_col_gnt.cmd.name(),
             prev_col_rd
             ));
      end
    end
  endtask

  // Grant registers of this cycle (granted in g = cycle_i - 1): against the expected pick of g,
  // the DDR4 rules, then recorded into the history.
  task automatic check_grants();
    automatic int g = cycle_i - 1;
    automatic int dut_row = row_gnt_i.valid ? int'(row_gnt_i.bank) : -1;
    automatic int dut_col = col_gnt_i.valid ? int'(col_gnt_i.bank) : -1;
    automatic string s;
    m.tm = csr_i.tm;
    if (row_gnt_i.valid && !((row_gnt_i.cmd == ELB_CMD_ACT) || (row_gnt_i.cmd == ELB_CMD_PRE)))
      fail($sformatf("row_gnt_o carries %s", row_gnt_i.cmd.name()));
    if (col_gnt_i.valid && !tb_cmd_sched_ref::is_col(col_gnt_i.cmd))
      fail($sformatf("col_gnt_o carries %s", col_gnt_i.cmd.name()));
    if (row_gnt_i.valid && col_gnt_i.valid && (row_gnt_i.bank == col_gnt_i.bank))
      fail($sformatf("row and column grant to bank %0d in one cycle", dut_row));
    if (exp_valid && pick_en_i) begin
      if ((exp_row >= 0) != row_gnt_i.valid || (exp_row >= 0 && !gnt_match(
              row_gnt_i, exp_row, exp_row_req
          ))) begin
        fail($sformatf(
             "row grant of cycle %0d: %s, expected %s%s",
             g,
             row_gnt_i.valid ? $sformatf(
                 "bank %0d %s entry %0d", dut_row, row_gnt_i.cmd.name(), row_gnt_i.entry
             ) : "none",
             (exp_row >= 0) ? req_str(
                 exp_row, exp_row_req
             ) : "none",
             ""
             ));
        if (dut_row >= 0)
          $display(
              "[%s]   granted one: %s, legal %0d %s",
              NAME,
              req_str(
                  dut_row, exp_s1[dut_row]
              ),
              exp_row_legal[dut_row],
              exp_why[dut_row]
          );
      end
      if ((exp_col >= 0) != col_gnt_i.valid || (exp_col >= 0 && !gnt_match(
              col_gnt_i, exp_col, exp_col_req
          ))) begin
        fail($sformatf(
             "column grant of cycle %0d: %s, expected %s; guard %0d/%0d; winner dropped %0d",
             g,
             col_gnt_i.valid ? $sformatf(
                 "bank %0d %s entry %0d", dut_col, col_gnt_i.cmd.name(), col_gnt_i.entry
             ) : "none",
             (exp_col >= 0) ? req_str(
                 exp_col, exp_col_req
             ) : "none",
             guard_cnt,
             guard_bank,
             exp_dropped
             ));
        if (dut_col >= 0)
          $display(
              "[%s]   granted one: %s, legal %0d %s",
              NAME,
              req_str(
                  dut_col, exp_s1[dut_col]
              ),
              exp_col_legal[dut_col],
              exp_why[dut_col]
          );
      end
    end
    // DDR4 rules of what was granted, against the history before g.
    if (row_gnt_i.valid) begin
      s = m.bank_row_reason(dut_row, row_gnt_i.cmd, g, stop_d1);
      if (s == "") s = m.bank_timing_reason(dut_row, row_gnt_i.cmd, int'(row_rd_i.addr.row), g);
      if (s != "")
        fail($sformatf("timing: granted %s bank %0d: %s", row_gnt_i.cmd.name(), dut_row, s));
    end
    if (col_gnt_i.valid) begin
      s = m.col_reason(dut_col, col_gnt_i.cmd, g, stop_d1, (msrc_d1 >= 0) ? 8'(mreq_d1.cs) : 8'h0);
      if (s == "") s = m.bank_timing_reason(dut_col, col_gnt_i.cmd, int'(col_rd_i.addr.row), g);
      if (s != "")
        fail($sformatf("timing: granted %s bank %0d: %s", col_gnt_i.cmd.name(), dut_col, s));
    end
    if (row_gnt_i.valid) begin
      m.record(row_gnt_i.cmd, 1'b0, 8'(1) << m.rank_of(dut_row), dut_row, int'(row_rd_i.addr.row),
               -1, g);
      n_row++;
    end
    if (col_gnt_i.valid) begin
      m.record(col_gnt_i.cmd, 1'b0, 8'(1) << m.rank_of(dut_col), dut_col, 0, -1, g);
      n_col++;
    end
    // Bypass-guard state, following the column grants actually given.
    if (exp_valid) begin
      if (exp_oldest < 0) guard_cnt = 0;
      else if (dut_col == exp_oldest) guard_cnt = 0;
      else if (dut_col >= 0) guard_cnt = (guard_cnt < GUARD_LIMIT) ? guard_cnt + 1 : guard_cnt;
      guard_bank = exp_oldest;
      // Top run guard: column grants of top requests while another column request was eligible
      // count; a column grant of another request clears the count.
      if ((dut_col >= 0) && exp_top[dut_col]) n_topcol++;
      if ((dut_col >= 0) && !exp_top[dut_col]) top_run = 0;
      else if ((dut_col >= 0) && exp_oth && (top_run < TOP_RUN)) top_run++;
    end
    granted_prev = '0;
    if (dut_row >= 0) granted_prev[dut_row] = 1'b1;
    if (dut_col >= 0) granted_prev[dut_col] = 1'b1;
  endtask

  // Maintenance grant of this cycle and the expected row and column picks of this cycle.
  task automatic pick_cycle();
    automatic int g = cycle_i;
    automatic bit [7:0] stop = '0;
    automatic int exp_m = -1;
    automatic int dut_m = -1;
    automatic bit [7:0] mcs = '0;
    automatic bit [63:0] row_legal = '0;
    automatic bit [63:0] col_legal = '0;
    automatic bit [63:0] elig = '0;
    for (int s = 0; s < NM; s++) stop |= 8'(maint_stop_i[s]);
    if (!$onehot0(maint_ready_i)) fail($sformatf("maint_ready_o not one-hot: %b", maint_ready_i));
    if ((maint_ready_i & ~maint_valid_i) != '0) fail("maintenance grant without a request");
    for (int s = 0; s < NM; s++) if (maint_ready_i[s]) dut_m = s;
    for (int s = 0; s < NM; s++) begin
      if (maint_valid_i[s] && (exp_m < 0)) begin
        if (m.maint_reason(
                maint_i[s].cmd, 8'(maint_i[s].cs), int'(maint_i[s].bg), int'(maint_i[s].ba), g
            ) == "") begin
          exp_m = s;
        end
      end
    end
    if (pick_en_i && (dut_m != exp_m)) begin
      automatic string why = "";
      if (dut_m >= 0) begin
        why = m.maint_reason(
            maint_i[dut_m].cmd,
            8'(maint_i[dut_m].cs),
            int'(maint_i[dut_m].bg),
            int'(maint_i[dut_m].ba),
            g
        );
      end
      fail($sformatf(
           "maintenance grant to source %0d, expected %0d (valid %b; %s%s)",
           dut_m,
           exp_m,
           maint_valid_i,
           (dut_m >= 0) ? maint_i[dut_m].cmd.name() : "-",
           (why != "") ? {"; granted one illegal: ", why} : ""
           ));
      if ((exp_m >= 0) && (n_fail <= MAX_PRINT)) begin
        $display("[%s]   expected %s cs %b; at the boundary:%s", NAME, maint_i[exp_m].cmd.name(),
                 maint_i[exp_m].cs, m.boundary(maint_i[exp_m].cmd, 8'(maint_i[exp_m].cs), g));
        for (int r = 0; r < NR; r++) $display("[%s]   %s", NAME, m.rank_state(r));
      end
    end
    if (dut_m >= 0) mcs = 8'(maint_i[dut_m].cs);
    // Pick keys: the keys registered at the end of the cycle before, the types of the request
    // registers of this cycle.
    for (int b = 0; b < NB; b++) begin
      m.c_cmd[b]  = bank_req_i[b].cmd;
      m.c_real[b] = k_real_q[b];
      m.c_hp[b]   = k_hp_q[b];
      m.c_top[b]  = k_top_q[b];
      m.c_ts[b]   = 32'(k_ts_q[b]);
    end
    for (int b = 0; b < NB; b++) begin
      automatic elb_cmd_e c = bank_req_i[b].cmd;
      automatic int r = m.rank_of(b);
      exp_s1[b]  = bank_req_i[b];
      exp_why[b] = !bank_req_valid_i[b] ? "(no request)" : granted_prev[b] ? "(stale)" : "";
      if (!bank_req_valid_i[b] || granted_prev[b]) continue;
      if ((c == ELB_CMD_ACT) || (c == ELB_CMD_PRE)) begin
        exp_why[b] = (dut_m >= 0) ? "maintenance grant" : m.bank_row_reason(b, c, g, stop);
        if ((c == ELB_CMD_ACT) && act_block_i[r]) exp_why[b] = "act_block";
        row_legal[b] = (exp_why[b] == "");
      end else if (tb_cmd_sched_ref::is_col(c)) begin
        // The column pick runs beside the maintenance arbitration: legality without this cycle's
        // maintenance grant, the winner dropped below when it is to one of its ranks.
        exp_why[b] = m.col_reason(b, c, g, stop, 8'h0);
        col_legal[b] = (exp_why[b] == "");
        // Bypass-guard eligibility does not look at this cycle's maintenance grant either.
        elig[b] = m.col_eligible(b, c, g, stop, 8'h0);
      end
    end
    if (guard_cnt >= GUARD_LIMIT) col_legal &= (guard_bank >= 0) ? (64'd1 << guard_bank) : '0;
    exp_col_legal = col_legal;
    exp_row_legal = row_legal;
    exp_row = m.pick(row_legal, 1'b1);
    exp_col = m.pick(col_legal, 1'b1);
    exp_oldest = m.pick(elig, 1'b0);
    exp_top = 64'(k_topraw_q);
    exp_oth = (elig & ~64'(k_topraw_q)) != '0;
    exp_dropped = -1;
    if ((exp_col >= 0) && mcs[m.rank_of(exp_col)]) begin
      exp_why[exp_col] = "column winner to the rank of a maintenance grant (dropped)";
      exp_dropped = exp_col;
      exp_col = -1;
      n_drop++;
    end
    if (exp_row >= 0) exp_row_req = bank_req_i[exp_row];
    if (exp_col >= 0) exp_col_req = bank_req_i[exp_col];
    exp_valid = 1'b1;
    // A maintenance grant of this cycle goes into the history after the picks.
    if (dut_m >= 0) begin
      automatic int lr = 0;
      for (int r = NR - 1; r >= 0; r--) if (maint_i[dut_m].cs[r]) lr = r;
      m.record(maint_i[dut_m].cmd, 1'b1, 8'(maint_i[dut_m].cs), m.flat(
               lr, int'(maint_i[dut_m].bg), int'(maint_i[dut_m].ba)),
               int'(maint_i[dut_m].a[CFG.row_w-1:0]), dut_m, g);
      n_maint++;
    end
    msrc_d2 = msrc_d1;
    mreq_d2 = mreq_d1;
    msrc_d1 = dut_m;
    if (dut_m >= 0) mreq_d1 = maint_i[dut_m];
    stop_d1 = stop;
  endtask

  // Diagnosis for the watchdog: why each pending maintenance request is not legal.
  function automatic void dump_maint();
    for (int s = 0; s < NM; s++) begin
      if (maint_valid_i[s]) begin
        $display("[%s]   source %0d: %s cs %b bg %0d ba %0d: %s", NAME, s, maint_i[s].cmd.name(),
                 maint_i[s].cs, maint_i[s].bg, maint_i[s].ba, m.maint_reason(
                 maint_i[s].cmd, 8'(maint_i[s].cs), int'(maint_i[s].bg), int'(maint_i[s].ba),
                 cycle_i));
      end
    end
    $display("[%s]   stop %p valid %b", NAME, maint_stop_i, bank_req_valid_i);
  endfunction

  // Cycle trace for diagnosis: +TRACE_CFG=<name> +TRACE_FROM=<c> +TRACE_TO=<c>.
  string trace_cfg;
  int trace_from;
  int trace_to;
  initial begin
    if (!$value$plusargs("TRACE_CFG=%s", trace_cfg)) trace_cfg = "";
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
  end

  function automatic void trace();
    string s;
    s = $sformatf(
        "[%s] trace %0d: row_gnt %s col_gnt %s; req",
        NAME,
        cycle_i,
        row_gnt_i.valid ? $sformatf(
            "%0d:%s", row_gnt_i.bank, row_gnt_i.cmd.name()
        ) : "-",
        col_gnt_i.valid ? $sformatf(
            "%0d:%s", col_gnt_i.bank, col_gnt_i.cmd.name()
        ) : "-"
    );
    for (int b = 0; b < NB; b++) begin
      if (bank_req_valid_i[b]) begin
        s = {s, $sformatf(" %0d:%s%s", b, bank_req_i[b].cmd.name(), key_real_i[b] ? "" : "~")};
      end
    end
    for (int k = 0; k < NM; k++) begin
      if (maint_valid_i[k]) begin
        s = {
          s,
          $sformatf(
              " m%0d:%s cs %b%s",
              k,
              maint_i[k].cmd.name(),
              maint_i[k].cs,
              maint_ready_i[k] ? "*" : ""
          )
        };
      end
    end
    $display("%s", s);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      cyc_ok = 1'b1;
      check_issue();
      check_grants();
      pick_cycle();
      if (cyc_ok) n_pass++;
      if ((trace_cfg == NAME) && (cycle_i >= trace_from) && (cycle_i <= trace_to)) trace();
      // Order keys of this cycle, registered for the pick of the next one.
      k_real_q = key_real_i;
      k_hp_q   = key_hp_i;
      k_top_q  = (top_run >= TOP_RUN) ? '0 : key_top_i;
      if ((top_run >= TOP_RUN) && (key_top_i != '0)) n_topoff++;
      k_topraw_q = key_top_i;
      k_ts_q = key_ts_i;
      prev_row_gnt = row_gnt_i;
      prev_col_gnt = col_gnt_i;
      prev_row_rd = row_rd_i;
      prev_col_rd = col_rd_i;
    end
  end

endmodule : tb_cmd_sched_chk
