// elb_test_wr_crc_inject: write CRC errors and ALERT_n classification (safety monitor
// specification, "ALERT_n classification"; DFI interface specification, "Write CRC and the 10-UI
// burst"). Write CRC and CA parity on; ALERT_CLS.GLITCH_MIN = 3, CRC_MAX at its reset value; the
// alert window W programmed to cover a write's burst and the latest CRC alert (WL + 5 nCK +
// tCRC_ALERT maximum, the largest slip and the input register), so that the replay of a CRC alert
// re-issues the suspect write. Single writes, each waited for, so that every case has one cause:
// (1) INJ_CRC arms the inversion of one write's CRC in one random lane, three times: each gives
//     one short ALERT_n pulse (the device model's mismatch is announced), ALERT_CNT.CRC + 1,
//     WRITE_CRC on fault_ue within the fault bound after the pulse, LAST_CLASS write CRC with the
//     pulse's width; INJ_CRC_STATUS shows the injections made and none armed; a write after them
//     gives no pulse;
// (2) the PHY inverts one bit of the CRC UI of a write, twice: as (1);
// (3) the PHY inverts bits of a write's data UIs: as (1), and the device stored the corrupted
//     data, so the read-back at the end passes only if the replay re-sent the write;
// (4) a CA parity error on a write: one long pulse, ALERT_CNT.PARITY + 1, CA_PAR_CE, no WRITE_CRC;
// (5) a CRC pulse overlapping a parity pulse (the PHY corrupts the data of a write, the next write
//     is a parity error): the model shows the two pulses low in one nCK, the monitor one parity
//     pulse, CA_PAR_CE; the CRC is not lost: the read-back of the corrupted write passes;
// (6) ALERT_n glitches of 1 and 2 nCK: ALERT_STATUS.GLITCH + 2 and nothing else (no count, no
//     fault, no replay: no MRS); a 3-nCK pulse (GLITCH_MIN) is write CRC.
// Every written granule is read back at the end and checked by the scoreboard.
class elb_test_wr_crc_inject extends elb_test_safety_base;
  localparam int unsigned GLITCH_MIN = 3;
  localparam int unsigned CRC_MAX = 24;
  bit [63:0] base = 64'h0004_0000;
  int unsigned n_wr = 0;  // granules written so far (base + k * granule)
  int crc_dmax;  // latest tCRC_ALERT of the device model, nCK

  function new(elb_tb_env e);
    super.new(e, "wr_crc_inject");
  endfunction

  task alert_regs(output int unsigned crc, output int unsigned par, output int unsigned glitch,
                  output int unsigned last_w, output int unsigned last_cls);
    bit [31:0] v;
    rd_reg(elb_reg_pkg::ELB_REG_ALERT_CNT_OFFSET, v);
    crc = v[15:0];
    par = v[31:16];
    rd_reg(elb_reg_pkg::ELB_REG_ALERT_STATUS_OFFSET, v);
    glitch   = v[15:0];
    last_w   = v[23:16];
    last_cls = v[25:24];
  endtask

  // One single-granule write at the next address; waits for its B and for the write to reach
  // the device (writes drain when no read is queued).
  task one_write(output bit [63:0] a);
    elb_axi_txn t;
    a = base + 64'(n_wr) * 64'(env.cfg.gran_bytes);
    n_wr++;
    t = burst(0, 1, a, env.cfg.gran_bytes, 8'(n_wr & 3));
    env.axi[0].push(t);
    while (t.t_done == 0 && !t.dropped) env.wait_core(1);
  endtask

  // Two granules in one burst (two column commands back to back).
  task two_writes();
    elb_axi_txn t;
    bit [63:0] a;
    a = base + 64'(n_wr) * 64'(env.cfg.gran_bytes);
    n_wr += 2;
    t = burst(0, 1, a, 2 * env.cfg.gran_bytes, 8'(n_wr & 3));
    env.axi[0].push(t);
    while (t.t_done == 0 && !t.dropped) env.wait_core(1);
  endtask

  // After a cause: one ALERT_n fall within max cycles, the sequence done; returns the fall
  // cycle (0: none).
  task wait_alert(int unsigned n_alert, string what, output longint unsigned t_fall);
    bit ok;
    bit [31:0] st;
    t_fall = 0;
    wait_grow(env.alert_fall_q, n_alert, 4000, ok);
    if (!ok) begin
      env.error($sformatf("%s: no ALERT_n", what));
      return;
    end
    t_fall = env.alert_fall_q[n_alert];
    env.wait_core(64);
    wait_replay_done(400, ok, st);
    if (!ok) env.error($sformatf("%s: REPLAY_STATUS.ACTIVE still set", what));
    if (st[1]) env.error($sformatf("%s: issue stopped (REPLAY_STATUS %08h)", what, st));
    env.wait_core(32);
  endtask

  // The last ALERT_n low run the PHY model recorded, and the number of runs.
  task last_run(output int unsigned n, output int unsigned w, output int unsigned why);
    int st[7];
    int unsigned rw[$];
    int unsigned ry[$];
    env.crc_stats(st, rw, ry);
    n   = rw.size();
    w   = (n > 0) ? rw[n-1] : 0;
    why = (n > 0) ? ry[n-1] : 0;
  endtask


  // Counters and queue lengths before a case.
  typedef struct {
    int unsigned crc;
    int unsigned par;
    int unsigned glitch;
    int unsigned runs;
    int unsigned fcnt;
    int unsigned n_alert;
    int unsigned n_ue;
    int unsigned n_ce;
  } snap_t;

  task snap(output snap_t s);
    int unsigned lw, lc, rw, ry;
    alert_regs(s.crc, s.par, s.glitch, lw, lc);
    last_run(s.runs, rw, ry);
    fault_count(elb_pkg::ELB_FLT_WRITE_CRC, s.fcnt);
    s.n_alert = env.alert_fall_q.size();
    s.n_ue = env.fault_ue_rise_q.size();
    s.n_ce = env.fault_ce_rise_q.size();
  endtask

  // Checks one write-CRC case: one new pulse of CRC width classified write CRC, ALERT_CNT.CRC + 1,
  // PARITY unchanged, WRITE_CRC on fault_ue within the bound from the fall.
  task check_crc_case(string what, snap_t s0);
    longint unsigned t_fall;
    int unsigned c1, p1, g1, lw, lc, runs, rw, ry;
    int unsigned bound;
    wait_alert(s0.n_alert, what, t_fall);
    if (t_fall == 0) return;
    // Source at t + 2 after the cycle ALERT_n is high again (the pulse at most 10 nCK), then the
    // fault pipeline; one cycle for the testbench's sampling of the fall.
    bound = cyc(10) + 1 + 2 + FAULT_OUT_LAT + 1;
    expect_fault(elb_pkg::ELB_FLT_WRITE_CRC, s0.fcnt, t_fall, bound, env.fault_ue_rise_q, s0.n_ue,
                 what);
    alert_regs(c1, p1, g1, lw, lc);
    last_run(runs, rw, ry);
    if (runs != s0.runs + 1)
      env.error($sformatf("%s: %0d ALERT_n pulses on the DFI, expected one", what, runs - s0.runs));
    if (c1 != s0.crc + 1 || p1 != s0.par)
      env.error($sformatf(
                "%s: ALERT_CNT CRC %0d -> %0d, PARITY %0d -> %0d: expected CRC + 1",
                what,
                s0.crc,
                c1,
                s0.par,
                p1
                ));
    else if (lc != 2 || lw != rw)
      env.error(
          $sformatf(
          "%s: ALERT_STATUS last class %0d width %0d, the pulse was %0d nCK wide", what, lc, lw, rw
          ));
    else env.sb.n_pass++;
    if (env.alert_fall_q.size() != s0.n_alert + 1)
      env.error($sformatf(
                "%s: %0d ALERT_n falls, expected one", what, env.alert_fall_q.size() - s0.n_alert));
    note($sformatf("%s: one %0d-nCK pulse (cause %b), classified write CRC", what, rw, ry));
  endtask

  // Checks one CA parity case: one long pulse, ALERT_CNT.PARITY + 1, CRC unchanged, CA_PAR_CE.
  // want_overlap: the PHY model must show a CRC and a parity pulse low in one nCK.
  task check_parity_case(string what, snap_t s0, bit want_overlap);
    longint unsigned t_fall;
    int unsigned c1, p1, g1, lw, lc, runs, rw, ry;
    bit [31:0] st;
    wait_alert(s0.n_alert, what, t_fall);
    if (t_fall == 0) return;
    if (env.fault_ce_rise_q.size() <= s0.n_ce)
      env.error($sformatf("%s: fault_ce did not rise", what));
    fault_status(st);
    if (!st[elb_pkg::ELB_FLT_CA_PAR_CE] || st[elb_pkg::ELB_FLT_WRITE_CRC])
      env.error($sformatf("%s: FAULT_STATUS %08h, expected CA_PAR_CE and no WRITE_CRC", what, st));
    else env.sb.n_pass++;
    clear_faults(32'(1) << elb_pkg::ELB_FLT_CA_PAR_CE);
    alert_regs(c1, p1, g1, lw, lc);
    last_run(runs, rw, ry);
    if (runs != s0.runs + 1)
      env.error($sformatf("%s: %0d ALERT_n pulses on the DFI, expected one", what, runs - s0.runs));
    if (want_overlap && !ry[3])
      env.error($sformatf(
                "%s: the PHY model shows no CRC pulse inside the parity pulse (cause %b)", what, ry
                ));
    if (p1 != s0.par + 1 || c1 != s0.crc)
      env.error($sformatf(
                "%s: ALERT_CNT CRC %0d -> %0d, PARITY %0d -> %0d: expected PARITY + 1",
                what,
                s0.crc,
                c1,
                s0.par,
                p1
                ));
    else if (lc != 3 || (lw != rw && rw < 255))
      env.error(
          $sformatf(
          "%s: ALERT_STATUS last class %0d width %0d, the pulse was %0d nCK wide", what, lc, lw, rw
          ));
    else env.sb.n_pass++;
    note($sformatf("%s: one %0d-nCK pulse (cause %b), classified CA parity", what, rw, ry));
  endtask

  virtual task run();
    snap_t s0;
    int unsigned w_crc;
    int unsigned nl;
    int unsigned c1, p1, g1, lw, lc, runs, rw, ry;
    int seen, pend;
    int st7[7];
    int unsigned rq[$];
    int unsigned rq2[$];
    int unsigned fails[$];
    bit [63:0] a;
    bit [31:0] v;
    elb_traffic_raster rg;
    env.cfg.set_wr_crc(1);
    parity_on();
    bring_up();
    nl = elb_pkg::num_lanes(env.cfg.hw);
    crc_dmax = 13000 / env.cfg.tm.tck_ps;
    // W covers a write's burst and its latest CRC alert (safety monitor specification, "ALERT_n
    // classification": the window covers WL + 5 + tCRC_ALERT only if software programs it so),
    // with the largest slip, the PHY's output register and the monitor's input register.
    w_crc = cyc(env.cfg.tm.al + env.cfg.tm.cwl + env.cfg.tm.pl + 5 + crc_dmax + int'(ratio) - 1) +
        3;
    alert_window = max2(12, w_crc);
    wr_reg(REG_ALERT_WINDOW, alert_window);
    wr_reg(elb_reg_pkg::ELB_REG_ALERT_CLS_OFFSET,
           (32'(GLITCH_MIN) << elb_reg_pkg::ELB_REG_ALERT_CLS_GLITCH_MIN_LSB) |
           (32'(CRC_MAX) << elb_reg_pkg::ELB_REG_ALERT_CLS_CRC_MAX_LSB));
    enable_fault_irq(16'((1 << elb_pkg::ELB_FLT_WRITE_CRC) | (1 << elb_pkg::ELB_FLT_CA_PAR_CE)));
    note($sformatf(
         "alert window %0d core cycles, GLITCH_MIN %0d, CRC_MAX %0d nCK",
         alert_window,
         GLITCH_MIN,
         CRC_MAX
         ));
    env.wait_core(200);

    // (1) INJ_CRC: one write's CRC inverted in one lane, three times.
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned lane;
      string what;
      lane = $urandom_range(nl - 1);
      what = $sformatf("(1.%0d) INJ_CRC lane %0d", k, lane);
      snap(s0);
      env.mem_expect("wr_crc", 1);
      wr_reg(elb_reg_pkg::ELB_REG_INJ_CRC_OFFSET,
             (32'(1) << elb_reg_pkg::ELB_REG_INJ_CRC_COUNT_LSB) |
             (32'(1 << lane) << elb_reg_pkg::ELB_REG_INJ_CRC_LANES_LSB) |
             (32'(1) << elb_reg_pkg::ELB_REG_INJ_CRC_ARM_LSB));
      one_write(a);
      check_crc_case(what, s0);
      env.mem_planted("wr_crc", seen, pend);
      if (seen != int'(k + 1) || pend != 0)
        env.error(
            $sformatf(
            "%s: the device model saw %0d announced CRC mismatches (%0d pending)", what, seen, pend
            ));
      else env.sb.n_pass++;
    end
    rd_reg(elb_reg_pkg::ELB_REG_INJ_CRC_STATUS_OFFSET, v);
    if (v[7:0] != 0 || v[15:8] < 3)
      env.error($sformatf("INJ_CRC_STATUS %08h: expected none armed, at least 3 made", v));
    else note($sformatf("INJ_CRC_STATUS %08h: none armed, %0d made", v, v[15:8]));
    env.crc_fails(fails);
    if (fails.size() != 3 * 6)
      env.error($sformatf(
                "the device model recorded %0d failed writes, expected 3", fails.size() / 6));
    // A write with nothing armed: no pulse.
    snap(s0);
    one_write(a);
    env.wait_core(400);
    last_run(runs, rw, ry);
    if (runs != s0.runs) env.error("a write with no injection armed gave an ALERT_n pulse");
    else env.sb.n_pass++;

    // (2) PHY: one bit of the CRC UI, twice.
    for (int unsigned k = 0; k < 2; k++) begin
      snap(s0);
      env.wr_err(0, 1, 1, 2);
      one_write(a);
      check_crc_case($sformatf("(2.%0d) PHY bit error in the CRC UI", k), s0);
    end

    // (3) PHY: bits of the data UIs (one and two bits): the stored data is corrupted until the
    // replay re-sends the write; the read-back at the end checks it.
    for (int unsigned k = 0; k < 2; k++) begin
      snap(s0);
      env.wr_err(0, 1, k + 1, 1);
      one_write(a);
      check_crc_case($sformatf("(3.%0d) PHY %0d-bit error in the data UIs at %h", k, k + 1, a), s0);
    end

    // (4) CA parity error on a write: a long pulse.
    snap(s0);
    env.inject_parity_cmd("WR", 1);
    one_write(a);
    check_parity_case("(4) CA parity error on a WR", s0, 0);

    // (5) A CRC pulse inside a parity pulse: the first of two back-to-back writes gets data bit
    // errors, the second is a parity error.
    snap(s0);
    env.wr_err(0, 1, 1, 1);
    env.inject_parity_cmd("WR", 2);
    two_writes();
    check_parity_case("(5) CRC pulse overlapping a parity pulse", s0, 1);

    // (6) Glitches of 1 and GLITCH_MIN - 1 nCK, then a pulse of GLITCH_MIN nCK.
    snap(s0);
    env.dfi_ev.delete();
    env.dfi_log_on = 1;
    env.alert_glitch(8, 1);
    env.wait_core(40);
    env.alert_glitch(8, GLITCH_MIN - 1);
    env.wait_core(200);
    env.dfi_log_on = 0;
    alert_regs(c1, p1, g1, lw, lc);
    if (g1 != s0.glitch + 2 || c1 != s0.crc || p1 != s0.par || lc != 1)
      env.error($sformatf(
                "(6) glitches: ALERT_STATUS.GLITCH %0d -> %0d, CRC %0d -> %0d, last class %0d",
                s0.glitch,
                g1,
                s0.crc,
                c1,
                lc
                ));
    else env.sb.n_pass++;
    foreach (env.dfi_ev[i])
      if (env.dfi_ev[i].kind == elb_dfi_ev::EV_MRS)
        env.error($sformatf(
                  "(6) glitches: %s (a replay's MR5 write) after a glitch", env.dfi_ev[i].sprint()
                  ));
    fault_status(v);
    if (v[elb_pkg::ELB_FLT_WRITE_CRC] || v[elb_pkg::ELB_FLT_CA_PAR_CE])
      env.error($sformatf("(6) glitches: FAULT_STATUS %08h", v));
    note($sformatf("(6) two glitches counted (ALERT_STATUS.GLITCH %0d), nothing else", g1));
    snap(s0);
    env.alert_glitch(8, GLITCH_MIN);
    check_crc_case($sformatf("(6) a %0d-nCK pulse (GLITCH_MIN)", GLITCH_MIN), s0);

    // Read back every granule written (the corrupted ones of (3) and (5) included).
    env.crc_stats(st7, rq, rq2);
    note($sformatf(
         "device model: %0d bursts checked, %0d mismatches (%0d not PHY-caused), %0d %s",
         st7[0],
         st7[1],
         st7[2],
         st7[3],
         "PHY-corrupted"
         ));
    rg = new(env.cfg, 0, "read_back", 0, base, n_wr * env.cfg.gran_bytes, 1,
             n_wr * env.cfg.gran_bytes);
    rg.burst_bytes = env.cfg.gran_bytes;
    rg.limit = int'(n_wr);
    env.feed(0, rg, 4);
    finish();
  endtask
endclass
