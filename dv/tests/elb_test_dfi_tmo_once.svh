// elb_test_dfi_tmo_once: one detector per DFI handshake (safety monitor specification, "DFI
// handshake watchdogs": one detector per handshake; init unit specification, "Errors and
// timeouts"; refresh unit specification, "DFI controller-update windows", "PHY update
// requests"). Each handshake time-out in turn, caused by the PHY model with the bound
// programmed below it: the controller-update acknowledge held past CTRLUPD_TIME.MAX, a PHY
// update acknowledged later than PHYUPD_RESP, a PHY update held past PHYUPD_MAX of its type, the
// low-power acknowledge held past PWR_LP.WAKE_MAX at the exit, and dfi_init_complete later than
// DFI_TMO_INIT at a second start with INIT_TIMEOUT also below the delay (INIT_TIMEOUT times the
// init sequencer's grants and training waits only). For each: from the cause until 1,000 core cycles after the
// bound, fault_ue rises exactly once and fault_ce never; FAULT_STATUS holds DFI_TIMEOUT only;
// FAULT_CNT[DFI_TIMEOUT] grew by exactly one and every other class's counter is unchanged;
// WDOG_STATUS holds the one watchdog's bit. The second start then completes (the sequence waits
// for the late dfi_init_complete) with training done and traffic checked by the scoreboard.
// Before the fix, the init sequencer's own timeout on dfi_init_complete raises INIT beside
// DFI_TIMEOUT and ends the start in its error state: the init case fails.
class elb_test_dfi_tmo_once extends elb_test_fault_detect;
  localparam int unsigned SETTLE = 1000;
  int unsigned n_case_ok;

  function new(elb_tb_env e);
    super.new(e);
    name = "dfi_tmo_once";
    n_case_ok = 0;
  endfunction

  task all_counts(output int unsigned c[16]);
    for (int unsigned k = 0; k < 16; k++) fault_count(k, c[k]);
  endtask

  // The outcome of one case: exactly one DFI_TIMEOUT, from the one watchdog wbit.
  task expect_once(string what, int unsigned c0[16], int unsigned n_ce0, int unsigned n_ue0,
                   int unsigned wbit);
    int unsigned c1[16];
    bit [31:0] st;
    bit [31:0] ws;
    bit ok;
    ok = 1;
    all_counts(c1);
    fault_status(st);
    rd_reg(REG_WDOG_STATUS, ws);
    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned exp;
      exp = c0[k] + ((k == CLS_DFI) ? 1 : 0);
      if (c1[k] != exp) begin
        env.error($sformatf(
                  "%s: FAULT_CNT[%0d] %0d -> %0d, expected %0d", what, k, c0[k], c1[k], exp));
        ok = 0;
      end
    end
    if (st[15:0] != 16'(1 << CLS_DFI)) begin
      env.error($sformatf(
                "%s: FAULT_STATUS %04h, expected DFI_TIMEOUT only (%04h)",
                what,
                st[15:0],
                16'(1 << CLS_DFI)
                ));
      ok = 0;
    end
    if (ws[5:0] != 6'(1 << wbit)) begin
      env.error($sformatf("%s: WDOG_STATUS %02h, expected bit %0d only", what, ws[5:0], wbit));
      ok = 0;
    end
    if (env.fault_ue_rise_q.size() != n_ue0 + 1 || env.fault_ce_rise_q.size() != n_ce0) begin
      env.error($sformatf(
                "%s: fault_ue rose %0d times, fault_ce %0d times; expected 1 and 0",
                what,
                env.fault_ue_rise_q.size() - n_ue0,
                env.fault_ce_rise_q.size() - n_ce0
                ));
      ok = 0;
    end
    if (ok) begin
      env.sb.n_pass++;
      n_case_ok++;
      note($sformatf(
           "%s: one DFI_TIMEOUT, counted once, WDOG_STATUS bit %0d, no other class", what, wbit));
    end
    clear_all(what);
  endtask

  task start_case(string what, output int unsigned c0[16], output int unsigned n_ce0,
                  output int unsigned n_ue0);
    clear_all(what);
    all_counts(c0);
    n_ce0 = env.fault_ce_rise_q.size();
    n_ue0 = env.fault_ue_rise_q.size();
  endtask

  task ctrlupd_once();
    int unsigned c0[16], n_ce0, n_ue0;
    longint unsigned t;
    bit ok;
    start_case("ctrlupd acknowledge held", c0, n_ce0, n_ue0);
    env.set_phy_ctrlupd(1, 2, 1000, 1);
    wr_ctrlupd_time(4, 64);
    one_ctrlupd_window(t, ok);
    env.wait_core(1000 + SETTLE);
    expect_once("ctrlupd acknowledge held past CTRLUPD_TIME.MAX", c0, n_ce0, n_ue0,
                elb_pkg::ELB_WDOG_CTRLUPD);
    env.set_phy_ctrlupd(1, 2, 4);
    wr_ctrlupd_time(env.cfg.ctrlupd_min, env.cfg.ctrlupd_max);
  endtask

  task phyupd_resp_once();
    int unsigned c0[16], n_ce0, n_ue0;
    longint unsigned t, ta;
    bit ok;
    start_case("phyupd response", c0, n_ce0, n_ue0);
    wr_reg(elb_reg_pkg::ELB_REG_PHYUPD_RESP_OFFSET, 4);
    phy_update(1, 8, t, ta, ok);
    env.wait_core(SETTLE);
    expect_once("phyupd acknowledge later than PHYUPD_RESP", c0, n_ce0, n_ue0,
                elb_pkg::ELB_WDOG_PHYUPD);
    wr_reg(elb_reg_pkg::ELB_REG_PHYUPD_RESP_OFFSET, env.cfg.phyupd_resp);
  endtask

  task phyupd_hold_once();
    int unsigned c0[16], n_ce0, n_ue0;
    longint unsigned t, ta;
    bit ok;
    bit [11:0] a;
    a = 12'(elb_reg_pkg::ELB_REG_PHYUPD_MAX_OFFSET + 2 * elb_reg_pkg::ELB_REG_PHYUPD_MAX_STRIDE0);
    start_case("phyupd hold", c0, n_ce0, n_ue0);
    wr_reg(a, 32);
    phy_update(2, 200, t, ta, ok);
    env.wait_core(200 + SETTLE);
    expect_once("PHY update held past PHYUPD_MAX[2]", c0, n_ce0, n_ue0, WDOG_PHYUPD_HOLD);
    wr_reg(a, 0);
  endtask

  task lp_once();
    int unsigned c0[16], n_ce0, n_ue0;
    longint unsigned t;
    bit ok;
    clear_all("lp acknowledge held");
    env.set_phy_lp(1, 4, 200);
    wr_pwr_lp(1, 64, 32);
    enter_lp(t, ok);
    if (!ok) return;
    env.wait_core(64);
    start_case("lp acknowledge held", c0, n_ce0, n_ue0);
    wake_lp(gran(1));
    env.wait_core(200 + SETTLE);
    expect_once("lp acknowledge held past PWR_LP.WAKE_MAX", c0, n_ce0, n_ue0, elb_pkg::ELB_WDOG_LP);
    env.set_phy_lp(1, 4, 0);
    wr_pwr_lp(0, 16, 64);
  endtask

  // A second start with dfi_init_complete 12,000 cycles after dfi_init_start, DFI_TMO_INIT 6,000
  // and INIT_TIMEOUT 8,000 (below the delay, above the longest training wait, a refresh window
  // with its pull-ins): DFI_TIMEOUT once; the sequence goes on when the PHY completes. The fault
  // interrupts are off during the case, so that the interrupt is the training-done one.
  task init_once();
    int unsigned c0[16], n_ce0, n_ue0;
    longint unsigned t;
    bit ok;
    start_case("dfi_init_complete late", c0, n_ce0, n_ue0);
    enable_fault_irq(16'h0);
    env.set_init_delay(12000);
    wr_reg(REG_DFI_TMO_INIT, 6000);
    wr_reg(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET, 8000);
    quiesce_for_init();
    reinit(0, t);
    env.fw.wait_train_done(ok);
    if (!ok) env.error("second start with a late dfi_init_complete: no training-done");
    else env.sb.n_pass++;
    env.wait_core(SETTLE);
    expect_once("dfi_init_complete later than DFI_TMO_INIT", c0, n_ce0, n_ue0,
                elb_pkg::ELB_WDOG_INIT);
    env.set_init_delay(10);
    wr_reg(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET,
           32'((1 << elb_reg_pkg::ELB_REG_INIT_TIMEOUT_VALUE_W) - 1));
    enable_fault_irq(16'hFFFF & ~16'(1 << elb_pkg::ELB_FLT_DECERR));
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
  endtask

  virtual task run();
    base = 64'h0040_0000;
    bring_up();
    enable_fault_irq(16'hFFFF & ~16'(1 << elb_pkg::ELB_FLT_DECERR));
    env.fill(0, base, 64'h1000);
    ctrlupd_once();
    phyupd_resp_once();
    phyupd_hold_once();
    lp_once();
    init_once();
    final_traffic();
    if (n_case_ok != 5) env.error($sformatf("%0d of 5 cases passed", n_case_ok));
  endtask
endclass
