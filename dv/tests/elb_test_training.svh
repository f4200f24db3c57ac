// elb_test_training: write leveling, read gate and read data-eye training of every populated
// rank against the PHY model's delay sets, one per rank (init unit specification, "Training
// interface", rank selection: the set of a command's rank by its chip select), drawn from the
// seed with the ranks seeded differently. Phase 1: bring-up in the firmware order; the firmware
// model checks TRAIN_STATUS and that every lane's trained taps of every rank (TRAIN_TAP[l][r])
// are within one tap of that rank's true W, G and E; the test checks that the ranks' true delays
// differ, that every step ran on every rank (write-leveling strobes while that rank was in
// write-leveling mode, MPR reads to that rank, gate-mode and eye-mode reads), that MR1 and MR3
// of every rank are back at their programmed values, and then random traffic on every port into
// a window of every rank with the lane-tap check on (a lane whose taps for the command's rank
// are off corrupts its data), checked by the scoreboard, with no burst corrupted by a tap.
// Phase 2: a second start with one lane of one rank out of range in one step (lane, rank, step
// chosen from the seed: no 0-to-1 transition in write leveling or gate training, no passing tap
// in the eye): TRAIN_STATUS shows step fail with exactly that lane in that step's field, RANK the
// failing rank, and no timeout or alert, FAULT_STATUS.INIT is set, no training-done interrupt or
// status follows. Phase 3: the lane is restored, a third start trains again and traffic checks
// as in phase 1. With one delay set for all ranks (the tree before the per-rank taps) the PHY
// ports differ and the testbench does not build; a controller that trains only the first rank
// leaves rank 1's taps off and fails the tap check and the traffic of phase 1.
// After phases 1 and 3, TRAIN_EYE of every lane beyond the configuration reads 0 (rank 0).
class elb_test_training extends elb_test_base;
  localparam int unsigned FAULT_WAIT = 100000;  // core cycles for the faulty training to end

  function new(elb_tb_env e);
    super.new(e, "training");
  endfunction

  function void check(bit ok, string msg);
    if (ok) env.sb.n_pass++;
    else env.error(msg);
  endfunction

  // Most taps any lane's sweep must reach in each step to find its result on rank r: the 0-to-1
  // transition at W (write leveling) and G (gate), the first failing tap after the eye.
  function int max_tap(int unsigned r, int unsigned step);
    int m;
    m = 0;
    for (int unsigned l = 0; l < elb_pkg::num_lanes(env.cfg.hw); l++) begin
      int t;
      t = (step == 0) ? env.cfg.lane_w[r][l] :
          ((step == 1) ? env.cfg.lane_g[r][l] : env.cfg.lane_e[r][l] + env.cfg.lane_h[r][l] + 1);
      if (t > m) m = t;
    end
    return m;
  endfunction

  // Per-rank counts of the PHY model: write-leveling strobes in write-leveling mode and MPR
  // read words, args[r] and args[2 + r].
  task get_rank_counts(output int c[7]);
    elb_mem_cmd m = new(elb_mem_cmd::MEM_GET_TRAIN_RANK);
    env.mem(m);
    c = m.args;
  endtask

  // Every rank was trained since the per-rank counts prev: its strobes reach past its largest
  // W, and its MPR read words (4 per read) cover the gate sweep to its largest G and the eye
  // sweep past its largest E + H.
  task check_ranks(ref int prev[7], input string when);
    int c[7];
    get_rank_counts(c);
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      note($sformatf(
           "%s: rank %0d: %0d write-leveling strobes in its mode, %0d MPR read words",
           when,
           r,
           c[r] - prev[r],
           c[2+r] - prev[2+r]
           ));
      check(c[r] - prev[r] > max_tap(r, 0), $sformatf(
            "%s: rank %0d: %0d write-leveling strobes with the rank in its mode, largest W %0d",
            when,
            r,
            c[r] - prev[r],
            max_tap(
                r, 0
            )
            ));
      check(c[2+r] - prev[2+r] > 4 * (max_tap(r, 1) + max_tap(r, 2)), $sformatf(
            "%s: rank %0d: %0d MPR read words; sweeps to taps %0d and %0d need more",
            when,
            r,
            c[2+r] - prev[2+r],
            max_tap(
                r, 1
            ),
            max_tap(
                r, 2
            )
            ));
    end
    prev = c;
  endtask

  // The ranks' delay sets differ (a precondition of the per-rank check).
  function void check_seeded();
    int unsigned n;
    if (env.cfg.hw.num_ranks < 2) return;
    n = 0;
    for (int unsigned l = 0; l < elb_pkg::num_lanes(env.cfg.hw); l++)
    if (env.cfg.lane_w[0][l] != env.cfg.lane_w[1][l] || env.cfg.lane_g[0][l] != env.cfg.lane_g[1][l]
          || env.cfg.lane_e[0][l] != env.cfg.lane_e[1][l])
      n++;
    check(n > 0, "the PHY model's delay sets of rank 0 and rank 1 are equal");
    note($sformatf(
         "%0d of %0d lanes have different true delays on the two ranks",
         n,
         elb_pkg::num_lanes(
             env.cfg.hw
         )
         ));
  endfunction

  // Every step ran since the counts prev, reaching the taps its results need.
  task check_steps(ref int prev[7], input string when);
    int c[7];
    env.get_train_counts(c);
    note($sformatf(
         "%s: %0d write-leveling strobes (%0d in write-leveling mode), %0d MPR read words, %s",
         when,
         c[0] - prev[0],
         c[1] - prev[1],
         c[2] - prev[2],
         $sformatf(
             "%0d in gate mode, %0d in eye mode", c[3] - prev[3], c[4] - prev[4]
         )
         ));
    check(c[1] - prev[1] > max_tap(0, 0), $sformatf(
          "%s: %0d write-leveling strobes in write-leveling mode, the largest W is %0d",
          when,
          c[1] - prev[1],
          max_tap(
              0, 0
          )
          ));
    check(c[3] - prev[3] > max_tap(0, 1) && c[4] - prev[4] > max_tap(0, 2), $sformatf(
          "%s: %0d gate-mode and %0d eye-mode read words; sweeps to taps %0d and %0d needed",
          when,
          c[3] - prev[3],
          c[4] - prev[4],
          max_tap(
              0, 1
          ),
          max_tap(
              0, 2
          )
          ));
    prev = c;
  endtask

  // TRAIN_EYE of every lane at or above the configuration's lane count reads 0 (init unit
  // specification, "Training sequencer", read eye).
  task check_eye_beyond(string when);
    for (
        int unsigned l = elb_pkg::num_lanes(env.cfg.hw); l < elb_reg_pkg::ELB_REG_TRAIN_EYE_N0; l++
    ) begin
      bit [31:0] v;
      env.fw.rd(
          12'(elb_reg_pkg::ELB_REG_TRAIN_EYE_OFFSET + l * elb_reg_pkg::ELB_REG_TRAIN_EYE_STRIDE0),
          v);
      check(v == 0, $sformatf(
            "%s: TRAIN_EYE[%0d] of a lane beyond the configuration reads %08h", when, l, v));
    end
  endtask

  // No write burst or read word was corrupted by a lane's taps so far.
  task check_clean(string when);
    int c[7];
    env.get_train_counts(c);
    check(c[5] == 0 && c[6] == 0, $sformatf(
          "%s: %0d write bursts and %0d read words corrupted by lane taps", when, c[5], c[6]));
  endtask

  // MR1 and MR3 as the devices hold them: the programmed values (training left its modes).
  task check_mr_restored();
    for (int r = 0; r < env.cfg.hw.num_ranks; r++) begin
      for (int i = 0; i < 2; i++) begin
        int n;
        int v;
        bit ok;
        n = (i == 0) ? 1 : 3;
        env.get_mr(r, n, v);
        check(v == int'(elb_mr_calc::mr(n, env.cfg.tm, ok)), $sformatf(
              "rank %0d MR%0d after training: device holds %05h, programmed %05h",
              r,
              n,
              v,
              elb_mr_calc::mr(
                  n, env.cfg.tm, ok
              )
              ));
      end
    end
  endtask

  // Random traffic on every port over a filled window, checked by the scoreboard; with two
  // ranks port p uses the window of rank p % 2 (base with the rank bit of the address map).
  task traffic(bit [63:0] base);
    longint unsigned span;
    bit [63:0] b[elb_pkg::ELB_MAX_RANKS];
    span = 8 * 1024;
    for (int unsigned r = 0; r < env.cfg.hw.num_ranks; r++) begin
      b[r] = base;
      if (r != 0) b[r][env.cfg.map_rank] = 1'b1;
      env.fill(0, b[r], span);
    end
    for (int unsigned p = 0; p < env.cfg.num_ports; p++) begin
      automatic int unsigned pp = p;
      automatic elb_traffic_random g = new(env.cfg, pp, "random", b[pp%env.cfg.hw.num_ranks], span);
      g.limit = 40;
      g.max_beats = 32;
      env.axi[pp].set_backpressure(70, 70, 90);
      fork
        env.feed(pp, g, 4);
      join_none
    end
    wait fork;
    finish();
  endtask

  // Puts lane l of rank r out of range in one step: 0 write leveling, 1 read gate, 2 read eye.
  function void break_lane(int unsigned r, int unsigned l, int unsigned step, bit low);
    string what;
    case (step)
      0: begin
        env.cfg.lane_w[r][l] = low ? 0 : 200;
        what = low ? "W 0: response 1 at every tap" : "W 200: response 0 at every tap";
      end
      1: begin
        env.cfg.lane_g[r][l] = low ? 0 : 200;
        what = low ? "G 0: every tap passes" : "G 200: no tap passes";
      end
      default: begin
        env.cfg.lane_e[r][l] = low ? -40 : 200;
        env.cfg.lane_h[r][l] = 4;
        what = low ? "E -40, H 4: no tap in the eye" : "E 200, H 4: no tap in the eye";
      end
    endcase
    env.cfg.lane_dirty = 1;
    note($sformatf("rank %0d lane %0d out of range (%s)", r, l, what));
  endfunction

  // Second start with the broken lane of rank r: the fault and no training-done.
  task fault_phase(int unsigned r, int unsigned l, int unsigned step);
    bit [31:0] v;
    int unsigned n;
    // The INIT fault interrupt tells when the training has given up.
    env.fw.wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET,
              (32'(1) << elb_reg_pkg::ELB_REG_IRQ_ENABLE_TRAIN_DONE_LSB) |
              (32'(1) << (elb_reg_pkg::ELB_REG_IRQ_ENABLE_FAULT_LSB + elb_pkg::ELB_FLT_INIT)));
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    n = 0;
    while (!env.vif.irq && n < FAULT_WAIT) begin
      env.wait_core(1);
      n++;
    end
    check(env.vif.irq, $sformatf("no interrupt within %0d core cycles of the start", FAULT_WAIT));
    note($sformatf("interrupt %0d core cycles after the start", n));
    // Let a wrongly continuing sequence show itself.
    env.wait_core(2000);
    env.fw.rd(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, v);
    check(!v[elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB], $sformatf(
          "IRQ_STATUS %08h after a training fault: TRAIN_DONE set", v));
    env.fw.rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, v);
    check(!v[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB], $sformatf(
          "STATUS %08h after a training fault: TRAIN_DONE set", v));
    env.fw.rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, v);
    check(v[elb_reg_pkg::ELB_REG_FAULT_STATUS_INIT_LSB], $sformatf(
          "FAULT_STATUS %08h after a training fault: INIT clear", v));
    env.fw.rd(elb_reg_pkg::ELB_REG_TRAIN_STATUS_OFFSET, v);
    check(elb_fw::train_step(v) == elb_fw::TRAIN_STEP_FAIL, $sformatf(
          "TRAIN_STATUS %08h after a training fault: step %0d, fail is %0d",
          v,
          elb_fw::train_step(
              v
          ),
          elb_fw::TRAIN_STEP_FAIL
          ));
    for (int unsigned k = 0; k < 3; k++) begin
      int exp;
      int got;
      exp = (k == step) ? (1 << l) : 0;
      got = elb_fw::train_err_lanes(v, k);
      check(got == exp, $sformatf(
            "TRAIN_STATUS %08h: step %0d failing lanes %03h, expected %03h", v, k, got, exp));
    end
    check(!v[elb_reg_pkg::ELB_REG_TRAIN_STATUS_TIMEOUT_LSB], $sformatf(
          "TRAIN_STATUS %08h after a training fault: TIMEOUT set", v));
    check(!v[elb_reg_pkg::ELB_REG_TRAIN_STATUS_ALERT_LSB], $sformatf(
          "TRAIN_STATUS %08h after a training fault: ALERT set", v));
    check(elb_fw::train_rank(v) == int'(r), $sformatf(
          "TRAIN_STATUS %08h after a training fault of rank %0d: RANK %0d",
          v,
          r,
          elb_fw::train_rank(
              v
          )
          ));
    // Clear the fault and go back to the firmware's interrupt enables.
    env.fw.wr(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_FAULT_STATUS_INIT_LSB);
    env.fw.wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_IRQ_ENABLE_TRAIN_DONE_LSB);
  endtask

  virtual task run();
    int cnt[7];
    int rcnt[7];
    int unsigned l;
    int unsigned r;
    int unsigned step;
    bit low;
    int w0, g0, e0, h0;
    bit ok;
    // This test checks the trained taps whatever the default of +DV_TRAINING.
    env.cfg.train_built = 1;
    env.cfg.lane_dirty  = 1;
    foreach (cnt[i]) cnt[i] = 0;
    foreach (rcnt[i]) rcnt[i] = 0;
    check_seeded();
    // Phase 1
    bring_up();
    check_steps(cnt, "first training");
    check_ranks(rcnt, "first training");
    check_eye_beyond("first training");
    check_mr_restored();
    traffic(64'h0004_0000);
    check_clean("phase 1 traffic");
    // Phase 2: one lane out of range in one step
    l = elb_dv_cfg::lane_hash(env.seed, 1000) % elb_pkg::num_lanes(env.cfg.hw);
    step = elb_dv_cfg::lane_hash(env.seed, 1001) % 3;
    low = elb_dv_cfg::lane_hash(env.seed, 1002) % 2;
    r = elb_dv_cfg::lane_hash(env.seed, 1003) % env.cfg.hw.num_ranks;
    w0 = env.cfg.lane_w[r][l];
    g0 = env.cfg.lane_g[r][l];
    e0 = env.cfg.lane_e[r][l];
    h0 = env.cfg.lane_h[r][l];
    quiesce_for_init();
    break_lane(r, l, step, low);
    fault_phase(r, l, step);
    env.get_train_counts(cnt);
    get_rank_counts(rcnt);
    // Phase 3: the lane restored, a third start trains again
    env.cfg.lane_w[r][l] = w0;
    env.cfg.lane_g[r][l] = g0;
    env.cfg.lane_e[r][l] = e0;
    env.cfg.lane_h[r][l] = h0;
    env.cfg.lane_dirty   = 1;
    env.fw.wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET,
              32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    env.fw.wait_train_done(ok);
    check(ok, "no training-done after the lane was restored");
    if (!ok) return;
    check_steps(cnt, "third training");
    check_ranks(rcnt, "third training");
    check_eye_beyond("third training");
    env.fw.program_sched();
    env.fw.enable_ports(8'((1 << env.cfg.num_ports) - 1));
    traffic(64'h0005_0000);
    check_clean("phase 3 traffic");
  endtask
endclass
