// tb_mem_selftest_cases.svh: the cases of tb_mem_selftest_run (included in the module). A rule
// case sc_<rule>(v) plays the same sequence with v = 0 (the rule met exactly: nothing flagged)
// and v = 1 (one nCK, or one command, over it: the rule flagged). Distances are the DDR4
// standard's command-to-command minimums at the pins for the programmed timing set (AL = 0,
// PL = 0 unless a case sets them). Where a shipped timing set makes a one-nCK violation of a rule
// break another rule as well (tRC = tRAS + tRP, tCCD_S = BL/2), the case widens the other rule's
// value in its own timing set so that exactly one rule is crossed.

// Positions are 64-bit and timing values 32-bit: the sign-extending sums below are intended.
// verilator lint_off WIDTHEXPAND

function automatic tm_t base_tm();
  return elb_tb_timing_pkg::timing_by_cfg(CFG_NAME);
endfunction

// WR and RTP as MR0 programs them: the smallest WR code at or above tWR, RTP = WR / 2.
function automatic int mr_nwr(tm_t t);
  int wrs  [10] = '{10, 12, 14, 16, 18, 20, 24, 22, 26, 28};
  int best;
  best = 99;
  foreach (wrs[i]) if (wrs[i] >= t.wr && wrs[i] < best) best = wrs[i];
  return best;
endfunction

function automatic int max2(int a, int b);
  return (a > b) ? a : b;
endfunction

// ------------------------------------------------------------------------------------------
// Same-bank timing
// ------------------------------------------------------------------------------------------
task automatic sc_trcd(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  s.c_rd(b + s.cur.rcd - v, 0, 0, 0, 'h08, 1'b0);
endtask

task automatic sc_trp(bit v);
  longint b;
  longint p;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  // PRE 5 nCK after tRAS, so that the second ACT stays beyond tRC when tRP is one short.
  p = b + s.cur.ras + 5;
  s.c_pre(p, 0, 0, 0);
  s.c_act(p + s.cur.rp - v, 0, 0, 0, 18'h0013);
endtask

// tRP after the auto-precharge of a RDA: precharge at AL + RTP after the RDA (RDA at tRAS).
task automatic sc_trp_rda(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  r = b + s.cur.ras;
  s.c_rd(r, 0, 0, 0, 'h10, 1'b1);
  s.c_act(r + s.cur.al + mr_nwr(s.cur) / 2 + s.cur.rp - v, 0, 0, 0, 18'h0013);
endtask

// tRP after the auto-precharge of a WRA: precharge WR (MR0) after the end of the write data.
task automatic sc_trp_wra(bit v);
  longint b;
  longint w;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  w = b + s.cur.ras;
  s.c_wr(w, 0, 0, 0, 'h10, 1'b1);
  s.c_act(w + s.cur.al + s.cur.cwl + 4 + mr_nwr(s.cur) + s.cur.rp - v, 0, 0, 0, 18'h0013);
endtask

task automatic sc_tras(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  s.c_pre(b + s.cur.ras - v, 0, 0, 0);
endtask

task automatic sc_trc(bit v);
  longint b;
  tm_t t;
  t = base_tm();
  t.rc = t.ras + t.rp + 3;
  powerup(t, b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  s.c_pre(b + s.cur.ras, 0, 0, 0);
  s.c_act(b + s.cur.rc - v, 0, 0, 0, 18'h0013);
endtask

// tRC from an ACT to a REF (sre = 0) or a self-refresh entry (sre = 1, a REF with CKE falling):
// tRC widened to tRAS + tRP + 3 so that the REF one nCK early still meets tRP after the PRE.
task automatic sc_trc_ref(bit v, bit sre);
  longint b;
  longint r;
  tm_t t;
  t = base_tm();
  t.rc = t.ras + t.rp + 3;
  powerup(t, b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  s.c_pre(b + s.cur.ras, 0, 0, 0);
  r = b + s.cur.rc - v;
  s.c_ref(r, s.rk_mask(0));
  if (sre) begin
    s.cke_at(r, s.rk_mask(0), 1'b0);
    s.cke_at(r + s.cur.cke + 2, s.rk_mask(0), 1'b1);
  end
endtask

task automatic sc_twr(bit v);
  longint b;
  longint w;
  int d;
  powerup(base_tm(), b);
  d = s.cur.al + s.cur.cwl + 4 + s.cur.wr;
  s.c_act(b, 0, 0, 0, 18'h0012);
  w = b + max2(s.cur.rcd, s.cur.ras - d);
  s.c_wr(w, 0, 0, 0, 'h18, 1'b0);
  s.c_pre(w + d - v, 0, 0, 0);
endtask

task automatic sc_trtp(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0012);
  r = b + s.cur.ras;
  s.c_rd(r, 0, 0, 0, 'h18, 1'b0);
  s.c_pre(r + s.cur.al + s.cur.rtp - v, 0, 0, 0);
endtask

// ------------------------------------------------------------------------------------------
// Same-rank timing
// ------------------------------------------------------------------------------------------
// Two banks open: (bg0, ba0) at b and (bg, ba) tRRD_L later; returns the first column position.
function automatic longint open_two(longint b, int bg, int ba);
  s.c_act(b, 0, 0, 0, 18'h0021);
  s.c_act(b + s.cur.rrd_l, 0, bg, ba, 18'h0022);
  return b + s.cur.rrd_l + s.cur.rcd;
endfunction

task automatic sc_tccd_s(bit v);
  longint b;
  longint r;
  tm_t t;
  t = base_tm();
  t.ccd_s = 5;  // one short of 5 keeps the two bursts apart on DQ
  powerup(t, b);
  r = open_two(b, 1, 0);
  s.c_rd(r, 0, 0, 0, 'h20, 1'b0);
  s.c_rd(r + s.cur.ccd_s - v, 0, 1, 0, 'h20, 1'b0);
endtask

task automatic sc_tccd_l(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_two(b, 0, 1);
  s.c_rd(r, 0, 0, 0, 'h20, 1'b0);
  s.c_rd(r + s.cur.ccd_l - v, 0, 0, 1, 'h20, 1'b0);
endtask

task automatic sc_tccd_l_wr(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_two(b, 0, 1);
  s.c_wr(r, 0, 0, 0, 'h20, 1'b0);
  s.c_wr(r + s.cur.ccd_l - v, 0, 0, 1, 'h20, 1'b0);
endtask

task automatic sc_trrd_s(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0031);
  s.c_act(b + s.cur.rrd_s - v, 0, 1, 0, 18'h0032);
endtask

task automatic sc_trrd_l(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0031);
  s.c_act(b + s.cur.rrd_l - v, 0, 0, 1, 18'h0032);
endtask

// Four ACTs tRRD_L apart, the fifth tFAW after the first (bank i = bg i % NBG, ba i / NBG).
task automatic sc_tfaw(bit v);
  longint b;
  powerup(base_tm(), b);
  if (4 * s.cur.rrd_l > s.cur.faw - 1)
    $fatal(1, "mem_selftest %s: tFAW case needs 4 tRRD_L < tFAW", NAME);
  for (int i = 0; i < 4; i++) s.c_act(b + i * s.cur.rrd_l, 0, i % NBG, i / NBG, 18'(16'h40 + i));
  s.c_act(b + s.cur.faw - v, 0, 0, 4 / NBG, 18'h0044);
endtask

task automatic sc_twtr_s(bit v);
  longint b;
  longint w;
  powerup(base_tm(), b);
  w = open_two(b, 1, 0);
  s.c_wr(w, 0, 0, 0, 'h30, 1'b0);
  s.c_rd(w + s.cur.cwl + 4 + s.cur.wtr_s - v, 0, 1, 0, 'h30, 1'b0);
endtask

task automatic sc_twtr_l(bit v);
  longint b;
  longint w;
  powerup(base_tm(), b);
  w = open_two(b, 0, 1);
  s.c_wr(w, 0, 0, 0, 'h30, 1'b0);
  s.c_rd(w + s.cur.cwl + 4 + s.cur.wtr_l - v, 0, 0, 1, 'h30, 1'b0);
endtask

// RD to WR: RL + BL/2 - WL + 2 nCK (the standard's bus turnaround, rtw_gap in the timing set).
task automatic sc_rd_to_wr(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_two(b, 1, 0);
  s.c_rd(r, 0, 0, 0, 'h38, 1'b0);
  s.c_wr(r + s.rl + 4 + s.cur.rtw_gap - s.wl - v, 0, 1, 0, 'h38, 1'b0);
endtask

// ------------------------------------------------------------------------------------------
// Rank-to-rank gaps on the shared data bus (configurations with two ranks)
// ------------------------------------------------------------------------------------------
// Bank (bg0, ba0) open in rank 0 and rank 1; returns the first column position.
function automatic longint open_ranks(longint b);
  s.c_act(b, 0, 0, 0, 18'h0051);
  s.c_act(b + 1, 1, 0, 0, 18'h0052);
  return b + 1 + s.cur.rcd;
endfunction

task automatic sc_rank_rd_rd(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_ranks(b);
  s.c_rd(r, 0, 0, 0, 'h40, 1'b0);
  s.c_rd(r + 4 + s.cur.rtrs - v, 1, 0, 0, 'h40, 1'b0);
endtask

task automatic sc_rank_wr_wr(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_ranks(b);
  s.c_wr(r, 0, 0, 0, 'h40, 1'b0);
  s.c_wr(r + 4 + s.cur.rtrs - v, 1, 0, 0, 'h40, 1'b0);
endtask

task automatic sc_rank_rd_wr(bit v);
  longint b;
  longint r;
  powerup(base_tm(), b);
  r = open_ranks(b);
  s.c_rd(r, 0, 0, 0, 'h40, 1'b0);
  s.c_wr(r + s.rl + 4 + s.cur.rtrs - s.wl - v, 1, 0, 0, 'h40, 1'b0);
endtask

// WR then RD of the other rank: with RL > WL the RD may come before the WR's data ends; the case
// widens tRTRS until the RD lies 2 nCK after the WR, so that one nCK short is still a new command
// slot.
task automatic sc_rank_wr_rd(bit v);
  longint b;
  longint r;
  tm_t t;
  int o;
  t = base_tm();
  o = t.al + t.cwl + 4 + t.rtrs - t.al - t.cl;
  if (o < 2) t.rtrs += 2 - o;
  powerup(t, b);
  r = open_ranks(b);
  s.c_wr(r, 0, 0, 0, 'h40, 1'b0);
  s.c_rd(r + s.wl + 4 + s.cur.rtrs - s.rl - v, 1, 0, 0, 'h40, 1'b0);
endtask

// Overlapping bursts of two ranks (tRTRS 0, so that abutting bursts are legal).
task automatic sc_dq_conflict(bit v);
  longint b;
  longint r;
  tm_t t;
  t = base_tm();
  t.rtrs = 0;
  powerup(t, b);
  r = open_ranks(b);
  s.c_rd(r, 0, 0, 0, 'h48, 1'b0);
  s.c_wr(r + s.rl + 4 - s.wl - v, 1, 0, 0, 'h48, 1'b0);
endtask

// ------------------------------------------------------------------------------------------
// Refresh, mode registers, ZQ, power-up, power-down and self-refresh
// ------------------------------------------------------------------------------------------
task automatic sc_trfc(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_ref(b, s.rk_mask(0));
  s.c_act(b + s.cur.rfc - v, 0, 0, 0, 18'h0061);
endtask

task automatic sc_tmod(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_mrs(b, s.rk_mask(0), 4, s.mr_value(4, s.cur));
  s.c_act(b + s.cur.mod - v, 0, 0, 0, 18'h0062);
endtask

task automatic sc_tmrd(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_mrs(b, s.rk_mask(0), 4, s.mr_value(4, s.cur));
  s.c_mrs(b + s.cur.mrd - v, s.rk_mask(0), 4, s.mr_value(4, s.cur));
endtask

task automatic sc_tzqinit(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64, 64, p);
  p = s.pu_mrs(p + longint'(s.cur.xpr), -1);
  s.c_zq(p, s.all_ranks(), 1'b1);
  s.c_act(p + s.cur.zqinit - v, 0, 0, 0, 18'h0063);
endtask

task automatic sc_tzqoper(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_zq(b, s.rk_mask(0), 1'b1);
  s.c_act(b + s.cur.zqoper - v, 0, 0, 0, 18'h0064);
endtask

task automatic sc_tzqcs(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_zq(b, s.rk_mask(0), 1'b0);
  s.c_act(b + s.cur.zqcs - v, 0, 0, 0, 18'h0065);
endtask

task automatic sc_txpr(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64, 64, p);
  s.c_mrs(p + s.cur.xpr - v, s.all_ranks(), 3, s.mr_value(3, s.cur));
endtask

// Power-down: CKE low tCKE + 1, then tXP to the next command.
task automatic sc_txp(bit v);
  longint b;
  longint x;
  powerup(base_tm(), b);
  s.cke_at(b, s.rk_mask(0), 1'b0);
  x = b + s.cur.cke + 1;
  s.cke_at(x, s.rk_mask(0), 1'b1);
  s.c_act(x + s.cur.xp - v, 0, 0, 0, 18'h0066);
endtask

// Self-refresh: entry is a REF with CKE falling; exit tCKESR (tCKE + 1) later.
task automatic sc_txs(bit v);
  longint b;
  longint x;
  powerup(base_tm(), b);
  s.c_ref(b, s.rk_mask(0));
  s.cke_at(b, s.rk_mask(0), 1'b0);
  x = b + s.cur.cke + 2;
  s.cke_at(x, s.rk_mask(0), 1'b1);
  s.c_act(x + s.cur.xs - v, 0, 0, 0, 18'h0067);
endtask

task automatic sc_txsdll(bit v);
  longint b;
  longint x;
  powerup(base_tm(), b);
  s.c_ref(b, s.rk_mask(0));
  s.cke_at(b, s.rk_mask(0), 1'b0);
  x = b + s.cur.cke + 2;
  s.cke_at(x, s.rk_mask(0), 1'b1);
  s.c_act(x + s.cur.xs, 0, 0, 0, 18'h0068);
  s.c_rd(x + s.cur.xsdll - v, 0, 0, 0, 'h50, 1'b0);
endtask

task automatic sc_tcke(bit v);
  longint b;
  powerup(base_tm(), b);
  s.cke_at(b, s.rk_mask(0), 1'b0);
  s.cke_at(b + s.cur.cke - v, s.rk_mask(0), 1'b1);
endtask

task automatic sc_tckesr(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_ref(b, s.rk_mask(0));
  s.cke_at(b, s.rk_mask(0), 1'b0);
  s.cke_at(b + s.cur.cke + 1 - v, s.rk_mask(0), 1'b1);
endtask

// Power-down entry after a RD: tRDPDEN = RL + BL/2 + 1.
task automatic sc_pd_entry(bit v);
  longint b;
  longint r;
  longint e;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0069);
  r = b + s.cur.rcd;
  s.c_rd(r, 0, 0, 0, 'h58, 1'b0);
  e = r + s.rl + 4 + 1 - v;
  s.cke_at(e, s.rk_mask(0), 1'b0);
  s.cke_at(e + s.cur.cke + 1, s.rk_mask(0), 1'b1);
endtask

// DLL reset (MR0 A8) to the first RD: tDLLK.
task automatic sc_tdllk(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_mrs(b, s.rk_mask(0), 0, s.mr_value(0, s.cur));
  s.c_act(b + s.cur.mod, 0, 0, 0, 18'h006a);
  s.c_rd(b + s.cur.xsdll - v, 0, 0, 0, 'h58, 1'b0);
endtask

// Nine tREFI from the power-up ZQCL without a REF: 8 postponed is the limit, so a REF on the
// last nCK before the ninth tREFI ends is in time and one on that nCK is late (every rank).
task automatic sc_refresh_postpone(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_ref(s.zq_pos + 9 * longint'(s.cur.refi) - 1 + v, s.all_ranks());
endtask

// Right after power-up: 8 periodic REFs pulled in are the limit of the controller's schedule, a
// ninth is one too many (rule refresh_periodic; the device takes it without credit).
task automatic sc_refresh_pull_in(bit v);
  longint b;
  powerup(base_tm(), b);
  for (int i = 0; i < 8 + int'(v); i++) s.c_ref(b + i * s.cur.rfc, s.rk_mask(0));
endtask

// Right after power-up: 16 extra REFs tRFC apart are the most that 2 x tREFI may hold, a 17th
// is one too many (rule refresh_burst); extra REFs take no credit of the periodic schedule.
task automatic sc_refresh_burst(bit v);
  longint b;
  powerup(base_tm(), b);
  for (int i = 0; i < 16 + int'(v); i++) begin
    u_mem.extra_ref(0);
    s.c_ref(b + i * s.cur.rfc, s.rk_mask(0));
  end
endtask

// Right after power-up: 8 periodic and 2 extra REFs pulled in give the device a credit of 8
// only (REFs pulled in beyond 8 reduce no later REF), so the next REF is due before the 17th
// tREFI from the power-up ZQCL ends; one on that nCK is late (rule refresh_interval, every rank).
task automatic sc_refresh_credit(bit v);
  longint b;
  powerup(base_tm(), b);
  for (int i = 0; i < 10; i++) begin
    if (i >= 8) for (int unsigned r = 0; r < NR; r++) u_mem.extra_ref(r);
    s.c_ref(b + i * s.cur.rfc, s.all_ranks());
  end
  s.c_ref(s.zq_pos + 17 * longint'(s.cur.refi) - 1 + v, s.all_ranks());
endtask

// Right after power-up: 8 extra REFs stand in for no periodic REF, so the periodic REF is due
// before the ninth tREFI from the power-up ZQCL ends, although the device has a credit of 8;
// one on that nCK is late (rule refresh_periodic, every rank).
task automatic sc_refresh_extra_owed(bit v);
  longint b;
  powerup(base_tm(), b);
  for (int i = 0; i < 8; i++) begin
    for (int unsigned r = 0; r < NR; r++) u_mem.extra_ref(r);
    s.c_ref(b + i * s.cur.rfc, s.all_ranks());
  end
  s.c_ref(s.zq_pos + 9 * longint'(s.cur.refi) - 1 + v, s.all_ranks());
endtask

// ------------------------------------------------------------------------------------------
// Commands in the wrong device state (v = 1) against the legal sequence (v = 0)
// ------------------------------------------------------------------------------------------
task automatic sc_act_open_bank(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0071);
  if (!v) s.c_pre(b + s.cur.ras, 0, 0, 0);
  s.c_act(b + s.cur.ras + s.cur.rp + 8, 0, 0, 0, 18'h0072);
endtask

task automatic sc_col_closed_bank(bit v);
  longint b;
  powerup(base_tm(), b);
  if (!v) s.c_act(b, 0, 0, 0, 18'h0073);
  s.c_rd(b + s.cur.rcd + 8, 0, 0, 0, 'h60, 1'b0);
endtask

// REF, MRS or ZQCS (k = 0, 1, 2) with a bank left open (v = 1) or precharged.
task automatic sc_open_banks(bit v, int k);
  longint b;
  longint p;
  powerup(base_tm(), b);
  s.c_act(b, 0, 1 % NBG, 2, 18'h0074);
  if (!v) s.c_pre(b + s.cur.ras, 0, 1 % NBG, 2);
  p = b + s.cur.ras + s.cur.rp + 8;
  case (k)
    0: s.c_ref(p, s.rk_mask(0));
    1: s.c_mrs(p, s.rk_mask(0), 4, s.mr_value(4, s.cur));
    default: s.c_zq(p, s.rk_mask(0), 1'b0);
  endcase
endtask

task automatic sc_cmd_in_power_down(bit v);
  longint b;
  powerup(base_tm(), b);
  s.cke_at(b, s.rk_mask(0), 1'b0);
  if (v) s.c_act(b + 2, 0, 0, 0, 18'h0075);
  s.cke_at(b + s.cur.cke + 4, s.rk_mask(0), 1'b1);
endtask

task automatic sc_cmd_in_self_refresh(bit v);
  longint b;
  powerup(base_tm(), b);
  s.c_ref(b, s.rk_mask(0));
  s.cke_at(b, s.rk_mask(0), 1'b0);
  if (v) s.c_act(b + 3, 0, 0, 0, 18'h0076);
  s.cke_at(b + s.cur.cke + 8, s.rk_mask(0), 1'b1);
endtask

// A reserved encoding (v = 1) against a NOP (CS_n low, all of ACT_n, RAS_n, CAS_n, WE_n high).
task automatic sc_illegal_rfu(bit v);
  longint b;
  powerup(base_tm(), b);
  if (v) s.c_rfu(b, 0);
  else s.put(b, s.rk_mask(0), 1'b1, 1'b1, 1'b1, 1'b1, 0, 0, '0);
endtask

// A command on the nCK of the power-down exit (v = 1) against one tXP later.
task automatic sc_illegal_cke_edge(bit v);
  longint b;
  longint x;
  powerup(base_tm(), b);
  s.cke_at(b, s.rk_mask(0), 1'b0);
  x = b + s.cur.cke + 1;
  s.cke_at(x, s.rk_mask(0), 1'b1);
  s.c_act(v ? x : x + s.cur.xp, 0, 0, 0, 18'h0077);
endtask

// MPR mode (MR3 A2): an ACT is illegal (v = 1), an MPR read is legal.
task automatic sc_mpr_mode(bit v);
  longint b;
  logic [17:0] m3;
  powerup(base_tm(), b);
  m3 = s.mr_value(3, s.cur);
  m3[2] = 1'b1;
  s.c_mrs(b, s.rk_mask(0), 3, m3);
  if (v) s.c_act(b + s.cur.mod, 0, 0, 0, 18'h0078);
  else s.c_rd(b + s.cur.mod, 0, 0, 0, 'h00, 1'b0);
  s.c_mrs(b + s.cur.mod + s.rl + 16, s.rk_mask(0), 3, s.mr_value(3, s.cur));
endtask

// MPR write to MPR read: tWR_MPRR = tMOD + AL + PL (the write is also planted as mpr_mode).
task automatic sc_twr_mprr(bit v);
  longint b;
  logic [17:0] m3;
  logic [17:0] a;
  powerup(base_tm(), b);
  m3 = s.mr_value(3, s.cur);
  m3[2] = 1'b1;
  s.c_mrs(b, s.rk_mask(0), 3, m3);
  a = '0;
  a[7:0] = 8'h5a;
  // The MPR write itself is flagged (rule mpr_mode: the controller never writes MPR).
  u_mem.expect_violation("mpr_mode", 1);
  s.put(b + s.cur.mod, s.rk_mask(0), 1'b1, 1'b1, 1'b0, 1'b0, 0, 0, a);
  s.c_rd(b + 2 * s.cur.mod + s.cur.al + s.cur.pl - v, 0, 0, 0, 'h00, 1'b0);
  s.c_mrs(b + 2 * s.cur.mod + s.rl + 16, s.rk_mask(0), 3, s.mr_value(3, s.cur));
endtask

// Write-leveling mode (MR1 A7): only MRS is legal.
task automatic sc_wrlvl_mode(bit v);
  longint b;
  logic [17:0] m1;
  powerup(base_tm(), b);
  m1 = s.mr_value(1, s.cur);
  m1[7] = 1'b1;
  s.c_mrs(b, s.rk_mask(0), 1, m1);
  if (v) s.c_act(b + s.cur.mod, 0, 0, 0, 18'h0079);
  s.c_mrs(b + s.cur.mod + 16, s.rk_mask(0), 1, s.mr_value(1, s.cur));
endtask

// Burst chop: MR0 BL = BC4 (A1:A0 = 10) makes every column access a BC4, which the model
// does not support (the controller uses BL8 only).
task automatic sc_burst_chop(bit v);
  longint b;
  logic [17:0] m0;
  powerup(base_tm(), b);
  m0 = s.mr_value(0, s.cur);
  m0[8] = 1'b0;  // no DLL reset, so that the RD needs no tDLLK
  if (v) m0[1:0] = 2'b10;
  s.c_mrs(b, s.rk_mask(0), 0, m0);
  s.c_act(b + s.cur.mod, 0, 0, 0, 18'h007a);
  s.c_rd(b + s.cur.mod + s.cur.rcd, 0, 0, 0, 'h68, 1'b0);
endtask

// An ACT before every mode register was programmed (MR4 left out).
task automatic sc_init_mr(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64, 64, p);
  p = s.pu_mrs(p + longint'(s.cur.xpr), v ? 4 : -1);
  s.c_zq(p, s.all_ranks(), 1'b1);
  s.c_act(p + s.cur.zqinit, 0, 0, 0, 18'h007b);
endtask

// MR0 with a CAS latency other than the timing set's.
task automatic sc_mr_value(bit v);
  longint b;
  tm_t t;
  logic [17:0] m0;
  powerup(base_tm(), b);
  t = s.cur;
  if (v) t.cl = s.cur.cl + 1;
  m0 = s.mr_value(0, t);
  m0[8] = 1'b0;
  s.c_mrs(b, s.rk_mask(0), 0, m0);
endtask

// A command after RESET_n rose but before CKE rose.
task automatic sc_cmd_before_init(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64, 64, p);
  if (v) s.c_mrs(p - 8, s.all_ranks(), 3, s.mr_value(3, s.cur));
  p = s.pu_mrs(p + longint'(s.cur.xpr), -1);
  s.c_zq(p, s.all_ranks(), 1'b1);
endtask

// RESET_n low for less than the model's minimum (64 nCK). RESET_n changes only on cycle
// boundaries (the DFI assertions want it equal on every phase), so this case is one core
// cycle short rather than one nCK.
task automatic sc_reset_low(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64 - int'(v) * int'(R), 64, p);
endtask

// CKE high less than the model's minimum (64 nCK) after RESET_n rose.
task automatic sc_reset_cke(bit v);
  longint p;
  set_case_timing(base_tm());
  s.pu_reset(64, 64 - int'(v), p);
endtask

// ------------------------------------------------------------------------------------------
// DFI rules of the PHY model
// ------------------------------------------------------------------------------------------
// dfi_wrdata_en one nCK early: high where no WR expects it, low at the last expected nCK.
task automatic sc_wrdata_en(bit v);
  longint b;
  longint w;
  longint e;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0081);
  w = b + s.cur.rcd;
  s.c_wr(w, 0, 0, 0, 'h70, 1'b0);
  if (v) begin
    e = w + longint'(s.wl) - longint'(s.wrdata_gap);
    s.wren_at.delete(e + 3);
    s.wren_at[e-1] = 1'b1;
  end
endtask

task automatic sc_rddata_en(bit v);
  longint b;
  longint r;
  longint e;
  powerup(base_tm(), b);
  s.c_act(b, 0, 0, 0, 18'h0082);
  r = b + s.cur.rcd;
  s.c_rd(r, 0, 0, 0, 'h70, 1'b0);
  if (v) begin
    e = r + longint'(s.rl) - longint'(s.rden_gap);
    s.rden_at.delete(e + 3);
    s.rden_at[e-1] = 1'b1;
  end
endtask

// A masked write while DM is off (MR5 A10 = 0).
task automatic sc_data_mask(bit v);
  longint b;
  logic [17:0] m5;
  word_t d[4];
  wmask_t m[4];
  powerup(base_tm(), b);
  m5 = s.mr_value(5, s.cur);
  m5[10] = 1'b0;
  s.c_mrs(b, s.rk_mask(0), 5, m5);
  s.c_act(b + s.cur.mod, 0, 0, 0, 18'h0083);
  foreach (d[i]) begin
    d[i] = s.pattern(7, i);
    m[i] = '0;
  end
  if (v) m[1][0] = 1'b1;
  s.c_wr_data(b + s.cur.mod + s.cur.rcd, 0, 0, 0, 'h78, 1'b0, d, m);
endtask

// Wrong CA parity from the controller (v = 1) with parity on (PL of the speed bin in MR5).
task automatic sc_ca_parity(bit v);
  longint b;
  tm_t t;
  t = base_tm();
  t.pl = elb_ddr4_pkg::elb_ddr4_pl_of_speed(t.tck_ps);
  powerup(t, b);
  s.c_act(b, 0, 0, 0, 18'h0084);
  if (v) s.bad_par_at[b] = 1'b1;
  // The alert window ends before the next case.
  s.mark(b + s.cur.pl + 16 + 2 * int'(elb_ddr4_pkg::elb_ddr4_alert_pw(s.cur.tck_ps)));
endtask

// A command while dfi_ctrlupd_ack is high (v = 1) against one after the acknowledge fell.
task automatic sc_ctrlupd_idle(bit v);
  longint b;
  powerup(base_tm(), b);
  u_mem.set_phy_ctrlupd(1'b1, 2, 16);
  wait_pos(b);
  dfi_ctrlupd_req <= 1'b1;
  while (!dfi_ctrlupd_ack) @(posedge clk);
  if (v) s.c_act(s.fut() + R, 0, 0, 0, 18'h0085);
  while (dfi_ctrlupd_ack) @(posedge clk);
  dfi_ctrlupd_req <= 1'b0;
  if (!v) s.c_act(s.fut(), 0, 0, 0, 18'h0085);
  u_mem.set_phy_ctrlupd(1'b1, 2, 4);
endtask

// A command during the DFI low-power handshake (request and acknowledge high).
task automatic sc_lp_idle(bit v);
  longint b;
  powerup(base_tm(), b);
  wait_pos(b);
  dfi_lp_ctrl_req <= 1'b1;
  while (!dfi_lp_ack) @(posedge clk);
  if (v) s.c_act(s.fut(), 0, 0, 0, 18'h0086);
  wait_pos(s.fut() + 2 * R);
  dfi_lp_ctrl_req <= 1'b0;
  while (dfi_lp_ack) @(posedge clk);
  if (!v) s.c_act(s.fut(), 0, 0, 0, 18'h0086);
endtask

// dfi_dram_clk_disable while CKE is high (v = 1) against during power-down.
task automatic sc_clk_disable(bit v);
  longint b;
  powerup(base_tm(), b);
  if (!v) s.cke_at(b, s.rk_mask(0), 1'b0);
  wait_pos(b + 4 * R);
  dfi_dram_clk_disable[0] <= 1'b1;
  repeat (4) @(posedge clk);
  dfi_dram_clk_disable[0] <= 1'b0;
  repeat (2) @(posedge clk);
  if (!v) s.cke_at(s.fut(), s.rk_mask(0), 1'b1);
endtask

// dfi_phyupd_ack within phyupd_resp (16) core cycles of the first cycle of dfi_phyupd_req, or
// one cycle later.
task automatic sc_phyupd_resp(bit v);
  longint b;
  powerup(base_tm(), b);
  wait_pos(b);
  u_mem.set_phyupd_resp(16);
  u_mem.request_phyupd(0, 4);
  do @(posedge clk); while (!dfi_phyupd_req);
  repeat (15 + int'(v)) @(posedge clk);
  dfi_phyupd_ack <= 1'b1;
  while (dfi_phyupd_req) @(posedge clk);
  dfi_phyupd_ack <= 1'b0;
  repeat (4) @(posedge clk);
  u_mem.set_phyupd_resp(1024);
endtask
// verilator lint_on WIDTHEXPAND
