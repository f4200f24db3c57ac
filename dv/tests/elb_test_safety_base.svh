// elb_test_safety_base: helpers of the safety monitor's top-level tests, from the safety monitor
// specification: its registers ("Registers"), CA parity on at the lowest parity latency of the
// speed bin, the fault status and counters, and the replay duration bound of "Replay sequence"
// with the fault reporting pipeline of "Fault reporting".
class elb_test_safety_base extends elb_test_base;
  // Safety monitor registers (the register map of its specification)
  localparam bit [11:0] REG_REPLAY_CTRL = elb_reg_pkg::ELB_REG_REPLAY_CTRL_OFFSET;
  localparam bit [11:0] REG_ALERT_WINDOW = elb_reg_pkg::ELB_REG_ALERT_WINDOW_OFFSET;
  localparam bit [11:0] REG_ALERT_TIMEOUT = elb_reg_pkg::ELB_REG_ALERT_TIMEOUT_OFFSET;
  localparam bit [11:0] REG_REPLAY_STATUS = elb_reg_pkg::ELB_REG_REPLAY_STATUS_OFFSET;
  localparam bit [11:0] REG_DFI_TMO_INIT = elb_reg_pkg::ELB_REG_DFI_TMO_INIT_OFFSET;
  localparam bit [11:0] REG_DFI_TMO_RD = elb_reg_pkg::ELB_REG_DFI_TMO_RD_OFFSET;
  localparam bit [11:0] REG_WDOG_STATUS = elb_reg_pkg::ELB_REG_WDOG_STATUS_OFFSET;
  localparam bit [11:0] REG_INJ_CTRL = elb_reg_pkg::ELB_REG_INJ_CTRL_OFFSET;
  localparam bit [11:0] REG_INJ_DATA_MASK = elb_reg_pkg::ELB_REG_INJ_DATA_MASK_OFFSET;
  localparam bit [11:0] REG_INJ_CHECK_MASK = elb_reg_pkg::ELB_REG_INJ_CHECK_MASK_OFFSET;
  localparam bit [11:0] REG_INJ_ADDR = elb_reg_pkg::ELB_REG_INJ_ADDR_OFFSET;
  localparam bit [11:0] REG_INJ_STATUS = elb_reg_pkg::ELB_REG_INJ_STATUS_OFFSET;
  localparam bit [11:0] REG_PARITY_STATUS = elb_reg_pkg::ELB_REG_PARITY_STATUS_OFFSET;
  localparam bit [11:0] REG_BIST_CTRL = elb_reg_pkg::ELB_REG_BIST_CTRL_OFFSET;
  localparam bit [11:0] REG_BIST_STATUS = elb_reg_pkg::ELB_REG_BIST_STATUS_OFFSET;
  // Fault reporting: source pulse to fault_ce / fault_ue in 3 core cycles, to irq in 4; the
  // architecture's bound is 8.
  localparam int unsigned FAULT_OUT_LAT = 3;
  localparam int unsigned FAULT_BOUND = 8;
  // DDR4 standard: ALERT_n goes low PL + tPAR_ALERT_ON (at most 6 ns) after the errant command
  // and stays low tPAR_ALERT_PW (at most 48 nCK up to DDR4-2133, 96 nCK at DDR4-3200).
  localparam int unsigned ALERT_ON_PS = 6000;

  int unsigned ratio;
  int unsigned alert_window;
  int unsigned n_case;

  function new(elb_tb_env e, string n);
    super.new(e, n);
    ratio = env.cfg.hw.dfi_ratio;
    alert_window = 12;  // ALERT_WINDOW reset value
    n_case = 0;
  endfunction

  function int unsigned cyc(int nck);
    if (nck <= 0) return 0;
    return (nck + int'(ratio) - 1) / int'(ratio);
  endfunction

  function int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // CA parity on at the speed bin's lowest parity latency (DDR4 standard: 4 nCK up to
  // DDR4-2133, 6 nCK at DDR4-3200); the memory model takes the same timing set.
  task parity_on();
    env.cfg.tm.pl = (env.cfg.tm.tck_ps >= 938) ? 4 : 6;
    env.reload_timing();
    note($sformatf("CA parity on, PL = %0d nCK", env.cfg.tm.pl));
  endtask

  function int unsigned alert_pw_nck();
    if (env.cfg.tm.tck_ps >= 938) return 48;
    return 96;
  endfunction

  // Column gap of the replay, gap_col of "Replay sequence", in core cycles.
  function int unsigned gap_col();
    int wl, rl, g;
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t  = env.cfg.tm;
    wl = t.al + t.cwl + t.pl;
    rl = t.al + t.cl + t.pl;
    g  = cyc(t.al + t.rtp + t.rp);
    g  = max2(g, cyc(wl + 4 + t.wr + t.rp));
    g  = max2(g, cyc(t.rc));
    g  = max2(g, cyc(t.faw));
    g  = max2(g, cyc(rl + 4 + t.rtw_gap - wl));
    g  = max2(g, cyc(wl + 4 + t.wtr_l));
    g  = max2(g, cyc(t.ccd_l));
    g  = max2(g, cyc(4 + t.rtrs));
    g  = max2(g, cyc(rl + 4 + t.rtrs - wl));
    g  = max2(g, cyc(wl + 4 + t.rtrs - rl));
    return g;
  endfunction

  // Longest time from ALERT_n falling at the DFI to fault_ce for a replay of len column
  // entries, step by step as "Replay duration" gives them: ALERT_n low and the stop, an idle
  // DFI, PREA and tRP + 3, MRS of MR5 and tMOD + 3 per rank, tRCD + 1 and gap_col + 2 per entry,
  // W + 3 and an idle DFI, one release per entry, the one foreign maintenance command a
  // sequence may take in (a refresh request shown before the alert), then the fault pipeline.
  // A maintenance grant is counted with 2 cycles.
  function int unsigned replay_bound(int unsigned len);
    elb_tb_timing_pkg::elb_tb_timing_t t;
    int unsigned drain;
    int unsigned b;
    t = env.cfg.tm;
    drain = cyc(t.al + t.cl + t.pl) + env.cfg.phy_rdlat + 4;
    b = cyc(alert_pw_nck()) + 2 + drain;
    b += 2 + cyc(t.rp) + 3;
    b += env.cfg.hw.num_ranks * (2 + cyc(t.mod) + 3);
    b += len * (cyc(t.rcd) + 1 + gap_col() + 2);
    b += alert_window + 3 + drain;
    b += len + FAULT_OUT_LAT;
    b += foreign_wait();
    return b;
  endfunction

  // "Replay duration": a foreign maintenance command granted during the sequence lengthens it
  // by at most 3 + tf + tRP + tMOD + 6, tf = max(tRFC, tZQCS) whatever the refresh unit sends.
  function int unsigned foreign_wait();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = env.cfg.tm;
    return 3 + max2(cyc(t.rfc), cyc(t.zqcs)) + cyc(t.rp) + cyc(t.mod) + 6;
  endfunction

  function longint unsigned cyc_of_ps(longint unsigned t);
    return t / env.cfg.core_ps;
  endfunction

  // Checks the status bit, the counter (by at least one), the class output and the interrupt
  // of class cls, then clears the status; the output must rise within [t0, t0 + bound].
  task expect_fault(int unsigned cls, int unsigned cnt0, longint unsigned t0, int unsigned bound,
                    ref longint unsigned rise_q[$], input int unsigned n0, input string what);
    bit [31:0] st;
    int unsigned cnt;
    bit ue;
    bit ok;
    ue = elb_pkg::ELB_FAULT_IS_UE[cls];
    wait_grow(rise_q, n0, bound + 64, ok);
    if (!ok) begin
      env.error($sformatf("%s: %s did not rise", what, str_if(ue, "fault_ue", "fault_ce")));
    end else if (rise_q[n0] < t0 || rise_q[n0] > t0 + bound) begin
      env.error($sformatf(
                "%s: %s at %0d cycles from the cause, bound %0d",
                what,
                str_if(
                    ue, "fault_ue", "fault_ce"
                ),
                int'(rise_q[n0] - t0),
                bound
                ));
    end else begin
      env.sb.n_pass++;
      note($sformatf(
           "%s: %s %0d cycles after the cause (bound %0d)",
           what,
           str_if(
               ue, "fault_ue", "fault_ce"
           ),
           rise_q[n0] - t0,
           bound
           ));
    end
    env.wait_core(4);
    if (!env.vif.irq) env.error($sformatf("%s: irq low with the class's interrupt enabled", what));
    fault_status(st);
    if (!st[cls]) env.error($sformatf("%s: FAULT_STATUS %08h without class %0d", what, st, cls));
    fault_count(cls, cnt);
    if (cnt <= cnt0) env.error($sformatf("%s: FAULT_CNT[%0d] %0d, was %0d", what, cls, cnt, cnt0));
    clear_faults(32'(1) << cls);
    env.wait_core(8);
    fault_status(st);
    if (st[cls]) env.error($sformatf("%s: FAULT_STATUS bit %0d not cleared", what, cls));
    if (ue ? env.vif.fault_ue : env.vif.fault_ce)
      env.error($sformatf("%s: class output still high after the clear", what));
    n_case++;
  endtask

  task rd_reg(bit [11:0] a, output bit [31:0] v);
    env.fw.rd(a, v);
  endtask

  task wr_reg(bit [11:0] a, bit [31:0] v);
    env.fw.wr(a, v);
  endtask

  task fault_status(output bit [31:0] st);
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
  endtask

  task clear_faults(bit [31:0] mask);
    env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, mask);
  endtask

  task fault_count(int unsigned cls, output int unsigned n);
    bit [31:0] v;
    env.fw.rd(12'(elb_reg_pkg::ELB_REG_FAULT_CNT_OFFSET + 4 * cls), v);
    n = v;
  endtask

  // Interrupt enables of the given fault classes, beside the bring-up's own enables.
  task enable_fault_irq(bit [15:0] classes);
    bit [31:0] v;
    env.fw.rd(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET, v);
    v[elb_reg_pkg::ELB_REG_IRQ_ENABLE_FAULT_LSB+:16] = classes;
    env.fw.wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET, v);
  endtask

  // Waits up to max_cycles for queue q to grow beyond n; ok = 0 on a time-out.
  task wait_grow(ref longint unsigned q[$], input int unsigned n, input int unsigned max_cycles,
                 output bit ok);
    int unsigned k;
    k = 0;
    while (q.size() <= n && k < max_cycles) begin
      env.wait_core(1);
      k++;
    end
    ok = (q.size() > n);
  endtask

  // Waits until REPLAY_STATUS.ACTIVE is low (polled over APB); ok = 0 on a time-out.
  task wait_replay_done(int unsigned max_polls, output bit ok, output bit [31:0] st);
    ok = 0;
    for (int unsigned k = 0; k < max_polls; k++) begin
      rd_reg(REG_REPLAY_STATUS, st);
      if (!st[0]) begin
        ok = 1;
        return;
      end
    end
  endtask
endclass
