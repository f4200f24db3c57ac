// tb_bank_ref: reference model of the bank machines (doc/units/bank.rst), kept by the test
// bench from the grants it gives and the maintenance commands it issues. Per bank it holds the
// state (closed, open) and the bounds of the state table as absolute grant cycles: a request in
// cycle q is allowed when the grant it asks for, in q + 1, is at or after the bound. Own commands
// take effect at the end of the cycle in which their grant is seen (grant cycle + 1),
// maintenance commands at the end of the cycle in which they are issued (grant cycle + 2); after
// an own command granted in g every bound is at least g + 3, except a column after a column. The
// row-hit lag (HIT_LAG) raises the column and PRE bounds after an ACT. Per rank it keeps the use
// order of the adaptive policy. It answers, for one cycle, the command each bank must compute by
// the request rule (with rule 1: a grant or maintenance command in flight) for its request
// register, and the expected rank_idle. Configuration sizes are constructor arguments.
class tb_bank_ref;
  localparam int NEVER = -1000000;

  int nr;
  int nbg;
  int bpg;
  int bpr;
  int nb;
  int hit_lag;
  elb_pkg::elb_timing_t tm;
  int policy;  // elb_page_e; code 3 acts as open
  bit close_req;

  // Per-bank state and bounds (grant cycles)
  bit open_b[];
  int act_at[];  // ACT allowed for a grant from this cycle
  int col_at[];  // column allowed from this cycle
  int pre_at[];  // PRE allowed from this cycle
  longint use_key[];  // adaptive policy: larger is more recent
  bit had_col[];  // a column grant since the bank's last ACT (row-hit event)
  bit ev_prev[];  // a rule-1 event (grant or maintenance command) was seen in the cycle before

  // Inputs of the cycle being evaluated (filled by the test bench)
  bit c_valid[];
  bit c_hit[];
  bit c_write[];
  bit c_more[];
  bit hit[];
  bit mhit[];  // a maintenance PREA / PRE / ACT of the bank is in issue
  bit rgnt[];  // row_gnt_i names the bank
  bit cgnt[];  // col_gnt_i names the bank
  bit cgnt_ap[];  // ... with RDA or WRA

  function new(input int nr_i, input int nbg_i, input int bpg_i, input int hit_lag_i);
    nr = nr_i;
    nbg = nbg_i;
    bpg = bpg_i;
    bpr = nbg * bpg;
    nb = nr * bpr;
    hit_lag = hit_lag_i;
    open_b = new[nb];
    act_at = new[nb];
    col_at = new[nb];
    pre_at = new[nb];
    use_key = new[nb];
    had_col = new[nb];
    ev_prev = new[nb];
    c_valid = new[nb];
    c_hit = new[nb];
    c_write = new[nb];
    c_more = new[nb];
    hit = new[nb];
    mhit = new[nb];
    rgnt = new[nb];
    cgnt = new[nb];
    cgnt_ap = new[nb];
    policy = 0;
    close_req = 1'b0;
    reset();
  endfunction

  // Reset: every bank closed, every timer expired, order by bank index.
  function void reset();
    for (int b = 0; b < nb; b++) begin
      open_b[b] = 1'b0;
      act_at[b] = NEVER;
      col_at[b] = NEVER;
      pre_at[b] = NEVER;
      use_key[b] = longint'(ba_of(b) + bg_of(b) * bpg) - longint'(bpr);
      had_col[b] = 1'b0;
      ev_prev[b] = 1'b0;
      c_valid[b] = 1'b0;
      c_hit[b] = 1'b0;
      c_write[b] = 1'b0;
      c_more[b] = 1'b0;
      hit[b] = 1'b0;
      mhit[b] = 1'b0;
      rgnt[b] = 1'b0;
      cgnt[b] = 1'b0;
      cgnt_ap[b] = 1'b0;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------------------------
  function int rank_of(input int b);
    return b / bpr;
  endfunction
  function int bg_of(input int b);
    return (b / bpg) % nbg;
  endfunction
  function int ba_of(input int b);
    return b % bpg;
  endfunction
  function int flat(input int r, input int bg, input int ba);
    return (r * nbg + bg) * bpg + ba;
  endfunction
  static function int imax(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Allowed for a grant in cycle g.
  function bit act_ok(input int b, input int g);
    return g >= act_at[b];
  endfunction
  function bit col_ok(input int b, input int g);
    return g >= col_at[b];
  endfunction
  function bit pre_ok(input int b, input int g);
    return g >= pre_at[b];
  endfunction

  function bit closed_policy();
    return policy == int'(elb_pkg::ELB_PAGE_CLOSED);
  endfunction
  function bit adaptive_policy();
    return policy == int'(elb_pkg::ELB_PAGE_ADAPTIVE);
  endfunction

  // Eligible for a policy precharge (doc/units/bank.rst, "Page policy and idle-bank close"):
  // open (state register), no candidate, no queued hit, no grant of the bank seen in the cycle.
  function bit eligible(input int b);
    return open_b[b] && !c_valid[b] && !hit[b] && !rgnt[b] && !cgnt[b];
  endfunction

  // Adaptive policy: bank b is the least recently used eligible bank of its rank.
  function bit lru_pick(input int b);
    int r;
    r = rank_of(b);
    for (int k = 0; k < bpr; k++) begin
      int o;
      o = r * bpr + k;
      if ((o != b) && eligible(o) && (use_key[o] < use_key[b])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Request rule in cycle t: the expected command of bank b, NOP for no request; pol is set
  // for a policy precharge; now: the ACT would also be allowed for a grant in t (information).
  // ------------------------------------------------------------------------------------------
  function elb_pkg::elb_cmd_e expect_cmd(input int b, input int t, output bit pol, output bit now);
    bit col_only;
    elb_pkg::elb_cmd_e c;
    pol = 1'b0;
    now = 1'b0;
    c   = elb_pkg::ELB_CMD_NOP;
    if (mhit[b] || rgnt[b] || cgnt_ap[b]) return elb_pkg::ELB_CMD_NOP;
    col_only = cgnt[b];
    if (c_valid[b]) begin
      if (!open_b[b]) begin
        if (!col_only && act_ok(b, t + 1)) c = elb_pkg::ELB_CMD_ACT;
      end else if (c_hit[b]) begin
        if (col_ok(b, t + 1)) begin
          if (c_write[b])
            c = (closed_policy() && !c_more[b]) ? elb_pkg::ELB_CMD_WRA : elb_pkg::ELB_CMD_WR;
          else c = (closed_policy() && !c_more[b]) ? elb_pkg::ELB_CMD_RDA : elb_pkg::ELB_CMD_RD;
        end
      end else if (!col_only && pre_ok(b, t + 1)) begin
        c = elb_pkg::ELB_CMD_PRE;
      end
    end else if (!col_only && eligible(b) && pre_ok(b, t + 1)) begin
      if (close_req || closed_policy() || (adaptive_policy() && lru_pick(b))) begin
        pol = 1'b1;
        c   = elb_pkg::ELB_CMD_PRE;
      end
    end
    now = (c == elb_pkg::ELB_CMD_ACT) && act_ok(b, t) && !ev_prev[b];
    return c;
  endfunction

  // Expected rank_idle in cycle t (doc/units/bank.rst, "Outputs"); req_prev: a request register
  // of the rank is valid in t. The ACT of a closed bank is allowed for a grant in t: its bound
  // met in t and no grant or maintenance command of the bank seen in t - 1.
  function bit rank_idle(input int r, input int t, input bit req_prev);
    if (req_prev) return 1'b0;
    for (int k = 0; k < bpr; k++) begin
      int b;
      b = r * bpr + k;
      if (open_b[b] || !act_ok(b, t) || ev_prev[b] || mhit[b] || rgnt[b] || cgnt[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State updates at the end of a cycle; g is the grant cycle of the command
  // ------------------------------------------------------------------------------------------
  function void do_act(input int b, input int g, input int floor);
    open_b[b]  = 1'b1;
    col_at[b]  = imax(g + imax(int'(tm.rcd), hit_lag + 1), floor);
    pre_at[b]  = imax(g + imax(int'(tm.ras), hit_lag + 1), floor);
    act_at[b]  = imax(act_at[b], imax(g + int'(tm.rc), floor));
    had_col[b] = 1'b0;
  endfunction

  function void do_pre(input int b, input int g, input int floor);
    open_b[b] = 1'b0;
    act_at[b] = imax(act_at[b], imax(g + int'(tm.rp), floor));
  endfunction

  // Own command of bank b granted in g, seen in t = g + 1.
  function bit own_grant(input int b, input elb_pkg::elb_cmd_e c, input int g, input int t);
    bit rh;
    rh = 1'b0;
    case (c)
      elb_pkg::ELB_CMD_ACT: begin
        do_act(b, g, g + 3);
        use_key[b] = 2 * longint'(t);
      end
      elb_pkg::ELB_CMD_PRE: do_pre(b, g, g + 3);
      default: begin
        int p;
        rh = had_col[b];
        had_col[b] = 1'b1;
        use_key[b] = 2 * longint'(t) + 1;
        if ((c == elb_pkg::ELB_CMD_RDA) || (c == elb_pkg::ELB_CMD_WRA)) begin
          // P from the PRE timer in g + 1: the PRE bound, at least g + 2.
          p = imax(g + 2, pre_at[b]);
          open_b[b] = 1'b0;
          act_at[b] = imax(act_at[b],
                           g + ((c == elb_pkg::ELB_CMD_RDA) ? int'(tm.rda_act) : int'(tm.wra_act)));
          act_at[b] = imax(act_at[b], imax(p + int'(tm.rp), g + 3));
        end else if (c == elb_pkg::ELB_CMD_RD) begin
          pre_at[b] = imax(pre_at[b], imax(g + int'(tm.rtp), g + 3));
        end else begin
          pre_at[b] = imax(pre_at[b], imax(g + int'(tm.wtp), g + 3));
        end
      end
    endcase
    return rh;
  endfunction

  // Maintenance command issued in t (granted in t - 2).
  function void maint(input elb_pkg::elb_cmd_e c, input bit [7:0] cs, input int bg, input int ba,
                      input int t);
    for (int r = 0; r < nr; r++) begin
      if (cs[r]) begin
        case (c)
          elb_pkg::ELB_CMD_PREA: for (int k = 0; k < bpr; k++) do_pre(r * bpr + k, t - 2, NEVER);
          elb_pkg::ELB_CMD_PRE: do_pre(flat(r, bg, ba), t - 2, NEVER);
          elb_pkg::ELB_CMD_ACT: do_act(flat(r, bg, ba), t - 2, NEVER);
          default: ;
        endcase
      end
    end
  endfunction

  // Banks a maintenance command in issue addresses (for the request rule and the outputs).
  function bit maint_hits(input elb_pkg::elb_cmd_e c, input bit [7:0] cs, input int bg,
                          input int ba, input int b);
    if (!cs[rank_of(b)]) return 1'b0;
    if (c == elb_pkg::ELB_CMD_PREA) return 1'b1;
    if ((c == elb_pkg::ELB_CMD_PRE) || (c == elb_pkg::ELB_CMD_ACT)) begin
      return (bg_of(b) == bg) && (ba_of(b) == ba);
    end
    return 1'b0;
  endfunction

  function string bank_str(input int b, input int t);
    return $sformatf(
        "bank %0d %s act_at %0d col_at %0d pre_at %0d use %0d ev_prev %0d",
        b,
        open_b[b] ? "open" : "closed",
        act_at[b] - t,
        col_at[b] - t,
        pre_at[b] - t,
        use_key[b],
        ev_prev[b]
    );
  endfunction

endclass : tb_bank_ref
