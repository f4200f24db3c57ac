// tb_cmd_sched_ref: reference model of the command scheduler's rules (doc/units/cmd.rst), kept
// by the checker. It holds the command history in grant cycles per rank, bank group and bank,
// answers "may command X be granted in cycle g" with the first rule that forbids it (or ""), and
// gives the pairwise pick order (top, hp, age by wrap-safe stamp compare, type PRE > ACT > RD >
// WR, lower index).
// Configuration sizes are constructor arguments, so the class serves both configurations.
class tb_cmd_sched_ref;
  localparam int NEVER = -1000000;

  int nr;
  int nbg;
  int bpg;
  int bpr;
  int nb;
  int ts_w;
  elb_pkg::elb_timing_t tm;

  // History
  int last_col[];  // [(r * nbg + bg) * 2 + (0 RD, 1 WR)]
  int last_act[];  // [r * nbg + bg]
  int act4[];  // [r * 4 + k], k = 0 the latest
  int last_any[];
  int last_actcol[];
  int last_maint[];
  int ref_until[];
  int zq_until[];
  int zqcs_until[];
  int xp_until[];
  int xs_until[];
  int xsdll_until[];
  int mrd_until[];
  int mod_until[];
  int cke_until[];
  bit pd[];
  bit sr[];
  bit open_b[];
  int b_act[];
  int b_row[];  // open row (from the ACT), for the column-to-open-row check
  int b_rd_sa[];  // last RD / RDA since the bank's last ACT (PREA rule, auto-precharge bound)
  int b_wr_sa[];  // last WR / WRA since the bank's last ACT
  int ap_at[];  // internal precharge of a pending auto-precharge, NEVER when none
  int idle_at[];  // precharge complete: rp after PRE / PREA, max(rda_act / wra_act, P + rp)
                  // after RDA / WRA with P the internal precharge (tRAS lockout)

  // Candidates of the current cycle (filled by the checker before a pick)
  elb_pkg::elb_cmd_e c_cmd[];
  bit c_real[];
  bit c_hp[];
  bit c_top[];
  int unsigned c_ts[];

  function new(input int nr_i, input int nbg_i, input int bpg_i, input int ts_w_i);
    nr = nr_i;
    nbg = nbg_i;
    bpg = bpg_i;
    bpr = nbg * bpg;
    nb = nr * bpr;
    ts_w = ts_w_i;
    last_col = new[nr * nbg * 2];
    last_act = new[nr * nbg];
    act4 = new[nr * 4];
    last_any = new[nr];
    last_actcol = new[nr];
    last_maint = new[nr];
    ref_until = new[nr];
    zq_until = new[nr];
    zqcs_until = new[nr];
    xp_until = new[nr];
    xs_until = new[nr];
    xsdll_until = new[nr];
    mrd_until = new[nr];
    mod_until = new[nr];
    cke_until = new[nr];
    pd = new[nr];
    sr = new[nr];
    open_b = new[nb];
    b_act = new[nb];
    b_row = new[nb];
    b_rd_sa = new[nb];
    b_wr_sa = new[nb];
    ap_at = new[nb];
    idle_at = new[nb];
    c_cmd = new[nb];
    c_real = new[nb];
    c_hp = new[nb];
    c_top = new[nb];
    c_ts = new[nb];
    reset();
  endfunction

  function void reset();
    foreach (last_col[i]) last_col[i] = NEVER;
    foreach (last_act[i]) last_act[i] = NEVER;
    foreach (act4[i]) act4[i] = NEVER;
    for (int r = 0; r < nr; r++) begin
      last_any[r] = NEVER;
      last_actcol[r] = NEVER;
      last_maint[r] = NEVER;
      ref_until[r] = NEVER;
      zq_until[r] = NEVER;
      zqcs_until[r] = NEVER;
      xp_until[r] = NEVER;
      xs_until[r] = NEVER;
      xsdll_until[r] = NEVER;
      mrd_until[r] = NEVER;
      mod_until[r] = NEVER;
      cke_until[r] = NEVER;
      pd[r] = 1'b0;
      sr[r] = 1'b0;
    end
    for (int b = 0; b < nb; b++) begin
      open_b[b]  = 1'b0;
      b_act[b]   = NEVER;
      b_row[b]   = 0;
      b_rd_sa[b] = NEVER;
      b_wr_sa[b] = NEVER;
      ap_at[b]   = NEVER;
      idle_at[b] = NEVER;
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
  static function int d(input int unsigned v);
    return (v < 1) ? 1 : int'(v);
  endfunction
  static function bit is_col(input elb_pkg::elb_cmd_e c);
    return (c == elb_pkg::ELB_CMD_RD) || (c == elb_pkg::ELB_CMD_RDA) ||
           (c == elb_pkg::ELB_CMD_WR) || (c == elb_pkg::ELB_CMD_WRA);
  endfunction
  static function bit is_wr(input elb_pkg::elb_cmd_e c);
    return (c == elb_pkg::ELB_CMD_WR) || (c == elb_pkg::ELB_CMD_WRA);
  endfunction
  static function bit is_pwr(input elb_pkg::elb_cmd_e c);
    return (c == elb_pkg::ELB_CMD_PDE) || (c == elb_pkg::ELB_CMD_SRE) ||
           (c == elb_pkg::ELB_CMD_PDX) || (c == elb_pkg::ELB_CMD_SRX);
  endfunction
  static function bit needs_idle(input elb_pkg::elb_cmd_e c);
    return (c == elb_pkg::ELB_CMD_REF) || (c == elb_pkg::ELB_CMD_MRS) ||
           (c == elb_pkg::ELB_CMD_ZQCL) || (c == elb_pkg::ELB_CMD_ZQCS) ||
           (c == elb_pkg::ELB_CMD_SRE) || (c == elb_pkg::ELB_CMD_PDE);
  endfunction

  // Column distance from class a_wr to class b_wr (a constraint of 0 or 1 means 1).
  function int col_dist(input bit a_wr, input bit b_wr, input bit same_rank, input bit same_bg);
    int ccd;
    if (!same_rank) begin
      if (!a_wr && !b_wr) return d(tm.rd_rd_rank);
      if (a_wr && b_wr) return d(tm.wr_wr_rank);
      if (!a_wr && b_wr) return d(tm.rd_wr_rank);
      return d(tm.wr_rd_rank);
    end
    ccd = same_bg ? int'(tm.ccd_l) : int'(tm.ccd_s);
    if (a_wr == b_wr) return d(ccd);
    if (a_wr) return d(imax(ccd, same_bg ? int'(tm.wtr_l) : int'(tm.wtr_s)));
    return d(imax(ccd, int'(tm.rtw)));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Rules: each returns "" when the command may be granted in cycle g
  // ------------------------------------------------------------------------------------------
  // Every command to rank r: maintenance timing, power states, the cycle after a maintenance
  // grant.
  function string rank_reason(input int r, input elb_pkg::elb_cmd_e c, input bit col, input int g);
    if (last_maint[r] == g - 1) return $sformatf("rank %0d: maintenance grant in %0d", r, g - 1);
    if (pd[r] && (c != elb_pkg::ELB_CMD_PDX)) return $sformatf("rank %0d in power-down", r);
    if (sr[r] && (c != elb_pkg::ELB_CMD_SRX)) return $sformatf("rank %0d in self-refresh", r);
    if ((c == elb_pkg::ELB_CMD_PDX) && !pd[r]) return $sformatf("PDX, rank %0d not in PD", r);
    if ((c == elb_pkg::ELB_CMD_SRX) && !sr[r]) return $sformatf("SRX, rank %0d not in SR", r);
    if (g < ref_until[r]) return $sformatf("rank %0d: tRFC until %0d", r, ref_until[r]);
    if (g < zq_until[r]) return $sformatf("rank %0d: tZQinit/oper until %0d", r, zq_until[r]);
    if (g < zqcs_until[r]) return $sformatf("rank %0d: tZQCS until %0d", r, zqcs_until[r]);
    if (g < xp_until[r]) return $sformatf("rank %0d: tXP until %0d", r, xp_until[r]);
    if (col && (g < xsdll_until[r]))
      return $sformatf("rank %0d: tXSDLL until %0d", r, xsdll_until[r]);
    if (!col && (g < xs_until[r])) return $sformatf("rank %0d: tXS until %0d", r, xs_until[r]);
    if ((c == elb_pkg::ELB_CMD_MRS) && (g < mrd_until[r])) begin
      return $sformatf("rank %0d: tMRD until %0d", r, mrd_until[r]);
    end
    if ((c != elb_pkg::ELB_CMD_MRS) && (g < mod_until[r])) begin
      return $sformatf("rank %0d: tMOD until %0d", r, mod_until[r]);
    end
    if (is_pwr(c) && (g < cke_until[r]))
      return $sformatf("rank %0d: tCKE until %0d", r, cke_until[r]);
    return "";
  endfunction

  // A bank-machine command to rank r also waits for the cycle in which the bank machines see a
  // maintenance command on the issue register (two cycles after its grant).
  function string bank_rank_reason(input int r, input elb_pkg::elb_cmd_e c, input bit col,
                                   input int g);
    if (last_maint[r] == g - 2) return $sformatf("rank %0d: maintenance grant in %0d", r, g - 2);
    return rank_reason(r, c, col, g);
  endfunction

  // Column command of bank b; stop and mcs are rank masks (stopped, maintenance grant in g).
  function string col_reason(input int b, input elb_pkg::elb_cmd_e c, input int g,
                             input bit [7:0] stop, input bit [7:0] mcs);
    int r;
    int bg;
    string s;
    r  = rank_of(b);
    bg = bg_of(b);
    s  = bank_rank_reason(r, c, 1'b1, g);
    if (s != "") return s;
    if (stop[r]) return $sformatf("column command to stopped rank %0d", r);
    if (mcs[r]) return $sformatf("column command beside a maintenance grant to rank %0d", r);
    for (int r2 = 0; r2 < nr; r2++) begin
      for (int bg2 = 0; bg2 < nbg; bg2++) begin
        for (int k = 0; k < 2; k++) begin
          int lt;
          int dd;
          lt = last_col[(r2*nbg+bg2)*2+k];
          dd = col_dist(k == 1, is_wr(c), r2 == r, bg2 == bg);
          if ((lt != NEVER) && (g < lt + dd)) begin
            return $sformatf(
                "%s at %0d (rank %0d bg %0d) -> %s (rank %0d bg %0d) needs %0d",
                (k == 1) ? "WR" : "RD",
                lt,
                r2,
                bg2,
                is_wr(
                    c
                ) ? "WR" : "RD",
                r,
                bg,
                dd
            );
          end
        end
      end
    end
    return "";
  endfunction

  function string act_reason(input int b, input bit maint, input int g, input bit [7:0] stop);
    int r;
    int bg;
    string s;
    r = rank_of(b);
    bg = bg_of(b);
    s = maint ? rank_reason(r, elb_pkg::ELB_CMD_ACT, 1'b0, g) :
        bank_rank_reason(r, elb_pkg::ELB_CMD_ACT, 1'b0, g);
    if (s != "") return s;
    if (!maint && stop[r]) return $sformatf("ACT to stopped rank %0d", r);
    for (int bg2 = 0; bg2 < nbg; bg2++) begin
      int lt;
      int dd;
      lt = last_act[r*nbg+bg2];
      dd = d((bg2 == bg) ? tm.rrd_l : tm.rrd_s);
      if ((lt != NEVER) && (g < lt + dd)) begin
        return $sformatf(
            "ACT at %0d (rank %0d bg %0d) -> ACT bg %0d needs %s = %0d",
            lt,
            r,
            bg2,
            bg,
            (bg2 == bg) ? "rrd_l" : "rrd_s",
            dd
        );
      end
    end
    if ((act4[r*4+3] != NEVER) && (g < act4[r*4+3] + d(tm.faw))) begin
      return $sformatf(
          "tFAW: fifth ACT to rank %0d, ACTs at %0d %0d %0d %0d, faw %0d",
          r,
          act4[r*4+3],
          act4[r*4+2],
          act4[r*4+1],
          act4[r*4],
          d(
              tm.faw
          )
      );
    end
    if (maint) begin
      if (open_b[b]) return $sformatf("maintenance ACT to open bank %0d", b);
      if (g < idle_at[b]) return $sformatf("maintenance ACT to bank %0d before %0d", b, idle_at[b]);
      if ((b_act[b] != NEVER) && (g < b_act[b] + d(tm.rc))) begin
        return $sformatf("maintenance ACT to bank %0d: ACT at %0d, rc %0d", b, b_act[b], d(tm.rc));
      end
      if (last_any[r] == g - 1) return $sformatf("maintenance ACT: rank %0d busy in %0d", r, g - 1);
    end
    return "";
  endfunction

  // PREA and maintenance PRE: every bank of rank r may be precharged in g. An open bank counts
  // ras from its ACT and rtp / wtp from the column commands since that ACT; a bank closed by
  // RDA / WRA counts until its internal precharge (the same distances, its own included).
  function string prea_reason(input int r, input elb_pkg::elb_cmd_e c, input int g);
    string s;
    s = rank_reason(r, c, 1'b0, g);
    if (s != "") return s;
    for (int k = 0; k < bpr; k++) begin
      int b;
      b = r * bpr + k;
      if (open_b[b]) begin
        if (g < b_act[b] + d(tm.ras)) begin
          return $sformatf("%s: bank %0d ACT at %0d, ras %0d", c.name(), b, b_act[b], d(tm.ras));
        end
        // Column commands count from the bank's last ACT on: those before it were met by the
        // precharge that closed the earlier row.
        if ((b_rd_sa[b] != NEVER) && (g < b_rd_sa[b] + d(tm.rtp))) begin
          return $sformatf("%s: bank %0d RD at %0d, rtp %0d", c.name(), b, b_rd_sa[b], d(tm.rtp));
        end
        if ((b_wr_sa[b] != NEVER) && (g < b_wr_sa[b] + d(tm.wtp))) begin
          return $sformatf("%s: bank %0d WR at %0d, wtp %0d", c.name(), b, b_wr_sa[b], d(tm.wtp));
        end
      end else if ((ap_at[b] != NEVER) && (g < ap_at[b])) begin
        return $sformatf("%s: bank %0d auto-precharge pending until %0d", c.name(), b, ap_at[b]);
      end
    end
    if (last_actcol[r] == g - 1) begin
      return $sformatf("%s: ACT or column command to rank %0d in %0d", c.name(), r, g - 1);
    end
    return "";
  endfunction

  // Commands that need the rank idle.
  function string idle_reason(input int r, input elb_pkg::elb_cmd_e c, input int g);
    string s;
    s = rank_reason(r, c, 1'b0, g);
    if (s != "") return s;
    for (int k = 0; k < bpr; k++) begin
      int b;
      b = r * bpr + k;
      if (open_b[b]) return $sformatf("%s: bank %0d open", c.name(), b);
      if (g < idle_at[b])
        return $sformatf("%s: bank %0d precharging until %0d", c.name(), b, idle_at[b]);
    end
    if (last_any[r] == g - 1)
      return $sformatf("%s: command to rank %0d in %0d", c.name(), r, g - 1);
    return "";
  endfunction

  function string maint_reason(input elb_pkg::elb_cmd_e c, input bit [7:0] cs, input int bg,
                               input int ba, input int g);
    if (is_col(c) || (c == elb_pkg::ELB_CMD_NOP)) return "maintenance command not accepted";
    if (cs == 0) return "maintenance command with no rank";
    for (int r = 0; r < nr; r++) begin
      if (cs[r]) begin
        string s;
        if (c == elb_pkg::ELB_CMD_ACT) s = act_reason(flat(r, bg, ba), 1'b1, g, '0);
        else if ((c == elb_pkg::ELB_CMD_PREA) || (c == elb_pkg::ELB_CMD_PRE)) begin
          s = prea_reason(r, c, g);
        end else if (needs_idle(c)) s = idle_reason(r, c, g);
        else s = rank_reason(r, c, 1'b0, g);
        if (s != "") return s;
      end
    end
    return "";
  endfunction

  // Row-slot command (ACT or PRE) of bank machine b.
  function string bank_row_reason(input int b, input elb_pkg::elb_cmd_e c, input int g,
                                  input bit [7:0] stop);
    if (c == elb_pkg::ELB_CMD_ACT) return act_reason(b, 1'b0, g, stop);
    return bank_rank_reason(rank_of(b), c, 1'b0, g);
  endfunction

  // Per-bank DDR4 timing of an issued bank-machine command (tRCD, tRAS, tRP, tRC, tRTP, write
  // recovery, the auto-precharge bound). The scheduler leaves these to the bank machines, so a
  // violation is a fault of the bank-machine model, or of a maintenance command that changed the
  // bank under it; the check keeps the whole issued stream legal DDR4.
  function string bank_timing_reason(input int b, input elb_pkg::elb_cmd_e c, input int row,
                                     input int g);
    if (c == elb_pkg::ELB_CMD_ACT) begin
      if (open_b[b]) return $sformatf("ACT to open bank %0d", b);
      if (g < idle_at[b]) return $sformatf("ACT to bank %0d before %0d (precharge)", b, idle_at[b]);
      if ((b_act[b] != NEVER) && (g < b_act[b] + d(tm.rc))) begin
        return $sformatf("ACT to bank %0d: ACT at %0d, rc %0d", b, b_act[b], d(tm.rc));
      end
    end else if (c == elb_pkg::ELB_CMD_PRE) begin
      if (!open_b[b]) return $sformatf("PRE to closed bank %0d", b);
      if (g < b_act[b] + d(tm.ras)) begin
        return $sformatf("PRE to bank %0d: ACT at %0d, ras %0d", b, b_act[b], d(tm.ras));
      end
      if ((b_rd_sa[b] != NEVER) && (g < b_rd_sa[b] + d(tm.rtp))) begin
        return $sformatf("PRE to bank %0d: RD at %0d, rtp %0d", b, b_rd_sa[b], d(tm.rtp));
      end
      if ((b_wr_sa[b] != NEVER) && (g < b_wr_sa[b] + d(tm.wtp))) begin
        return $sformatf("PRE to bank %0d: WR at %0d, wtp %0d", b, b_wr_sa[b], d(tm.wtp));
      end
    end else if (is_col(c)) begin
      if (!open_b[b]) return $sformatf("%s to closed bank %0d", c.name(), b);
      if (row != b_row[b])
        return $sformatf("%s to bank %0d row %0h, open row %0h", c.name(), b, row, b_row[b]);
      if (g < b_act[b] + d(tm.rcd)) begin
        return $sformatf("%s to bank %0d: ACT at %0d, rcd %0d", c.name(), b, b_act[b], d(tm.rcd));
      end
    end
    return "";
  endfunction

  // Column eligibility of the bypass guard: the rank takes column commands now.
  function bit col_eligible(input int b, input elb_pkg::elb_cmd_e c, input int g,
                            input bit [7:0] stop, input bit [7:0] mcs);
    int r;
    r = rank_of(b);
    return (bank_rank_reason(r, c, 1'b1, g) == "") && !stop[r] && !mcs[r];
  endfunction

  // ------------------------------------------------------------------------------------------
  // History update with a command granted in g (src: maintenance source, -1 for a bank)
  // ------------------------------------------------------------------------------------------
  function void record(input elb_pkg::elb_cmd_e c, input bit maint, input bit [7:0] cs, input int b,
                       input int row, input int src, input int g);
    for (int r = 0; r < nr; r++) begin
      if (cs[r]) begin
        last_any[r] = g;
        if (maint) last_maint[r] = g;
        case (c)
          elb_pkg::ELB_CMD_PREA: begin
            for (int k = 0; k < bpr; k++) begin
              open_b[r*bpr+k]  = 1'b0;
              ap_at[r*bpr+k]   = NEVER;
              idle_at[r*bpr+k] = imax(idle_at[r*bpr+k], g + d(tm.rp));
            end
          end
          elb_pkg::ELB_CMD_REF: ref_until[r] = imax(ref_until[r], g + d(tm.rfc));
          elb_pkg::ELB_CMD_ZQCL: begin
            zq_until[r] = imax(
                zq_until[r], g + d((src == int'(elb_pkg::ELB_MAINT_INIT)) ? tm.zqinit : tm.zqoper));
          end
          elb_pkg::ELB_CMD_ZQCS: zqcs_until[r] = imax(zqcs_until[r], g + d(tm.zqcs));
          elb_pkg::ELB_CMD_MRS: begin
            mrd_until[r] = imax(mrd_until[r], g + d(tm.mrd));
            mod_until[r] = imax(mod_until[r], g + d(tm.mod));
          end
          elb_pkg::ELB_CMD_PDE: pd[r] = 1'b1;
          elb_pkg::ELB_CMD_SRE: sr[r] = 1'b1;
          elb_pkg::ELB_CMD_PDX: begin
            pd[r] = 1'b0;
            xp_until[r] = imax(xp_until[r], g + d(tm.xp));
          end
          elb_pkg::ELB_CMD_SRX: begin
            sr[r] = 1'b0;
            xs_until[r] = imax(xs_until[r], g + d(tm.xs));
            xsdll_until[r] = imax(xsdll_until[r], g + d(tm.xsdll));
          end
          default: ;
        endcase
        if (is_pwr(c)) cke_until[r] = imax(cke_until[r], g + d(tm.cke));
      end
    end
    if (c == elb_pkg::ELB_CMD_ACT) begin
      int r;
      r = rank_of(b);
      last_act[r*nbg+bg_of(b)] = g;
      for (int k = 3; k > 0; k--) act4[r*4+k] = act4[r*4+k-1];
      act4[r*4] = g;
      last_actcol[r] = g;
      open_b[b] = 1'b1;
      b_act[b] = g;
      b_row[b] = row;
      b_rd_sa[b] = NEVER;
      b_wr_sa[b] = NEVER;
      ap_at[b] = NEVER;
    end else if (c == elb_pkg::ELB_CMD_PRE) begin
      open_b[b]  = 1'b0;
      ap_at[b]   = NEVER;
      idle_at[b] = imax(idle_at[b], g + d(tm.rp));
    end else if (is_col(c)) begin
      int r;
      int k;
      r = rank_of(b);
      k = is_wr(c) ? 1 : 0;
      last_col[(r*nbg+bg_of(b))*2+k] = g;
      last_actcol[r] = g;
      if ((c == elb_pkg::ELB_CMD_RDA) || (c == elb_pkg::ELB_CMD_WRA)) begin
        int p;
        // Internal precharge: tRAS lockout and the earlier column commands since the ACT.
        p = imax(g, b_act[b] + d(tm.ras));
        if (b_rd_sa[b] != NEVER) p = imax(p, b_rd_sa[b] + d(tm.rtp));
        if (b_wr_sa[b] != NEVER) p = imax(p, b_wr_sa[b] + d(tm.wtp));
        p = imax(p, g + d(is_wr(c) ? tm.wtp : tm.rtp));
        open_b[b] = 1'b0;
        ap_at[b] = p;
        idle_at[b] = imax(idle_at[b], g + d(is_wr(c) ? tm.wra_act : tm.rda_act));
        idle_at[b] = imax(idle_at[b], p + d(tm.rp));
      end
      if (is_wr(c)) begin
        b_wr_sa[b] = g;
      end else begin
        b_rd_sa[b] = g;
      end
    end
  endfunction

  // Diagnosis: the constraints of a maintenance command to ranks cs that expire exactly in g
  // (the tightest ones), with the command that started each.
  function string boundary(input elb_pkg::elb_cmd_e c, input bit [7:0] cs, input int g);
    string s;
    s = "";
    for (int r = 0; r < nr; r++) begin
      if (cs[r]) begin
        if (ref_until[r] == g) s = {s, $sformatf(" r%0d:tRFC", r)};
        if (zq_until[r] == g) s = {s, $sformatf(" r%0d:tZQ", r)};
        if (zqcs_until[r] == g) s = {s, $sformatf(" r%0d:tZQCS", r)};
        if (xp_until[r] == g) s = {s, $sformatf(" r%0d:tXP", r)};
        if (xs_until[r] == g) s = {s, $sformatf(" r%0d:tXS", r)};
        if (mrd_until[r] == g) s = {s, $sformatf(" r%0d:tMRD", r)};
        if (mod_until[r] == g) s = {s, $sformatf(" r%0d:tMOD", r)};
        if (cke_until[r] == g) s = {s, $sformatf(" r%0d:tCKE", r)};
        if (last_maint[r] == g - 2) s = {s, $sformatf(" r%0d:maint+2", r)};
        if (last_any[r] == g - 2) s = {s, $sformatf(" r%0d:any+2", r)};
        if (last_actcol[r] == g - 2) s = {s, $sformatf(" r%0d:actcol+2", r)};
        for (int k = 0; k < bpr; k++) begin
          int b;
          b = r * bpr + k;
          if (open_b[b] && (b_act[b] + d(tm.ras) == g)) s = {s, $sformatf(" b%0d:ras", b)};
          if (open_b[b] && (b_rd_sa[b] != NEVER) && (b_rd_sa[b] + d(tm.rtp) == g)) begin
            s = {s, $sformatf(" b%0d:rtp", b)};
          end
          if (open_b[b] && (b_wr_sa[b] != NEVER) && (b_wr_sa[b] + d(tm.wtp) == g)) begin
            s = {s, $sformatf(" b%0d:wtp", b)};
          end
          if (idle_at[b] == g) s = {s, $sformatf(" b%0d:idle", b)};
        end
        if (c == elb_pkg::ELB_CMD_ACT) begin
          for (int bg = 0; bg < nbg; bg++) begin
            if ((last_act[r*nbg+bg] != NEVER) && (last_act[r*nbg+bg] + d(
                    tm.rrd_s
                ) == g || last_act[r*nbg+bg] + d(
                    tm.rrd_l
                ) == g))
              s = {s, $sformatf(" r%0d:rrd(bg%0d)", r, bg)};
          end
          if ((act4[r*4+3] != NEVER) && (act4[r*4+3] + d(tm.faw) == g)) begin
            s = {s, $sformatf(" r%0d:faw", r)};
          end
        end
      end
    end
    return s;
  endfunction

  // State of rank r for diagnosis.
  function string rank_state(input int r);
    string s;
    s = $sformatf(
        "rank %0d: pd %0d sr %0d last_any %0d last_maint %0d last_actcol %0d ref %0d \
zq %0d zqcs %0d xp %0d xs %0d xsdll %0d mrd %0d mod %0d cke %0d act4 %0d %0d %0d %0d; banks",
        r,
        pd[r],
        sr[r],
        last_any[r],
        last_maint[r],
        last_actcol[r],
        ref_until[r],
        zq_until[r],
        zqcs_until[r],
        xp_until[r],
        xs_until[r],
        xsdll_until[r],
        mrd_until[r],
        mod_until[r],
        cke_until[r],
        act4[r*4],
        act4[r*4+1],
        act4[r*4+2],
        act4[r*4+3]
    );
    for (int k = 0; k < bpr; k++) begin
      int b;
      b = r * bpr + k;
      s = {
        s,
        $sformatf(
            " %0d:%s/act %0d rd %0d wr %0d idle %0d",
            b,
            open_b[b] ? "open" : "closed",
            b_act[b],
            b_rd_sa[b],
            b_wr_sa[b],
            idle_at[b]
        )
      };
    end
    return s;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Pick order over the requests: keys c_real / c_top / c_hp / c_ts, types c_cmd
  // ------------------------------------------------------------------------------------------
  static function int type_rank(input elb_pkg::elb_cmd_e c);
    case (c)
      elb_pkg::ELB_CMD_PRE: return 3;
      elb_pkg::ELB_CMD_ACT: return 2;
      elb_pkg::ELB_CMD_RD, elb_pkg::ELB_CMD_RDA: return 1;
      default: return 0;
    endcase
  endfunction

  // b is ahead of c (doc/units/cmd.rst, "Priority"): a request that serves a candidate before a
  // policy precharge; among those, top (read of class HIGH or REG), high priority, then the
  // older by the wrap-safe stamp compare (computed for the pair with the lower index first);
  // then the type, then the lower index.
  function bit ahead(input int b, input int c);
    if (c_real[b] != c_real[c]) return c_real[b];
    if (c_real[b] && (c_top[b] != c_top[c])) return c_top[b];
    if (c_real[b] && (c_hp[b] != c_hp[c])) return c_hp[b];
    if (c_real[b] && (c_ts[b] != c_ts[c])) begin
      int unsigned lo_ts;
      int unsigned hi_ts;
      int unsigned diff;
      bit lo_older;
      lo_ts = (b < c) ? c_ts[b] : c_ts[c];
      hi_ts = (b < c) ? c_ts[c] : c_ts[b];
      diff = (lo_ts - hi_ts) & ((1 << ts_w) - 1);
      lo_older = (diff >= (1 << (ts_w - 1)));
      return (b < c) ? lo_older : !lo_older;
    end
    if (type_rank(c_cmd[b]) != type_rank(c_cmd[c]))
      return type_rank(c_cmd[b]) > type_rank(c_cmd[c]);
    return b < c;
  endfunction

  // The candidate of vec ahead of all others in vec; with fallback the lowest index when the
  // order has no maximum; -1 when vec is empty (or no maximum without fallback).
  function int pick(input bit [63:0] vec, input bit fallback);
    for (int b = 0; b < nb; b++) begin
      if (vec[b]) begin
        bit all;
        all = 1'b1;
        for (int c = 0; c < nb; c++) begin
          if ((c != b) && vec[c] && !ahead(b, c)) begin
            all = 1'b0;
            break;
          end
        end
        if (all) return b;
      end
    end
    if (fallback) for (int b = 0; b < nb; b++) if (vec[b]) return b;
    return -1;
  endfunction

endclass : tb_cmd_sched_ref
