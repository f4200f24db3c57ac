// elb_ddr4_report: the rule table of the DDR4 device model and its timing checker. Every check
// has a name; set() enables or disables it (set_check of elb_tb_mem), flag() counts a violation
// of an enabled rule and prints "ELB_TB_ERROR: <rule>: <details>". Each rule prints its first
// print_limit violations and counts the rest. A self-test announces a violation it plants with
// expect_next(): the next violations of that rule are printed as expected and counted apart
// (planted), so that it can check that exactly the planted rule fired. Rule names and their
// meaning: dv/models/README.rst.
class elb_ddr4_report;
  bit enabled[string];
  int unsigned count[string];
  int unsigned planted[string];
  int unsigned total;
  int unsigned print_limit;
  string order[$];
  int unsigned expect_cnt[string];  // violations a self-test plants on purpose, per rule
  int unsigned expected_seen;

  function new();
    total = 0;
    print_limit = 20;
    expected_seen = 0;
    // Same-bank timing
    add("tRCD");
    add("tRP");
    add("tRAS");
    add("tRC");
    add("tWR");
    add("tRTP");
    // Same-rank timing
    add("tCCD_S");
    add("tCCD_L");
    add("tRRD_S");
    add("tRRD_L");
    add("tFAW");
    add("tWTR_S");
    add("tWTR_L");
    add("rd_to_wr");
    // Rank-to-rank gaps and the shared data bus
    add("rank_rd_rd");
    add("rank_rd_wr");
    add("rank_wr_rd");
    add("rank_wr_wr");
    add("dq_conflict");
    // Refresh, maintenance, power
    add("tRFC");
    add("refresh_interval");
    add("refresh_periodic");
    add("refresh_burst");
    add("row_hammer");
    add("tMOD");
    add("tMRD");
    add("tZQinit");
    add("tZQoper");
    add("tZQCS");
    add("tXPR");
    add("tXP");
    add("tXS");
    add("tXSDLL");
    add("tDLLK");
    add("tCKE");
    add("tCKESR");
    add("pd_entry");
    // Illegal commands for the device state
    add("act_open_bank");
    add("col_closed_bank");
    add("cmd_in_power_down");
    add("cmd_in_self_refresh");
    add("ref_open_banks");
    add("mrs_open_banks");
    add("zq_open_banks");
    add("illegal_cmd");
    add("mpr_mode");
    add("tWR_MPRR");
    add("wrlvl_mode");
    add("wrlvl_strobe");
    add("rdlvl_mpr");
    add("mr_program");
    add("burst_chop");
    add("init_mr");
    add("mr_value");
    // Power-up sequence
    add("cmd_before_init");
    add("reset_low");
    add("reset_cke");
    // DFI and PHY
    add("dfi_init");
    add("ca_parity");
    add("ca_pins");
    add("wrdata_en");
    add("rddata_en");
    add("data_mask");
    add("ctrlupd_idle");
    add("phyupd_idle");
    add("phyupd_ack");
    add("phyupd_resp");
    add("lp_idle");
    add("clk_disable");
    add("odt_pattern");
    // Write CRC (MR2 A12)
    add("wr_crc");
    add("crc_frame");
    add("wr_to_wr_crc");
  endfunction

  function void add(string r);
    enabled[r] = 1'b1;
    count[r]   = 0;
    planted[r] = 0;
    order.push_back(r);
  endfunction

  // Enables or disables one rule ("all" for every rule); returns 0 for an unknown name.
  function bit set(string r, bit on);
    if (r == "all") begin
      foreach (order[i]) enabled[order[i]] = on;
      return 1'b1;
    end
    if (!enabled.exists(r)) return 1'b0;
    enabled[r] = on;
    return 1'b1;
  endfunction

  // The next n violations of rule r are planted by a self-test: printed as expected, not
  // counted as errors. Returns 0 for an unknown rule.
  function bit expect_next(string r, int unsigned n);
    if (!enabled.exists(r)) return 1'b0;
    expect_cnt[r] = n;
    return 1'b1;
  endfunction

  // Announced violations of rule r that have not happened.
  function int unsigned pending(string r);
    if (!expect_cnt.exists(r)) return 0;
    return expect_cnt[r];
  endfunction

  function bit is_on(string r);
    return enabled.exists(r) && enabled[r];
  endfunction

  function void flag(string r, string msg);
    if (!enabled.exists(r)) begin
      total++;
      $display("ELB_TB_ERROR: model: unknown rule %s: %s", r, msg);
      return;
    end
    if (!enabled[r]) return;
    if (expect_cnt.exists(r) && expect_cnt[r] > 0) begin
      expect_cnt[r]--;
      expected_seen++;
      planted[r]++;
      $display("ELB_TB_EXPECTED: %s: %s (t=%0t)", r, msg, $time);
      return;
    end
    count[r]++;
    total++;
    if (count[r] <= print_limit) begin
      $display("ELB_TB_ERROR: %s: %s (t=%0t)", r, msg, $time);
    end else if (count[r] == print_limit + 1) begin
      $display("ELB_TB_ERROR: %s: more violations are counted, not printed (t=%0t)", r, $time);
    end
  endfunction

  // Protocol error of the test itself (a bad argument to a model function).
  function void usage(string msg);
    total++;
    $display("ELB_TB_ERROR: model: %s (t=%0t)", msg, $time);
  endfunction

  function void print();
    string s;
    int unsigned n;
    n = 0;
    s = "";
    foreach (order[i]) begin
      if (count[order[i]] != 0) begin
        s = {s, $sformatf(" %s=%0d", order[i], count[order[i]])};
        n++;
      end
    end
    if (n == 0) s = " none";
    $display("[mem] violations: %0d total;%s", total, s);
    s = "";
    foreach (order[i]) if (!enabled[order[i]]) s = {s, " ", order[i]};
    if (s != "") $display("[mem] rules disabled:%s", s);
  endfunction
endclass
