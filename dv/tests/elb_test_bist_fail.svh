// elb_test_bist_fail: the ECC boot self-test's failure at the top level, from the safety monitor
// specification ("Fault reporting", class BIST; "ECC boot self-test", "Self-test failure
// injection") and the init unit's (sequence, ERROR, second start). A normal bring-up (the
// self-test passes); BIST_CTRL.INJECT set, traffic without a fault; a second start on a quiesced
// channel: the self-test fails at step 0, FAULT_STATUS.BIST, its counter, fault_ue and the fault
// interrupt, init done and training done low, no training-done interrupt, no INIT fault. The
// self-test's start is not on a pin: the init unit's sequence starts it in the cycle after the
// grant of the last ZQCL of init, which the command scheduler's timing model puts on the DFI two
// cycles after its grant; so fault_ue must rise 4 (step 0) + 3 to 4 + 8 (reporting) cycles after
// the cycle before that ZQCL on the DFI (the detector table's tZQinit after the ZQCL is printed
// beside it). Then INJECT and the fault cleared and a third start: the self-test passes, init and
// training complete, and written data read back through every port is checked by the scoreboard.
// At the first bring-up the words driven into the encoder are the 16 steps' patterns, four each
// of zeros, ones, 0xAA.. and 0x55.., and the bits inverted between encoder and decoder in each
// step are the specified ones (RTL probes of the testbench: these checks fail at gate level).
class elb_test_bist_fail extends elb_test_safety_base;
  localparam int unsigned CLS = elb_pkg::ELB_FLT_BIST;
  localparam int unsigned STEP_CYC = 4;  // a step is checked 4 cycles after the previous one
  localparam int unsigned BIST_CYC = 64;  // 16 steps
  localparam int unsigned STEP_W = elb_reg_pkg::ELB_REG_BIST_STATUS_FAIL_STEP_W;

  bit [63:0] base;

  function new(elb_tb_env e);
    super.new(e, "bist_fail");
  endfunction

  function void check(bit ok, string msg);
    if (!ok) env.error(msg);
    else env.sb.n_pass++;
  endfunction

  task bist_status(output bit done, output bit fail, output int unsigned step);
    bit [31:0] v;
    rd_reg(REG_BIST_STATUS, v);
    done = v[elb_reg_pkg::ELB_REG_BIST_STATUS_DONE_LSB];
    fail = v[elb_reg_pkg::ELB_REG_BIST_STATUS_FAIL_LSB];
    step = 32'(v[elb_reg_pkg::ELB_REG_BIST_STATUS_FAIL_STEP_LSB+:STEP_W]);
  endtask

  // A passed self-test, init and training done, no BIST fault.
  task expect_pass(string what);
    bit done, fail;
    int unsigned step;
    bit [31:0] st;
    bist_status(done, fail, step);
    check(done && !fail, $sformatf(
          "%s: BIST_STATUS DONE %0d FAIL %0d, expected 1 and 0", what, done, fail));
    fault_status(st);
    check(!st[CLS] && !env.vif.fault_ue, $sformatf(
          "%s: FAULT_STATUS %08h, fault_ue %0d with a passing self-test", what, st, env.vif.fault_ue
          ));
    rd_reg(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    check(
        st[elb_reg_pkg::ELB_REG_STATUS_INIT_DONE_LSB] &&
          st[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB],
        $sformatf("%s: STATUS %08h, init done or training done low", what, st));
  endtask

  task traffic(bit [63:0] a);
    env.fill(0, a, 64'h1000);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
      env.axi[p].push(burst(p, 0, a + 64'(p) * 64'h200, 4 * env.cfg.gran_bytes, 8'(p)));
    finish();
  endtask

  // BIST_CTRL with the self-test enabled and INJECT as given, read back.
  task set_inject(bit inj);
    bit [31:0] v;
    wr_reg(REG_BIST_CTRL,
           (32'(1) << elb_reg_pkg::ELB_REG_BIST_CTRL_EN_LSB) |
           (32'(inj) << elb_reg_pkg::ELB_REG_BIST_CTRL_INJECT_LSB));
    rd_reg(REG_BIST_CTRL, v);
    check(v[1:0] == {inj, 1'b1}, $sformatf("BIST_CTRL reads %08h, written EN 1, INJECT %0d", v, inj
          ));
  endtask

  task start_init();
    wr_reg(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
           32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
  endtask

  // The start with INJECT set: the self-test fails at step 0.
  task fail_case();
    int unsigned cnt0, cnt, n0, step, zqinit;
    longint unsigned t_zq, t_bs, t_ue, lo, hi;
    bit done, fail, ok;
    bit [31:0] st;
    zqinit = cyc(env.cfg.tm.zqinit);
    fault_count(CLS, cnt0);
    n0 = env.fault_ue_rise_q.size();
    // The bring-up left its INIT_DONE and APPLY_DONE interrupt bits set.
    wr_reg(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, 32'h7);
    env.mlog.ev.delete();
    env.mlog.on = 1;
    start_init();
    wait_grow(env.fault_ue_rise_q, n0, env.fw.init_timeout, ok);
    env.mlog.on = 0;
    t_zq = env.mlog.last(elb_dfi_ev::EV_ZQCL);
    if (!ok) begin
      env.error("self-test failure injection: fault_ue did not rise");
    end else if (t_zq == 0) begin
      env.error("self-test failure injection: fault_ue rose with no ZQCL of init on the DFI");
    end else begin
      // The command scheduler puts a command granted in g on the DFI in g + 2; init enters
      // BIST, with the start pulse, in g + 1; step 0 is checked 4 cycles after the start.
      t_bs = t_zq - 1;
      t_ue = env.fault_ue_rise_q[n0];
      lo   = t_bs + STEP_CYC + FAULT_OUT_LAT;
      hi   = t_bs + STEP_CYC + FAULT_BOUND;
      if (t_ue < lo || t_ue > hi)
        env.error($sformatf(
                  "%s: fault_ue %0d cycles after the self-test's start, bound %0d + %0d to %0d",
                  "self-test failure",
                  longint'(t_ue) - longint'(t_bs),
                  STEP_CYC,
                  FAULT_OUT_LAT,
                  STEP_CYC + FAULT_BOUND
                  ));
      else begin
        env.sb.n_pass++;
        note($sformatf(
             "%s: fault_ue %0d cycles after the self-test's start (specified %0d + %0d, %s %0d)",
             "self-test failure",
             t_ue - t_bs,
             STEP_CYC,
             FAULT_OUT_LAT,
             "at most",
             STEP_CYC + FAULT_BOUND
             ));
      end
      // The detector table's reading, the start tZQinit after the ZQCL on the DFI, for the log.
      note($sformatf(
           "self-test failure: fault_ue %0d cycles after the last ZQCL of init, tZQinit %0d",
           t_ue - t_zq,
           zqinit
           ));
    end
    // The rest of the self-test's 64 cycles, then the state of ERROR.
    env.wait_core(BIST_CYC + 16);
    check(env.vif.fault_ue, "self-test failure: fault_ue low while FAULT_STATUS.BIST is set");
    check(env.vif.irq, "self-test failure: irq low with the BIST fault interrupt enabled");
    bist_status(done, fail, step);
    check(done && fail && step == 0, $sformatf(
          "self-test failure: BIST_STATUS DONE %0d FAIL %0d FAIL_STEP %0d, expected 1, 1, 0",
          done,
          fail,
          step
          ));
    fault_status(st);
    check(st[CLS], $sformatf("self-test failure: FAULT_STATUS %08h without BIST", st));
    check(!st[elb_pkg::ELB_FLT_INIT], $sformatf(
          "self-test failure: FAULT_STATUS %08h has INIT (the self-test reports BIST only)", st));
    fault_count(CLS, cnt);
    check(cnt > cnt0, $sformatf("self-test failure: FAULT_CNT[%0d] %0d, was %0d", CLS, cnt, cnt0));
    note($sformatf("self-test failure: FAULT_CNT[%0d] %0d -> %0d", CLS, cnt0, cnt));
    // Init stays in ERROR: no done, no training-done interrupt however long the test waits.
    env.wait_core(4000);
    rd_reg(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    check(
        !st[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB] &&
          !st[elb_reg_pkg::ELB_REG_STATUS_INIT_DONE_LSB] &&
          !st[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB],
        $sformatf(
        "self-test failure: STATUS %08h, expected init not busy, not done, training not done", st));
    rd_reg(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, st);
    check(
        !st[elb_reg_pkg::ELB_REG_IRQ_STATUS_INIT_DONE_LSB] &&
          !st[elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB] &&
          st[elb_reg_pkg::ELB_REG_IRQ_STATUS_FAULT_LSB+CLS],
        $sformatf(
        "self-test failure: IRQ_STATUS %08h, expected the BIST fault and no init or training done",
        st
        ));
    // Injection off, fault cleared: both outputs fall.
    set_inject(0);
    clear_faults(32'(1) << CLS);
    env.wait_core(8);
    fault_status(st);
    check(!st[CLS], $sformatf("FAULT_STATUS %08h: BIST not cleared", st));
    check(!env.vif.fault_ue && !env.vif.irq, $sformatf(
          "fault_ue %0d, irq %0d after the BIST fault was cleared", env.vif.fault_ue, env.vif.irq));
  endtask

  // The words the self-test drove into the encoder at the bring-up (ECC specification, "Error
  // injection and boot self-test"): 16 steps, four patterns (zeros, ones, 0xAA.., 0x55..), each
  // in four steps (clean, one data bit, one check bit, two data bits inverted after the encoder).
  function void check_patterns();
    int unsigned n[5];
    foreach (n[k]) n[k] = 0;
    foreach (env.bist_pat[i]) n[env.bist_pat[i]]++;
    check(env.bist_pat.size() == 16 && n[0] == 4 && n[1] == 4 && n[2] == 4 && n[3] == 4, $sformatf(
          "self-test encoder words: %0d bursts, %0d zeros, %0d ones, %0d 0xAA, %0d 0x55, %0d other",
          env.bist_pat.size(),
          n[0],
          n[1],
          n[2],
          n[3],
          n[4]
          ));
  endfunction

  // The bits inverted between encoder and decoder in each step at the bring-up (ECC
  // specification, "Error injection and boot self-test"): step s in beat s mod 8, with
  // d = (5 s + 3) mod DATA_W: kind s[1:0] = 1 data bit d, 2 check bit 2 + s[3:2], 3 data bits d
  // and d + 1, 0 none.
  function void check_err_positions();
    int unsigned dw, bw, k;
    dw = env.cfg.hw.dq_data_w;
    bw = elb_pkg::beat_w(env.cfg.hw);
    k  = 0;
    check(env.bist_err_n.size() == 16, $sformatf(
          "self-test decoder bursts: %0d, expected 16", env.bist_err_n.size()));
    for (int unsigned s = 0; s < 16 && s < env.bist_err_n.size(); s++) begin
      int unsigned exp[$], got[$], b, d;
      b = s % 8;
      d = (5 * s + 3) % dw;
      case (s % 4)
        1: exp.push_back(b * bw + d);
        2: exp.push_back(b * bw + dw + 2 + s / 4);
        3: begin
          exp.push_back(b * bw + d);
          exp.push_back(b * bw + (d + 1) % dw);
        end
        default: ;
      endcase
      for (int unsigned i = 0; i < env.bist_err_n[s]; i++) got.push_back(env.bist_err_pos[k+i]);
      k += env.bist_err_n[s];
      exp.sort();
      got.sort();
      check(got == exp, $sformatf(
            "self-test step %0d: bits %p inverted in the burst, expected %p", s, got, exp));
    end
  endfunction

  virtual task run();
    bit ok;
    bit [31:0] st;
    int unsigned cnt0, cnt, n_ue;
    base = 64'h0050_0000;
    env.bist_pat.delete();
    env.bist_err_n.delete();
    env.bist_err_pos.delete();
    bring_up();
    check_patterns();
    check_err_positions();
    enable_fault_irq(16'(1) << CLS);
    expect_pass("bring-up");
    // INJECT acts at the next self-test only: set now, the traffic sees no fault.
    n_ue = env.fault_ue_rise_q.size();
    set_inject(1);
    traffic(base);
    fault_status(st);
    check(st[15:0] == 0 && env.fault_ue_rise_q.size() == n_ue, $sformatf(
          "BIST_CTRL.INJECT set in DONE: FAULT_STATUS %08h, fault_ue rose %0d times under traffic",
          st,
          env.fault_ue_rise_q.size() - n_ue
          ));
    quiesce_for_init();
    fail_case();
    // Third start, injection off: the self-test passes and the controller comes up.
    fault_count(CLS, cnt0);
    start_init();
    env.fw.wait_train_done(ok);
    check(ok, "start after the self-test failure: init and training did not complete");
    expect_pass("start after the self-test failure");
    fault_count(CLS, cnt);
    check(cnt == cnt0, $sformatf(
          "FAULT_CNT[%0d] %0d, was %0d, with a passing self-test", CLS, cnt, cnt0));
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    traffic(base + 64'h10_0000);
    note("self-test failure and recovery checked");
  endtask
endclass
