// elb_test_init_paths: the init sequencer's optional and error paths, from its specification
// (doc/units/init.rst, "Sequence", "Errors and timeouts", "Training sequencer", "Second start")
// and the register map (INIT_CFG, TRAIN_CTRL, BIST_CTRL, INIT_TIMEOUT). After the firmware
// bring-up every further start follows "Second start" (ports off, closed page policy,
// STATUS.QUIESCED) and keeps the taps trained by the first: TRAIN_TAP holds them, and a skipped
// or disabled step leaves them in use. 1. INIT_CFG.SKIP_TRAINING: training-done follows the
// self-test with no write-leveling strobe and no MPR read on DFI, TRAIN_STATUS.STEP idle;
// traffic with the lane-tap check on passes (the kept taps are right). 2. TRAIN_CTRL with write
// leveling off: no strobe, gate and eye reads, pass. 3. TRAIN_CTRL write leveling only: strobes,
// no MPR read, pass. 4. TRAIN_CTRL 0 with BIST_CTRL.EN 0 (no self-test): neither strobes nor
// MPR reads, training-done. 5. A start while the first is pending in the register block and
// one while the sequence runs (STATUS.INIT_BUSY) are ignored: one dfi_init_start for the three
// starts, one training-done and no second one. 6. A
// training wait beyond INIT_TIMEOUT (1 cycle, written during the write-leveling sweep, below the
// command scheduler's MRS spacing): TRAIN_STATUS STEP fail with TIMEOUT, FAULT_STATUS.INIT, no
// training-done; a start with the reset INIT_TIMEOUT then trains again. Traffic after every start
// that completed is checked by the scoreboard and the device model.
class elb_test_init_paths extends elb_test_base;
  localparam int unsigned WAIT_MAX = 100000;
  localparam bit [31:0] TRAIN_ALL = 32'h7;
  bit [63:0] base;

  function new(elb_tb_env e);
    super.new(e, "init_paths");
    base = 64'h0008_0000;
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  task wr(bit [11:0] a, bit [31:0] v);
    env.fw.wr(a, v);
  endtask

  task rd(bit [11:0] a, output bit [31:0] v);
    env.fw.rd(a, v);
  endtask

  task init_cfg(bit skip);
    wr(elb_reg_pkg::ELB_REG_INIT_CFG_OFFSET,
       (32'((1 << env.cfg.hw.num_ranks) - 1) << elb_reg_pkg::ELB_REG_INIT_CFG_RANK_EN_LSB) |
       (32'(skip) << elb_reg_pkg::ELB_REG_INIT_CFG_SKIP_TRAINING_LSB) |
       (32'(env.cfg.ecc_en) << elb_reg_pkg::ELB_REG_INIT_CFG_ECC_EN_LSB));
  endtask

  task start();
    wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET, 32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
  endtask

  // Traffic after a completed start: ports on, a filled window read back on every port.
  task traffic();
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    env.fill(0, base, 64'h1000);
    for (int unsigned p = 0; p < env.cfg.num_ports; p++)
      for (int unsigned i = 0; i < 4; i++)
        env.axi[p].push(
            burst(p, 0, base + 64'(i * 4 * env.cfg.gran_bytes), 4 * env.cfg.gran_bytes, 8'(i)));
    finish();
  endtask

  // The training-done interrupt after a start (cleared), INIT_DONE and TRAIN_DONE in STATUS, no
  // fault, and the taps in use of every rank (TRAIN_TAP) within one tap of the PHY model's true
  // delays of that rank (the
  // eye edges are not compared: a start without an eye sweep has none); ok = 0 on a time-out.
  task wait_done(string what, output bit ok);
    bit [31:0] st;
    int unsigned n;
    int unsigned n_ok;
    n = 0;
    while (!env.vif.irq && n < WAIT_MAX) begin
      env.wait_core(1);
      n++;
    end
    ok = env.vif.irq;
    check(ok, $sformatf("%s: no interrupt within %0d core cycles of the start", what, WAIT_MAX));
    if (!ok) return;
    rd(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, st);
    ok = st[elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB];
    check(ok, $sformatf("%s: IRQ_STATUS %08h without TRAIN_DONE", what, st));
    wr(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET,
       32'(1) << elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB);
    rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    check(
        st[elb_reg_pkg::ELB_REG_STATUS_INIT_DONE_LSB] &&
          st[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB],
        $sformatf("%s: STATUS %08h, INIT_DONE and TRAIN_DONE expected", what, st));
    rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    check(st[15:0] == 0, $sformatf("%s: FAULT_STATUS %08h", what, st));
    n_ok = 0;
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++)
      for (int unsigned l = 0; l < elb_pkg::num_lanes(env.cfg.hw); l++) begin
        int w, g, e;
        env.fw.read_taps(r, l, w, g, e);
        if (elb_fw::within_one(
                w, env.cfg.lane_w[r][l]
            ) && elb_fw::within_one(
                g, env.cfg.lane_g[r][l]
            ) && elb_fw::within_one(
                e, env.cfg.lane_e[r][l]
            ))
          n_ok++;
      end
    check(n_ok == elb_pkg::num_lanes(env.cfg.hw) * env.cfg.hw.num_ranks, $sformatf(
          "%s: %0d of %0d lanes of all ranks with their taps (TRAIN_TAP) within one tap of the %s",
          what,
          n_ok,
          elb_pkg::num_lanes(
              env.cfg.hw
          ) * env.cfg.hw.num_ranks,
          "true delays"
          ));
  endtask

  // A start with the given training setting; the PHY model's counts show which steps ran.
  task run_start(string what, bit skip, bit [31:0] train_ctrl, bit exp_wl, bit exp_mpr);
    int c0[7], c1[7];
    bit ok;
    bit [31:0] st;
    quiesce_for_init();
    init_cfg(skip);
    wr(elb_reg_pkg::ELB_REG_TRAIN_CTRL_OFFSET, train_ctrl);
    env.get_train_counts(c0);
    start();
    wait_done(what, ok);
    env.get_train_counts(c1);
    note($sformatf(
         "%s: %0d write-leveling strobes, %0d MPR read words", what, c1[0] - c0[0], c1[2] - c0[2]));
    check(
        (c1[0] != c0[0]) == exp_wl, $sformatf(
        "%s: %0d write-leveling strobes, %s expected", what, c1[0] - c0[0], exp_wl ? "some" : "none"
        ));
    check((c1[2] != c0[2]) == exp_mpr, $sformatf(
          "%s: %0d MPR read words, %s expected", what, c1[2] - c0[2], exp_mpr ? "some" : "none"));
    if (skip) begin
      rd(elb_reg_pkg::ELB_REG_TRAIN_STATUS_OFFSET, st);
      check(elb_fw::train_step(st) == elb_fw::TRAIN_STEP_IDLE, $sformatf(
            "%s: TRAIN_STATUS %08h, step idle expected with training skipped", what, st));
    end
    if (ok) traffic();
  endtask

  // Three starts: the second while the first is still pending in the register block (its apply
  // converts the timing set first), the third while the sequence runs (STATUS.INIT_BUSY); both
  // are ignored.
  task start_while_busy();
    bit ok;
    bit [31:0] st;
    int unsigned n_start;
    int unsigned k;
    quiesce_for_init();
    init_cfg(0);
    wr(elb_reg_pkg::ELB_REG_TRAIN_CTRL_OFFSET, TRAIN_ALL);
    n_start = env.init_start_rise_q.size();
    start();
    start();
    k = 0;
    do begin
      rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
      k++;
    end while (!st[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB] && k < 50);
    check(st[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB], $sformatf(
          "STATUS %08h after the start: INIT_BUSY clear", st));
    start();
    wait_done("start while busy", ok);
    check(env.init_start_rise_q.size() == n_start + 1, $sformatf(
          "start while busy: dfi_init_start rose %0d times for the three starts",
          env.init_start_rise_q.size() - n_start
          ));
    env.wait_core(2000);
    rd(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, st);
    check(!st[elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB], $sformatf(
          "IRQ_STATUS %08h: a second training-done after the ignored start", st));
    if (ok) traffic();
  endtask

  // INIT_TIMEOUT 1 once write leveling sweeps: a training grant wait times out.
  task training_timeout();
    int c0[7], c[7];
    bit [31:0] st;
    int unsigned n;
    bit ok;
    quiesce_for_init();
    init_cfg(0);
    wr(elb_reg_pkg::ELB_REG_TRAIN_CTRL_OFFSET, TRAIN_ALL);
    wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET,
       (32'(1) << elb_reg_pkg::ELB_REG_IRQ_ENABLE_TRAIN_DONE_LSB) |
       (32'(1) << (elb_reg_pkg::ELB_REG_IRQ_ENABLE_FAULT_LSB + elb_pkg::ELB_FLT_INIT)));
    env.get_train_counts(c0);
    start();
    ok = 0;
    for (n = 0; n < WAIT_MAX && !ok; n += 8) begin
      env.wait_core(8);
      env.get_train_counts(c);
      ok = (c[1] > c0[1] + 4);
    end
    check(ok, "training timeout: write leveling did not start");
    wr(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET, 1);
    n = 0;
    while (!env.vif.irq && n < WAIT_MAX) begin
      env.wait_core(1);
      n++;
    end
    check(env.vif.irq, "training timeout: no interrupt");
    env.wait_core(500);
    rd(elb_reg_pkg::ELB_REG_TRAIN_STATUS_OFFSET, st);
    check(elb_fw::train_step(st
          ) == elb_fw::TRAIN_STEP_FAIL && st[elb_reg_pkg::ELB_REG_TRAIN_STATUS_TIMEOUT_LSB],
          $sformatf(
          "TRAIN_STATUS %08h after a training wait timeout: step fail with TIMEOUT expected", st));
    rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    check(st[elb_pkg::ELB_FLT_INIT], $sformatf("FAULT_STATUS %08h: INIT clear", st));
    rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    check(!st[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB], $sformatf(
          "STATUS %08h: TRAIN_DONE after the training timeout", st));
    wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, 32'(1) << elb_pkg::ELB_FLT_INIT);
    wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET,
       32'(1) << elb_reg_pkg::ELB_REG_IRQ_ENABLE_TRAIN_DONE_LSB);
    wr(elb_reg_pkg::ELB_REG_INIT_TIMEOUT_OFFSET,
       32'((1 << elb_reg_pkg::ELB_REG_INIT_TIMEOUT_VALUE_W) - 1));
    // A start with the reset timeout trains again.
    start();
    wait_done("start after the training timeout", ok);
    if (ok) traffic();
  endtask

  virtual task run();
    bring_up();
    traffic();
    run_start("training skipped", 1, TRAIN_ALL, 0, 0);
    run_start("write leveling off", 0, 32'h6, 0, 1);
    run_start("write leveling only", 0, 32'h1, 1, 0);
    wr(elb_reg_pkg::ELB_REG_BIST_CTRL_OFFSET, 0);
    run_start("no step, no self-test", 0, 32'h0, 0, 0);
    wr(elb_reg_pkg::ELB_REG_BIST_CTRL_OFFSET, 1);
    start_while_busy();
    training_timeout();
  endtask
endclass
