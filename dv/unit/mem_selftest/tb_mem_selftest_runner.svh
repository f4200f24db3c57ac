// tb_mem_selftest_runner.svh: the case table and the runner of tb_mem_selftest_run (included in
// the module). Every rule case runs in both variants from a single call site (the table), so
// that the simulator inlines each case once.

// Positions are 64-bit and timing values 32-bit: the sign-extending sums below are intended.
// verilator lint_off WIDTHEXPAND

// ------------------------------------------------------------------------------------------
// Runner
// ------------------------------------------------------------------------------------------
task automatic play(string name, bit v);
  case (name)
    "tRCD": sc_trcd(v);
    "tRP": sc_trp(v);
    "tRP after RDA": sc_trp_rda(v);
    "tRP after WRA": sc_trp_wra(v);
    "tRAS": sc_tras(v);
    "tRC": sc_trc(v);
    "tRC (ACT to REF)": sc_trc_ref(v, 1'b0);
    "tRC (ACT to SRE)": sc_trc_ref(v, 1'b1);
    "tWR": sc_twr(v);
    "tRTP": sc_trtp(v);
    "tCCD_S": sc_tccd_s(v);
    "tCCD_L": sc_tccd_l(v);
    "tCCD_L (WR)": sc_tccd_l_wr(v);
    "tRRD_S": sc_trrd_s(v);
    "tRRD_L": sc_trrd_l(v);
    "tFAW": sc_tfaw(v);
    "tWTR_S": sc_twtr_s(v);
    "tWTR_L": sc_twtr_l(v);
    "rd_to_wr": sc_rd_to_wr(v);
    "rank_rd_rd": sc_rank_rd_rd(v);
    "rank_wr_wr": sc_rank_wr_wr(v);
    "rank_rd_wr": sc_rank_rd_wr(v);
    "rank_wr_rd": sc_rank_wr_rd(v);
    "dq_conflict": sc_dq_conflict(v);
    "tRFC": sc_trfc(v);
    "tMOD": sc_tmod(v);
    "tMRD": sc_tmrd(v);
    "tZQinit": sc_tzqinit(v);
    "tZQoper": sc_tzqoper(v);
    "tZQCS": sc_tzqcs(v);
    "tXPR": sc_txpr(v);
    "tXP": sc_txp(v);
    "tXS": sc_txs(v);
    "tXSDLL": sc_txsdll(v);
    "tCKE": sc_tcke(v);
    "tCKESR": sc_tckesr(v);
    "pd_entry": sc_pd_entry(v);
    "tDLLK": sc_tdllk(v);
    "tREFI postponed": sc_refresh_postpone(v);
    "tREFI pulled in": sc_refresh_pull_in(v);
    "16 REFs in 2 x tREFI": sc_refresh_burst(v);
    "tREFI credit of 8": sc_refresh_credit(v);
    "tREFI extra REFs owed": sc_refresh_extra_owed(v);
    "act_open_bank": sc_act_open_bank(v);
    "col_closed_bank": sc_col_closed_bank(v);
    "ref_open_banks": sc_open_banks(v, 0);
    "mrs_open_banks": sc_open_banks(v, 1);
    "zq_open_banks": sc_open_banks(v, 2);
    "cmd_in_power_down": sc_cmd_in_power_down(v);
    "cmd_in_self_refresh": sc_cmd_in_self_refresh(v);
    "illegal_cmd (reserved)": sc_illegal_rfu(v);
    "illegal_cmd (CKE edge)": sc_illegal_cke_edge(v);
    "mpr_mode": sc_mpr_mode(v);
    "tWR_MPRR": sc_twr_mprr(v);
    "wrlvl_mode": sc_wrlvl_mode(v);
    "burst_chop": sc_burst_chop(v);
    "init_mr": sc_init_mr(v);
    "mr_value": sc_mr_value(v);
    "cmd_before_init": sc_cmd_before_init(v);
    "reset_low": sc_reset_low(v);
    "reset_cke": sc_reset_cke(v);
    "wrdata_en": sc_wrdata_en(v);
    "rddata_en": sc_rddata_en(v);
    "data_mask": sc_data_mask(v);
    "ca_parity": sc_ca_parity(v);
    "ctrlupd_idle": sc_ctrlupd_idle(v);
    "lp_idle": sc_lp_idle(v);
    "clk_disable": sc_clk_disable(v);
    "phyupd_resp": sc_phyupd_resp(v);
    default: $fatal(1, "mem_selftest %s: no case %s", NAME, name);
  endcase
endtask

// One rule case in both variants: met exactly (nothing flagged) and crossed (exactly n
// violations of the rule, nothing else).
task automatic rule_case(string name, string rule, int unsigned n);
  for (int v = 0; v < 2; v++) begin
    int unsigned e0;
    int unsigned p0;
    int unsigned np;
    int unsigned ne;
    e0 = u_mem.error_count();
    p0 = u_mem.planted_count(rule);
    if (v != 0) u_mem.expect_violation(rule, n);
    play(name, v[0]);
    wait_pos(s.last_pos + 16 * R);
    np = u_mem.planted_count(rule) - p0;
    ne = u_mem.error_count() - e0;
    if (v != 0) u_mem.expect_violation(rule, 0);
    if (v == 0) begin
      s.check(np == 0 && ne == 0, $sformatf("%s met exactly: %0d flagged (expected none)", name, ne
              ));
    end else begin
      s.check(np == n && ne == 0, $sformatf(
              "%s crossed: %0d of %0d flagged as %s, %0d other violations", name, np, n, rule, ne));
    end
  end
endtask

// The rule cases: name (play), rule, violations in the crossed variant (0: one per rank, for
// commands to all ranks and for RESET_n and CKE, which every rank sees),
// and whether the case needs two ranks.
typedef struct {
  string name;
  string rule;
  int    n;
  bit    two_ranks;
} rule_case_t;

localparam int unsigned N_RULE_CASES = 69;

function automatic rule_case_t rule_cases(int i);
  rule_case_t t[N_RULE_CASES] = '{
      '{"tRCD", "tRCD", 1, 1'b0},
      '{"tRP", "tRP", 1, 1'b0},
      '{"tRP after RDA", "tRP", 1, 1'b0},
      '{"tRP after WRA", "tRP", 1, 1'b0},
      '{"tRAS", "tRAS", 1, 1'b0},
      '{"tRC", "tRC", 1, 1'b0},
      '{"tRC (ACT to REF)", "tRC", 1, 1'b0},
      '{"tRC (ACT to SRE)", "tRC", 1, 1'b0},
      '{"tWR", "tWR", 1, 1'b0},
      '{"tRTP", "tRTP", 1, 1'b0},
      '{"tCCD_S", "tCCD_S", 1, 1'b0},
      '{"tCCD_L", "tCCD_L", 1, 1'b0},
      '{"tCCD_L (WR)", "tCCD_L", 1, 1'b0},
      '{"tRRD_S", "tRRD_S", 1, 1'b0},
      '{"tRRD_L", "tRRD_L", 1, 1'b0},
      '{"tFAW", "tFAW", 1, 1'b0},
      '{"tWTR_S", "tWTR_S", 1, 1'b0},
      '{"tWTR_L", "tWTR_L", 1, 1'b0},
      '{"rd_to_wr", "rd_to_wr", 1, 1'b0},
      '{"rank_rd_rd", "rank_rd_rd", 1, 1'b1},
      '{"rank_wr_wr", "rank_wr_wr", 1, 1'b1},
      '{"rank_rd_wr", "rank_rd_wr", 1, 1'b1},
      '{"rank_wr_rd", "rank_wr_rd", 1, 1'b1},
      '{"dq_conflict", "dq_conflict", 1, 1'b1},
      '{"tRFC", "tRFC", 1, 1'b0},
      '{"tMOD", "tMOD", 1, 1'b0},
      '{"tMRD", "tMRD", 1, 1'b0},
      '{"tZQinit", "tZQinit", 1, 1'b0},
      '{"tZQoper", "tZQoper", 1, 1'b0},
      '{"tZQCS", "tZQCS", 1, 1'b0},
      '{"tXPR", "tXPR", 0, 1'b0},
      '{"tXP", "tXP", 1, 1'b0},
      '{"tXS", "tXS", 1, 1'b0},
      '{"tXSDLL", "tXSDLL", 1, 1'b0},
      '{"tCKE", "tCKE", 1, 1'b0},
      '{"tCKESR", "tCKESR", 1, 1'b0},
      '{"pd_entry", "pd_entry", 1, 1'b0},
      '{"tDLLK", "tDLLK", 1, 1'b0},
      '{"tREFI postponed", "refresh_interval", 0, 1'b0},
      '{"tREFI pulled in", "refresh_periodic", 1, 1'b0},
      '{"16 REFs in 2 x tREFI", "refresh_burst", 1, 1'b0},
      '{"tREFI credit of 8", "refresh_interval", 0, 1'b0},
      '{"tREFI extra REFs owed", "refresh_periodic", 0, 1'b0},
      '{"act_open_bank", "act_open_bank", 1, 1'b0},
      '{"col_closed_bank", "col_closed_bank", 1, 1'b0},
      '{"ref_open_banks", "ref_open_banks", 1, 1'b0},
      '{"mrs_open_banks", "mrs_open_banks", 1, 1'b0},
      '{"zq_open_banks", "zq_open_banks", 1, 1'b0},
      '{"cmd_in_power_down", "cmd_in_power_down", 1, 1'b0},
      '{"cmd_in_self_refresh", "cmd_in_self_refresh", 1, 1'b0},
      '{"illegal_cmd (reserved)", "illegal_cmd", 1, 1'b0},
      '{"illegal_cmd (CKE edge)", "illegal_cmd", 1, 1'b0},
      '{"mpr_mode", "mpr_mode", 1, 1'b0},
      '{"tWR_MPRR", "tWR_MPRR", 1, 1'b0},
      '{"wrlvl_mode", "wrlvl_mode", 1, 1'b0},
      '{"burst_chop", "burst_chop", 1, 1'b0},
      '{"init_mr", "init_mr", 1, 1'b0},
      '{"mr_value", "mr_value", 1, 1'b0},
      '{"cmd_before_init", "cmd_before_init", 0, 1'b0},
      '{"reset_low", "reset_low", 0, 1'b0},
      '{"reset_cke", "reset_cke", 0, 1'b0},
      '{"wrdata_en", "wrdata_en", 2, 1'b0},
      '{"rddata_en", "rddata_en", 2, 1'b0},
      '{"data_mask", "data_mask", 1, 1'b0},
      '{"ca_parity", "ca_parity", 1, 1'b0},
      '{"ctrlupd_idle", "ctrlupd_idle", 1, 1'b0},
      '{"lp_idle", "lp_idle", 1, 1'b0},
      '{"clk_disable", "clk_disable", 1, 1'b0},
      '{"phyupd_resp", "phyupd_resp", 1, 1'b0}
  };
  return t[i];
endfunction

task automatic run_all();
  for (int i = 0; i < int'(N_RULE_CASES); i++) begin
    rule_case_t c;
    c = rule_cases(i);
    if (c.two_ranks && NR < 2) continue;
    rule_case(c.name, c.rule, (c.n == 0) ? NR : c.n);
  end
  fc_data();
  fc_phy_latency();
  fc_mpr();
  fc_write_leveling();
  fc_eye();
  fc_mr_program();
  fc_ca_parity(0, 1'b0);
  fc_ca_parity(3, 1'b0);
  fc_ca_parity(0, 1'b1);
  fc_parity_off();
endtask
// verilator lint_on WIDTHEXPAND
