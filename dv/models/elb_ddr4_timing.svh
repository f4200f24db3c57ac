// elb_ddr4_timing: the timing checker of one rank. check() is called for every command the rank
// executes, before the rank updates its state, and compares the command's time with the times
// of the earlier commands it depends on, against the programmed timing set (nCK). Distances are
// the DDR4 standard's command-to-command minimums at the pins; AL and PL delay every command of
// a rank alike and cancel out except where the standard names them (tRCD - AL, AL + tRTP,
// AL + CWL + BL/2 + tWR, CWL + BL/2 + tWTR, RL + BL/2 - WL + gap). tick() runs the refresh
// interval count once per nCK, before that nCK's command.
// Write CRC (MR2 A12, DDR4 standard, write CRC and write timing): a write burst is 10 UI, 5 nCK
// on DQ, and the write recovery and write-to-read times count from its end: AL + CWL + 5 + tWR,
// CWL + 5 + tWTR_S/L; a write follows a write of the rank at least 5 nCK later (rule
// wr_to_wr_crc); with DM on as well (MR5 A10) tWR and tWTR_S/L become tWR_CRC_DM and
// tWTR_S/L_CRC_DM, each longer by the greater of 4 nCK and 3.75 ns (x8 and x16 devices).
typedef class elb_ddr4_rank;

class elb_ddr4_timing;
  elb_ddr4_report rep;
  elb_ddr4_rank rk;
  elb_tb_timing_pkg::elb_tb_timing_t tm;
  int unsigned nbg;
  int unsigned nba;

  // Per bank
  longint t_act[ELB_DDR4_MAX_BANKS];
  longint t_pre[ELB_DDR4_MAX_BANKS];  // precharge start (PRE, PREA or auto-precharge)
  longint t_rd[ELB_DDR4_MAX_BANKS];
  longint t_wr[ELB_DDR4_MAX_BANKS];
  int wr_len[ELB_DDR4_MAX_BANKS];  // nCK of the last write's burst on DQ (4, or 5 with CRC)
  int wr_xtra[ELB_DDR4_MAX_BANKS];  // tWR_CRC_DM - tWR of that write (0 unless CRC and DM)
  // Per bank group
  longint t_act_bg[4];
  longint t_col_bg[4];
  longint t_wr_bg[4];
  int wr_len_bg[4];
  int wr_xtra_bg[4];
  // Per rank
  longint faw_q[$];
  longint t_rd_any;
  longint t_wr_any;  // the rank's last write and its burst length (wr_to_wr_crc)
  int wr_len_any;
  longint t_wr_end;  // end of the last write's data burst + write recovery (power-down entry)
  longint t_ref;
  longint t_mrs;
  longint t_zq_end;
  string zq_rule;
  longint t_cke_init;
  longint t_pdx;
  longint t_srx;
  longint t_dll_reset;
  longint t_cke_edge;
  longint t_mpr_wr;  // last MPR write (tWR_MPRR)
  bit zq_first;  // the next ZQCL is the one after power-up (tZQinit)

  // Refresh interval: REFs due since ref_t0 against REFs issued. ref_issued counts the REFs the
  // schedule takes (a REF beyond the credit of eight pulled-in REFs reduces no later REF);
  // ref_periodic counts the controller's periodic REFs (every REF but those announced as extra
  // REFs, extra_ref()); ref_hist holds the last 16 REF times (16 REFs within 2 x tREFI).
  bit ref_run;
  longint ref_t0;
  longint ref_issued;
  longint ref_periodic;
  int ref_extra_pend;
  longint ref_debt_flagged;
  longint ref_per_flagged;
  longint ref_hist[$];
  int ref_max_postponed;
  int ref_max_pulled_in;
  int ref_n_extra;

  function new(elb_ddr4_report r, elb_ddr4_rank k, int unsigned num_bg, int unsigned num_ba);
    rep = r;
    rk = k;
    nbg = num_bg;
    nba = num_ba;
    ref_max_postponed = 0;
    ref_max_pulled_in = 0;
    ref_n_extra = 0;
    clear();
  endfunction

  // State after RESET_n: nothing happened yet.
  function void clear();
    foreach (t_act[i]) begin
      t_act[i] = ELB_DDR4_NEVER;
      t_pre[i] = ELB_DDR4_NEVER;
      t_rd[i] = ELB_DDR4_NEVER;
      t_wr[i] = ELB_DDR4_NEVER;
      wr_len[i] = 4;
      wr_xtra[i] = 0;
    end
    foreach (t_act_bg[i]) begin
      t_act_bg[i] = ELB_DDR4_NEVER;
      t_col_bg[i] = ELB_DDR4_NEVER;
      t_wr_bg[i] = ELB_DDR4_NEVER;
      wr_len_bg[i] = 4;
      wr_xtra_bg[i] = 0;
    end
    faw_q.delete();
    t_rd_any = ELB_DDR4_NEVER;
    t_wr_any = ELB_DDR4_NEVER;
    wr_len_any = 4;
    t_wr_end = ELB_DDR4_NEVER;
    t_ref = ELB_DDR4_NEVER;
    t_mrs = ELB_DDR4_NEVER;
    t_zq_end = ELB_DDR4_NEVER;
    zq_rule = "tZQoper";
    t_cke_init = ELB_DDR4_NEVER;
    t_pdx = ELB_DDR4_NEVER;
    t_srx = ELB_DDR4_NEVER;
    t_dll_reset = ELB_DDR4_NEVER;
    t_cke_edge = ELB_DDR4_NEVER;
    t_mpr_wr = ELB_DDR4_NEVER;
    zq_first = 1'b1;
    ref_run = 1'b0;
    ref_t0 = 0;
    ref_issued = 0;
    ref_periodic = 0;
    ref_extra_pend = 0;
    ref_debt_flagged = 0;
    ref_per_flagged = 0;
    ref_hist.delete();
  endfunction

  function int unsigned bank(int unsigned bg, int unsigned ba);
    return bg * nba + ba;
  endfunction

  // nCK a write taken now occupies DQ: 4 (BL8), 5 with write CRC.
  function int wr_burst();
    return rk.crc_en ? 5 : 4;
  endfunction

  // tWR_CRC_DM - tWR = tWTR_x_CRC_DM - tWTR_x for a write taken now: the greater of 4 nCK and
  // 3.75 ns (x8 and x16 devices) while write CRC and DM are both on, else 0.
  function int wr_crc_dm_extra();
    int n;
    if (!(rk.crc_en && rk.dm_en)) return 0;
    n = (3750 + tm.tck_ps - 1) / tm.tck_ps;
    return (n > 4) ? n : 4;
  endfunction

  // Flags rule r when the distance from an earlier event at t0 to t is below min.
  function void need(string r, longint t, longint t0, int min, string what);
    if (t0 == ELB_DDR4_NEVER) return;
    if (t - t0 < longint'(min)) begin
      rep.flag(r, $sformatf(
               "rank %0d: %s %0d nCK after %s, minimum %0d (nCK %0d)",
               rk.id,
               rk.cmd_str,
               t - t0,
               what,
               min,
               t
               ));
    end
  endfunction

  // Distance rules that hold for every command of the rank.
  function void check_any(elb_ddr4_cmd_t c);
    need("tRFC", c.t, t_ref, tm.rfc, "REF");
    if (c.cmd == ELB_DDR4_MRS) need("tMRD", c.t, t_mrs, tm.mrd, "MRS");
    else need("tMOD", c.t, t_mrs, tm.mod, "MRS");
    if (t_zq_end != ELB_DDR4_NEVER && c.t < t_zq_end) begin
      rep.flag(zq_rule, $sformatf(
               "rank %0d: %s %0d nCK before the ZQ calibration ends (nCK %0d)",
               rk.id,
               rk.cmd_str,
               t_zq_end - c.t,
               c.t
               ));
    end
    need("tXPR", c.t, t_cke_init, tm.xpr, "CKE high at power-up");
    need("tXP", c.t, t_pdx, tm.xp, "power-down exit");
    need("tXS", c.t, t_srx, tm.xs, "self-refresh exit");
    if (elb_ddr4_is_rd(c.cmd)) begin
      need("tXSDLL", c.t, t_srx, tm.xsdll, "self-refresh exit");
      need("tDLLK", c.t, t_dll_reset, tm.xsdll, "DLL reset (MR0 A8)");
    end
  endfunction

  // Every bank precharged long enough (REF, MRS, ZQ, self-refresh entry).
  function void check_all_idle_trp(elb_ddr4_cmd_t c);
    for (int unsigned b = 0; b < nbg * nba; b++) begin
      need("tRP", c.t, t_pre[b], tm.rp, $sformatf("the precharge of bank %0d", b));
    end
  endfunction

  // REF, and self-refresh entry (a REF with CKE falling), at least tRC after the last ACT of
  // every bank of the rank (DDR4 standard, tRC: ACT to ACT or REF command period).
  function void check_ref_trc(elb_ddr4_cmd_t c);
    for (int unsigned b = 0; b < nbg * nba; b++) begin
      need("tRC", c.t, t_act[b], tm.rc, $sformatf("ACT to bank %0d (ACT to REF)", b));
    end
  endfunction

  function void check_pre_bank(elb_ddr4_cmd_t c, int unsigned b);
    need("tRAS", c.t, t_act[b], tm.ras, $sformatf("ACT to bank %0d", b));
    if (t_rd[b] > t_act[b]) need("tRTP", c.t, t_rd[b], rk.al() + tm.rtp, "RD (AL + tRTP)");
    if (t_wr[b] > t_act[b]) begin
      need("tWR", c.t, t_wr[b], rk.al() + rk.cwl + wr_len[b] + tm.wr + wr_xtra[b],
           "WR (AL + CWL + burst + tWR, tWR_CRC_DM with CRC and DM)");
    end
  endfunction

  function void check(elb_ddr4_cmd_t c);
    int unsigned b;
    int unsigned g;
    check_any(c);
    b = bank(c.bg, c.ba);
    g = c.bg;
    case (c.cmd)
      ELB_DDR4_ACT: begin
        need("tRC", c.t, t_act[b], tm.rc, "ACT to the same bank");
        need("tRP", c.t, t_pre[b], tm.rp, "the precharge of the bank");
        for (int unsigned i = 0; i < nbg; i++) begin
          if (i == g) need("tRRD_L", c.t, t_act_bg[i], tm.rrd_l, "ACT in the same bank group");
          else need("tRRD_S", c.t, t_act_bg[i], tm.rrd_s, "ACT in another bank group");
        end
        if (faw_q.size() >= 4) need("tFAW", c.t, faw_q[faw_q.size()-4], tm.faw, "the 4th ACT back");
      end
      ELB_DDR4_RD, ELB_DDR4_RDA, ELB_DDR4_WR, ELB_DDR4_WRA: begin
        need("tRCD", c.t, t_act[b], tm.rcd - rk.al(), "ACT (tRCD - AL)");
        for (int unsigned i = 0; i < nbg; i++) begin
          if (i == g) need("tCCD_L", c.t, t_col_bg[i], tm.ccd_l, "a column command, same BG");
          else need("tCCD_S", c.t, t_col_bg[i], tm.ccd_s, "a column command, other BG");
        end
        if (elb_ddr4_is_rd(c.cmd)) begin
          for (int unsigned i = 0; i < nbg; i++) begin
            if (i == g)
              need("tWTR_L", c.t, t_wr_bg[i], rk.cwl + wr_len_bg[i] + tm.wtr_l + wr_xtra_bg[i],
                   "WR, same BG (CWL + burst + tWTR_L)");
            else
              need("tWTR_S", c.t, t_wr_bg[i], rk.cwl + wr_len_bg[i] + tm.wtr_s + wr_xtra_bg[i],
                   "WR, other BG (CWL + burst + tWTR_S)");
          end
        end else begin
          need("rd_to_wr", c.t, t_rd_any, rk.rl() + 4 + tm.rtw_gap - rk.wl(),
               "RD (RL + BL/2 + gap - WL)");
          // A 10-UI burst ends 5 nCK after its start: the next write's data may not overlap it.
          if (wr_len_any > 4) need("wr_to_wr_crc", c.t, t_wr_any, wr_len_any, "a 10-UI WR (CRC)");
        end
      end
      ELB_DDR4_PRE: if (rk.open[b]) check_pre_bank(c, b);
      ELB_DDR4_PREA: begin
        for (int unsigned i = 0; i < nbg * nba; i++) if (rk.open[i]) check_pre_bank(c, i);
      end
      ELB_DDR4_REF: begin
        check_all_idle_trp(c);
        check_ref_trc(c);
      end
      ELB_DDR4_MRS, ELB_DDR4_ZQCL, ELB_DDR4_ZQCS: check_all_idle_trp(c);
      default: ;
    endcase
  endfunction

  // State update after the rank executed c.
  function void update(elb_ddr4_cmd_t c);
    int unsigned b;
    int unsigned g;
    longint ap;
    int d;
    b = bank(c.bg, c.ba);
    g = c.bg;
    case (c.cmd)
      ELB_DDR4_ACT: begin
        t_act[b] = c.t;
        t_act_bg[g] = c.t;
        faw_q.push_back(c.t);
        if (faw_q.size() > 4) void'(faw_q.pop_front());
      end
      ELB_DDR4_RD, ELB_DDR4_RDA: begin
        t_rd[b] = c.t;
        t_col_bg[g] = c.t;
        t_rd_any = c.t;
        if (c.cmd == ELB_DDR4_RDA) begin
          // Internal precharge AL + RTP after the RD, not before tRAS from the ACT.
          d  = rk.al() + rk.nrtp;
          ap = c.t + longint'(d);
          if (ap < t_act[b] + longint'(tm.ras)) ap = t_act[b] + longint'(tm.ras);
          t_pre[b] = ap;
        end
      end
      ELB_DDR4_WR, ELB_DDR4_WRA: begin
        t_wr[b] = c.t;
        t_col_bg[g] = c.t;
        t_wr_bg[g] = c.t;
        t_wr_any = c.t;
        wr_len[b] = wr_burst();
        wr_len_bg[g] = wr_burst();
        wr_len_any = wr_burst();
        wr_xtra[b] = wr_crc_dm_extra();
        wr_xtra_bg[g] = wr_crc_dm_extra();
        d = rk.wl() + wr_burst() + tm.wr + wr_crc_dm_extra();
        t_wr_end = c.t + longint'(d);
        if (c.cmd == ELB_DDR4_WRA) begin
          // Internal precharge WR (MR0) after the end of the write data.
          d  = rk.al() + rk.cwl + wr_burst() + rk.nwr;
          ap = c.t + longint'(d);
          if (ap < t_act[b] + longint'(tm.ras)) ap = t_act[b] + longint'(tm.ras);
          t_pre[b] = ap;
          d = rk.wl() + wr_burst() + rk.nwr + 1;
          t_wr_end = c.t + longint'(d);
        end
      end
      ELB_DDR4_PRE: if (rk.open[b]) t_pre[b] = c.t;
      ELB_DDR4_PREA: begin
        for (int unsigned i = 0; i < nbg * nba; i++) if (rk.open[i]) t_pre[i] = c.t;
      end
      ELB_DDR4_REF: begin
        t_ref = c.t;
        refresh(c.t);
      end
      ELB_DDR4_MRS: begin
        t_mrs = c.t;
        if (c.bg[0] == 1'b0 && c.ba == 0 && c.a[8]) t_dll_reset = c.t;
      end
      ELB_DDR4_ZQCL: begin
        zq_rule = zq_first ? "tZQinit" : "tZQoper";
        d = zq_first ? tm.zqinit : tm.zqoper;
        t_zq_end = c.t + longint'(d);
        if (zq_first && !ref_run) start_refresh(c.t);
        zq_first = 1'b0;
      end
      ELB_DDR4_ZQCS: begin
        zq_rule  = "tZQCS";
        t_zq_end = c.t + longint'(tm.zqcs);
      end
      default: ;
    endcase
  endfunction

  // ---- CKE ----
  // CKE falls at t: power-down (pd = 1) or self-refresh entry.
  function void cke_fall(longint t, bit pd);
    need("tCKE", t, t_cke_edge, tm.cke, "CKE high");
    if (pd) begin
      need("pd_entry", t, t_rd_any, rk.rl() + 4 + 1, "RD (tRDPDEN = RL + BL/2 + 1)");
      if (t_wr_end != ELB_DDR4_NEVER && t < t_wr_end) begin
        rep.flag("pd_entry", $sformatf(
                 "rank %0d: power-down entry %0d nCK before write recovery ends (tWRPDEN, nCK %0d)",
                 rk.id,
                 t_wr_end - t,
                 t
                 ));
      end
      need("pd_entry", t, t_mrs, tm.mod, "MRS (tMRSPDEN = tMOD)");
    end
    t_cke_edge = t;
  endfunction

  // CKE rises at t: power-down exit, self-refresh exit or the power-up CKE.
  function void cke_rise(longint t, bit pd, bit sr, bit init);
    if (pd) need("tCKE", t, t_cke_edge, tm.cke, "CKE low (power-down)");
    if (sr) need("tCKESR", t, t_cke_edge, tm.cke + 1, "CKE low (self-refresh, tCKE + 1)");
    if (pd) t_pdx = t;
    if (sr) begin
      t_srx = t;
      // The device refreshed itself: the interval count starts again.
      start_refresh(t);
    end
    if (init) t_cke_init = t;
    t_cke_edge = t;
  endfunction

  // ---- Refresh interval (DDR4 standard, "Refresh Command") ----
  // The device's rules: at no time more than 8 REFs postponed; up to 8 REFs may be pulled in, each
  // reducing the REFs required later by one, and pulling in more than 8 reduces no further REF
  // (so a REF beyond that credit is legal but takes no credit: ref_issued stays at due + 8);
  // at any time at most 16 REFs within 2 x tREFI (rule refresh_burst). The controller's own
  // schedule (rule refresh_periodic): its periodic REFs, every REF but the extra REFs the
  // testbench announces (extra_ref(), activation counting), at most 8 pulled in and at most 8
  // postponed, so that an extra REF never stands in for a periodic REF still owed. A periodic REF
  // that is late is flagged as refresh_interval when the device rule is broken as well, else as
  // refresh_periodic. Without extra REFs both counts are the same and refresh_periodic flags the
  // ninth pulled-in REF.
  function void start_refresh(longint t);
    ref_run = 1'b1;
    ref_t0 = t;
    ref_issued = 0;
    ref_periodic = 0;
    ref_debt_flagged = 0;
    ref_per_flagged = 0;
  endfunction

  function void stop_refresh();
    ref_run = 1'b0;
  endfunction

  // The next REF of the rank is an extra REF of activation counting (announced at its grant,
  // before it reaches the pins).
  function void extra_ref();
    ref_extra_pend++;
  endfunction

  function void refresh(longint t);
    longint due;
    bit extra;
    extra = (ref_extra_pend > 0);
    if (extra) begin
      ref_extra_pend--;
      ref_n_extra++;
    end
    if (tm.refi <= 0) return;
    // At most 16 REFs within 2 x tREFI: this REF and the 16 before it span at least 2 x tREFI.
    if (ref_hist.size() == 16 && t - ref_hist[0] < 2 * longint'(tm.refi)) begin
      rep.flag("refresh_burst", $sformatf(
               "rank %0d: REF at nCK %0d is the 17th since nCK %0d, within 2 x tREFI (%0d nCK)",
               rk.id,
               t,
               ref_hist[0],
               2 * tm.refi
               ));
    end
    ref_hist.push_back(t);
    if (ref_hist.size() > 16) void'(ref_hist.pop_front());
    // Counting starts at the first ZQCL after power-up, at self-refresh exit, or else at the
    // first REF, which is then the one due at its own time.
    if (!ref_run) begin
      start_refresh(t);
      ref_t0 = t - longint'(tm.refi);
    end
    due = (t - ref_t0) / longint'(tm.refi);
    // The credit of pulled-in REFs is at most 8: a REF beyond it reduces no later REF.
    if (ref_issued + 1 - due <= 8) ref_issued++;
    if (!extra) begin
      ref_periodic++;
      if (ref_periodic - due > longint'(ref_max_pulled_in))
        ref_max_pulled_in = int'(ref_periodic - due);
      if (ref_periodic - due > 8) begin
        rep.flag("refresh_periodic", $sformatf(
                 "rank %0d: periodic REF at nCK %0d is the %0d-th pulled in (%s, tREFI %0d)",
                 rk.id,
                 t,
                 ref_periodic - due,
                 "at most 8 in advance",
                 tm.refi
                 ));
      end
    end
  endfunction

  // Periodic REFs due by nCK t minus periodic REFs issued (0 while the interval rule is not
  // running).
  function int debt(longint t);
    if (!ref_run || tm.refi <= 0) return 0;
    return int'((t - ref_t0) / longint'(tm.refi) - ref_periodic);
  endfunction

  function void tick(longint t);
    longint due;
    if (!ref_run || tm.refi <= 0) return;
    due = (t - ref_t0) / longint'(tm.refi);
    if (due - ref_periodic > longint'(ref_max_postponed))
      ref_max_postponed = int'(due - ref_periodic);
    if (due - ref_issued > 8) begin
      if (due > ref_debt_flagged) begin
        ref_debt_flagged = due;
        ref_per_flagged  = due;
        rep.flag("refresh_interval", $sformatf(
                 "rank %0d: %0d REFs due by nCK %0d, %0d taken: more than 8 postponed (tREFI %0d)",
                 rk.id,
                 due,
                 t,
                 ref_issued,
                 tm.refi
                 ));
      end
    end else if (due - ref_periodic > 8 && due > ref_per_flagged) begin
      ref_per_flagged = due;
      rep.flag("refresh_periodic", $sformatf(
               "rank %0d: %0d REFs due by nCK %0d, %0d periodic issued (%0d extra): %s %0d)",
               rk.id,
               due,
               t,
               ref_periodic,
               ref_n_extra,
               "more than 8 periodic REFs postponed (tREFI",
               tm.refi
               ));
    end
  endfunction
endclass
