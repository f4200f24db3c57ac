// tb_mem_selftest_func.svh: functional cases of tb_mem_selftest_run (included in the module):
// stored data and byte masks, PHY latencies, MPR, write leveling, the read eye and gate model,
// and CA parity with ALERT_n. Each compares what the PHY model returns with values computed here
// from the DDR4 standard and the PHY settings.

// Positions are 64-bit and timing values 32-bit: the sign-extending sums below are intended.
// verilator lint_off WIDTHEXPAND

// ------------------------------------------------------------------------------------------
// Functional cases: stored data, PHY latencies, MPR, write leveling, eye, CA parity
// ------------------------------------------------------------------------------------------
// Full write, masked write, read of the merge (data and check bits, every lane), a second
// column, the other rank, a stored bit flipped, and an unwritten burst read twice alike.
task automatic fc_data();
  longint b;
  longint p;
  int i0;
  word_t da[4];
  word_t db[4];
  word_t dm[4];
  word_t dc[4];
  word_t dr[4];
  wmask_t m0[4];
  wmask_t mb[4];
  powerup(base_tm(), b);
  i0 = s.got_w.size();
  foreach (da[i]) begin
    da[i] = s.pattern(1, i);
    db[i] = s.pattern(2, i);
    dc[i] = s.pattern(3, i);
    dr[i] = s.pattern(4, i);
    m0[i] = '0;
    mb[i] = '0;
    mb[i][1] = 1'b1;
    mb[i][NL+1] = 1'b1;
  end
  mb[2][2*NL-1] = 1'b1;  // beat 5, last lane (check bits)
  foreach (dm[i]) dm[i] = s.merge(da[i], db[i], mb[i]);
  s.c_act(b, 0, 0, 1, 18'h1234);
  if (NR > 1) s.c_act(b + 1, 1, 0, 1, 18'h1234);
  p = b + s.cur.rcd + 1;
  s.c_wr_data(p, 0, 0, 1, 'h40, 1'b0, da, m0);
  p += s.cur.ccd_l;
  s.c_wr_data(p, 0, 0, 1, 'h40, 1'b0, db, mb);
  p += s.cur.ccd_l;
  s.c_wr_data(p, 0, 0, 1, 'h48, 1'b0, dc, m0);
  if (NR > 1) begin
    p += 4 + s.cur.rtrs;
    s.c_wr_data(p, 1, 0, 1, 'h40, 1'b0, dr, m0);
  end
  p += s.cur.cwl + 4 + s.cur.wtr_l + 4;
  s.c_rd(p, 0, 0, 1, 'h40, 1'b0);
  s.expect_rd(p, dm);
  p += s.cur.ccd_l;
  s.c_rd(p, 0, 0, 1, 'h48, 1'b0);
  s.expect_rd(p, dc);
  if (NR > 1) begin
    p += 4 + s.cur.rtrs;
    s.c_rd(p, 1, 0, 1, 'h40, 1'b0);
    s.expect_rd(p, dr);
  end
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "write, masked write, read back");
  // Stored bit flipped (beat 2 bit 3; beat 2 is the low half of word 1) and read again.
  u_mem.flip_bit(0, 0, 1, 'h1234, 'h40, 2, 3);
  dm[1][3] = ~dm[1][3];
  i0 = s.got_w.size();
  p = s.fut() + 8;
  s.c_rd(p, 0, 0, 1, 'h40, 1'b0);
  s.expect_rd(p, dm);
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "read after a stored bit flip");
  // An unwritten burst returns the same arbitrary data twice.
  i0 = s.got_w.size();
  p  = s.fut() + 8;
  s.c_rd(p, 0, 0, 1, 'h80, 1'b0);
  s.c_rd(p + s.cur.ccd_l, 0, 0, 1, 'h80, 1'b0);
  wait_pos(s.last_pos + 8 * R);
  if (s.got_w.size() - i0 != 8) begin
    s.check(1'b0, "unwritten burst: 8 words expected");
  end else begin
    bit same;
    same = 1'b1;
    for (int w = 0; w < 4; w++) same &= (s.got_w[i0+w] === s.got_w[i0+4+w]);
    s.check(same, "unwritten burst reads alike twice");
  end
endtask

// PHY read latency, read phase, tphy_wrdata and RL - trddata_en as programmed: a write and a
// read per setting, returned at rddata_en + rdlat cycles + phase.
task automatic fc_phy_latency();
  longint b;
  longint p;
  int i0;
  word_t d[4];
  wmask_t m[4];
  int lat[5] = '{1, 2, 3, 5, 2};
  int ph[5] = '{0, 1, 3, 2, 0};
  int wg[5] = '{2, 2, 3, 1, 4};
  int rg[5] = '{2, 3, 2, 4, 1};
  for (int k = 0; k < 5; k++) begin
    s.rdlat = lat[k];
    s.rdphase = ph[k];
    s.wrdata_gap = wg[k];
    s.rden_gap = rg[k];
    powerup(base_tm(), b);
    i0 = s.got_w.size();
    foreach (d[i]) begin
      d[i] = s.pattern(10 + k, i);
      m[i] = '0;
    end
    s.c_act(b, 0, 0, 0, 18'h0100);
    p = b + s.cur.rcd;
    s.c_wr_data(p, 0, 0, 0, 'h10, 1'b0, d, m);
    p += s.cur.cwl + 4 + s.cur.wtr_l;
    s.c_rd(p, 0, 0, 0, 'h10, 1'b0);
    s.expect_rd(p, d);
    wait_pos(s.last_pos + 8 * R);
    s.check_returns(i0, $sformatf(
                    "PHY rdlat %0d cycles, phase %0d, tphy_wrdata %0d, RL - trddata_en %0d",
                    s.rdlat,
                    s.rdphase,
                    s.wrdata_gap,
                    s.rden_gap
                    ));
  end
  s.rdlat = 2;
  s.rdphase = 0;
  s.wrdata_gap = 2;
  s.rden_gap = 2;
  set_case_timing(base_tm());
endtask

// MPR page 0: serial reads of MPR0..MPR3 (UI i = bit 7 - i on every DQ), a parallel read
// (the pattern byte on every UI), an MPR write of MPR1 and its read back.
task automatic fc_mpr();
  longint b;
  longint p;
  int i0;
  word_t d[4];
  logic [7:0] pat[4] = '{8'b0101_0101, 8'b0011_0011, 8'b0000_1111, 8'b0000_0000};
  logic [17:0] m3;
  logic [17:0] a;
  powerup(base_tm(), b);
  i0 = s.got_w.size();
  m3 = s.mr_value(3, s.cur);
  m3[2] = 1'b1;
  s.c_mrs(b, s.rk_mask(0), 3, m3);
  p = b + s.cur.mod;
  for (int k = 0; k < 4; k++) begin
    s.c_rd(p, 0, 0, k, 'h00, 1'b0);
    s.mpr_words(pat[k], 1'b0, d);
    s.expect_rd(p, d);
    p += s.cur.ccd_l;
  end
  // Parallel format (MR3 A12:A11 = 01).
  p += s.rl + 8;
  m3[12:11] = 2'b01;
  s.c_mrs(p, s.rk_mask(0), 3, m3);
  p += s.cur.mod;
  s.c_rd(p, 0, 0, 2, 'h00, 1'b0);
  s.mpr_words(pat[2], 1'b1, d);
  s.expect_rd(p, d);
  // MPR write of MPR1 (A7:A0 carry the pattern), read back in serial format.
  p += s.rl + 8;
  m3[12:11] = 2'b00;
  s.c_mrs(p, s.rk_mask(0), 3, m3);
  p += s.cur.mod;
  a = '0;
  a[7:0] = 8'b1100_1010;
  // The controller never writes MPR: the model flags the write and still executes it.
  u_mem.expect_violation("mpr_mode", 1);
  s.put(p, s.rk_mask(0), 1'b1, 1'b1, 1'b0, 1'b0, 0, 1, a);
  p += s.cur.mod;
  s.c_rd(p, 0, 0, 1, 'h00, 1'b0);
  s.mpr_words(8'b1100_1010, 1'b0, d);
  s.expect_rd(p, d);
  s.c_mrs(p + s.rl + 16, s.rk_mask(0), 3, s.mr_value(3, s.cur));
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "MPR page 0 serial, parallel, write and read back");
endtask

// Write leveling: MR1 A7 on; lane l has true write delay W = 20 + 2 l. A strobe samples the
// lane's write tap (used 4 cycles after it is driven) against W: tap 10 answers 0 on every
// lane, tap 40 answers 1; the response carries the complement of the sample until 16 cycles
// after the strobe.
task automatic fc_write_leveling();
  longint b;
  logic [17:0] m1;
  logic [NL-1:0] r1;
  logic [NL-1:0] r2;
  logic [NL-1:0] early;
  powerup(base_tm(), b);
  for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++) u_mem.set_lane_delay(r, l, 20 + 2 * l, 0, 64, 63);
  m1 = s.mr_value(1, s.cur);
  m1[7] = 1'b1;
  s.c_mrs(b, s.all_ranks(), 1, m1);
  wait_pos(b + s.cur.mod + 48);
  for (int unsigned l = 0; l < NL; l++) phy_wrlvl_delay[l] <= TAPW'(10);
  dfi_wrlvl_en <= '1;
  repeat (5) @(posedge clk);
  dfi_wrlvl_strobe <= '1;
  @(posedge clk);
  dfi_wrlvl_strobe <= '0;
  repeat (17) @(posedge clk);
  r1 = dfi_wrlvl_resp;
  for (int unsigned l = 0; l < NL; l++) phy_wrlvl_delay[l] <= TAPW'(40);
  repeat (5) @(posedge clk);
  dfi_wrlvl_strobe <= '1;
  @(posedge clk);
  dfi_wrlvl_strobe <= '0;
  repeat (8) @(posedge clk);
  early = dfi_wrlvl_resp;
  repeat (9) @(posedge clk);
  r2 = dfi_wrlvl_resp;
  dfi_wrlvl_en <= '0;
  phy_wrlvl_delay <= '0;
  s.check(r1 === '0 && r2 === '1 && early === '0, $sformatf(
          "write leveling responses %b, %b (8 cycles after the strobe %b), expected 0, 1, 0",
          r1,
          r2,
          early
          ));
  s.c_mrs(s.fut(), s.all_ranks(), 1, s.mr_value(1, s.cur));
  wait_pos(s.last_pos + s.cur.mod);
  for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++) u_mem.set_lane_delay(r, l, 0, 0, 0, 127);
endtask

// Lane delays outside training (tap check on): lane l has W = 0, G = 24, E = 64, H = 24. With
// every tap inside its window the data is intact; a lane whose eye tap is too far from E or
// whose gate tap is below G returns every byte XOR A5h, the other lanes stay intact; a
// write through a lane whose write tap is two taps off W is stored complemented on that lane.
// In gate and eye training mode an MPR read returns the pattern, or zeros (gate below G) and
// the complement (eye outside) on the lanes off.
task automatic fc_eye();
  longint b;
  longint p;
  int i0;
  word_t d[4];
  word_t x[4];
  wmask_t m[4];
  int bad_eye;
  int bad_gate;
  int bad_other;
  logic [17:0] m3;
  powerup(base_tm(), b);
  for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++) u_mem.set_lane_delay(r, l, 0, 24, 64, 24);
  u_mem.set_tap_check(1'b1);
  for (int unsigned l = 0; l < NL; l++) begin
    phy_rdeye_delay[l]  <= TAPW'(64);
    phy_rdgate_delay[l] <= TAPW'(64);
  end
  foreach (d[i]) begin
    d[i] = s.pattern(20, i);
    m[i] = '0;
  end
  s.c_act(b, 0, 0, 0, 18'h0200);
  p = b + s.cur.rcd;
  s.c_wr_data(p, 0, 0, 0, 'h20, 1'b0, d, m);
  p += s.cur.cwl + 4 + s.cur.wtr_l;
  i0 = s.got_w.size();
  s.c_rd(p, 0, 0, 0, 'h20, 1'b0);
  s.expect_rd(p, d);
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "lane delays: every tap inside its window");
  // Lane 1 eye tap 20 (|20 - 64| > 24), lane 0 gate tap 10 (below 24).
  phy_rdeye_delay[1]  <= TAPW'(20);
  phy_rdgate_delay[0] <= TAPW'(10);
  i0 = s.got_w.size();
  p  = s.fut() + 4 * R;
  s.c_rd(p, 0, 0, 0, 'h20, 1'b0);
  wait_pos(s.last_pos + 8 * R);
  bad_eye   = 0;
  bad_gate  = 0;
  bad_other = 0;
  for (int w = 0; w < 4; w++) begin
    for (int unsigned hb = 0; hb < 2; hb++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        bit diff;
        diff = s.got_w[i0+w][hb*BEAT_W+l*8+:8] !== (d[w][hb*BEAT_W+l*8+:8] ^ 8'hA5);
        if (l == 1) bad_eye += int'(!diff);
        else if (l == 0) bad_gate += int'(!diff);
        else bad_other += int'(s.got_w[i0+w][hb*BEAT_W+l*8+:8] !== d[w][hb*BEAT_W+l*8+:8]);
      end
    end
  end
  s.check(bad_eye == 8 && bad_gate == 8 && bad_other == 0, $sformatf(
          "lane delays: lane 1 (eye off) %0d of 8 bytes XOR A5h, %s %0d, %s %0d",
          bad_eye,
          "lane 0 (gate off)",
          bad_gate,
          "other lanes' bytes changed",
          bad_other
          ));
  // Write with lane 2's write tap at W + 2: stored complemented on lane 2 only.
  phy_rdeye_delay[1]  <= TAPW'(64);
  phy_rdgate_delay[0] <= TAPW'(64);
  phy_wrlvl_delay[2]  <= TAPW'(2);
  foreach (x[i]) begin
    x[i] = d[i];
    for (int unsigned hb = 0; hb < 2; hb++) x[i][hb*BEAT_W+2*8+:8] = ~d[i][hb*BEAT_W+2*8+:8];
  end
  repeat (8) @(posedge clk);
  p = s.fut() + 4 * R;
  s.c_wr_data(p, 0, 0, 0, 'h28, 1'b0, d, m);
  wait_pos(p + s.cur.cwl + 8 + 4 * R);
  phy_wrlvl_delay[2] <= TAPW'(0);
  repeat (8) @(posedge clk);
  p  = s.fut() + 4 * R;
  i0 = s.got_w.size();
  s.c_rd(p, 0, 0, 0, 'h28, 1'b0);
  s.expect_rd(p, x);
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "lane delays: a write through a write tap two off W");
  // MPR reads in gate and in eye training mode, lane 0 gate tap 10, lane 1 eye tap 20.
  s.c_pre(s.fut(), 0, 0, 0);
  m3 = s.mr_value(3, s.cur);
  m3[2] = 1'b1;
  p = s.fut() + s.cur.rp;
  s.c_mrs(p, s.rk_mask(0), 3, m3);
  p += s.cur.mod;
  wait_pos(p - 8 * R);
  phy_rdgate_delay[0] <= TAPW'(10);
  phy_rdeye_delay[1]  <= TAPW'(20);
  dfi_rdlvl_gate_en   <= '1;
  repeat (8) @(posedge clk);
  s.mpr_words(8'b0101_0101, 1'b0, d);
  foreach (x[i]) begin
    x[i] = d[i];
    for (int unsigned hb = 0; hb < 2; hb++) x[i][hb*BEAT_W+:8] = 8'h00;
  end
  i0 = s.got_w.size();
  p  = s.fut() + 4 * R;
  s.c_rd(p, 0, 0, 0, 'h00, 1'b0);
  s.expect_rd(p, x);
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "gate training mode: lane 0 below G returns zeros");
  dfi_rdlvl_gate_en <= '0;
  dfi_rdlvl_en <= '1;
  repeat (8) @(posedge clk);
  foreach (x[i]) begin
    x[i] = d[i];
    for (int unsigned hb = 0; hb < 2; hb++) x[i][hb*BEAT_W+8+:8] = ~d[i][hb*BEAT_W+8+:8];
  end
  i0 = s.got_w.size();
  p  = s.fut() + 4 * R;
  s.c_rd(p, 0, 0, 0, 'h00, 1'b0);
  s.expect_rd(p, x);
  wait_pos(s.last_pos + 8 * R);
  s.check_returns(i0, "eye training mode: lane 1 outside the eye returns the complement");
  dfi_rdlvl_en <= '0;
  s.c_mrs(s.fut() + s.rl + 8, s.rk_mask(0), 3, s.mr_value(3, s.cur));
  wait_pos(s.last_pos + s.cur.mod);
  u_mem.set_tap_check(1'b0);
  for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++) u_mem.set_lane_delay(r, l, 0, 0, 0, 127);
  phy_rdeye_delay  <= '0;
  phy_rdgate_delay <= '0;
endtask

// MR values against the programmed registers (rule mr_program): MR2 as programmed, MR1 with
// A7 set and A12 clear, MR3 with A2 set and page 0 serial pass; MR2 with another value, MR1
// with A7 and A12 set, and MR3 with A2 set and page 1 are flagged.
task automatic fc_mr_program();
  longint b;
  longint p;
  logic [17:0] v;
  powerup(base_tm(), b);
  for (int n = 0; n < 7; n++) u_mem.set_mr_prog(0, n, s.mr_value(n, s.cur));
  p = b;
  s.c_mrs(p, s.rk_mask(0), 2, s.mr_value(2, s.cur));
  p += s.cur.mod;
  v = s.mr_value(1, s.cur);
  v[7] = 1'b1;
  v[12] = 1'b0;
  s.c_mrs(p, s.rk_mask(0), 1, v);
  p += s.cur.mod;
  s.c_mrs(p, s.rk_mask(0), 1, s.mr_value(1, s.cur));
  p += s.cur.mod;
  v = s.mr_value(3, s.cur);
  v[2] = 1'b1;
  v[12:11] = 2'b00;
  v[1:0] = 2'b00;
  s.c_mrs(p, s.rk_mask(0), 3, v);
  p += s.cur.mod;
  s.c_mrs(p, s.rk_mask(0), 3, s.mr_value(3, s.cur));
  wait_pos(p + s.cur.mod);
  s.check(u_mem.rule_count("mr_program") == 0, $sformatf(
          "mr_program: %0d violations for programmed and training values",
          u_mem.rule_count(
              "mr_program"
          )
          ));
  u_mem.expect_violation("mr_program", 3);
  p = s.fut();
  v = s.mr_value(2, s.cur);
  v[0] = ~v[0];
  s.c_mrs(p, s.rk_mask(0), 2, v);
  p += s.cur.mod;
  v = s.mr_value(1, s.cur);
  v[7] = 1'b1;
  v[12] = 1'b1;
  s.c_mrs(p, s.rk_mask(0), 1, v);
  p += s.cur.mod;
  s.c_mrs(p, s.rk_mask(0), 1, s.mr_value(1, s.cur));
  p += s.cur.mod;
  v = s.mr_value(3, s.cur);
  v[2] = 1'b1;
  v[1:0] = 2'b01;
  s.c_mrs(p, s.rk_mask(0), 3, v);
  p += s.cur.mod;
  s.c_mrs(p, s.rk_mask(0), 3, s.mr_value(3, s.cur));
  s.c_mrs(p + s.cur.mrd, s.rk_mask(0), 2, s.mr_value(2, s.cur));
  wait_pos(p + s.cur.mrd + s.cur.mod);
  s.check(u_mem.planted_count("mr_program") == 3 && u_mem.planted_pending("mr_program") == 0,
          $sformatf(
          "mr_program: %0d of 3 wrong MR values flagged", u_mem.planted_count("mr_program")));
  u_mem.clear_mr_prog();
endtask

// CA parity with the PL of the speed bin and a PHY command delay cd: an error injected on the
// second ACT; that ACT and the one in the alert window are ignored; ALERT_n is low from the
// errant command + cd + PL + tPAR_ALERT_ON for tPAR_ALERT_PW; all banks are precharged after
// it; with the error status set (non-persistent mode) a further injection has no effect, after
// MR5 clears it one has again; in persistent mode (MR5 A9) two errors in a row both alert.
task automatic fc_ca_parity(int cd, bit persist);
  longint b;
  longint p;
  longint e;
  longint first;
  longint post;
  tm_t t;
  int n;
  int n_act0;
  int lost0;
  int extra;
  int pw;
  logic [17:0] m5;
  string tag;
  tag = $sformatf("CA parity (command delay %0d, %0s)", cd, persist ? "persistent" : "normal");
  t = base_tm();
  t.pl = elb_ddr4_pkg::elb_ddr4_pl_of_speed(t.tck_ps);
  u_mem.set_phy_cmd_delay(cd);
  powerup(t, b);
  extra = (6000 + s.cur.tck_ps - 1) / s.cur.tck_ps;
  pw = int'(elb_ddr4_pkg::elb_ddr4_alert_pw(s.cur.tck_ps));
  m5 = s.mr_value(5, s.cur);
  m5[9] = persist;
  s.c_mrs(b, s.rk_mask(0), 5, m5);
  p = b + s.cur.mod;
  wait_pos(p - 4 * R);
  n_act0 = u_mem.n_act;
  u_mem.inject_ca_parity_cmd("ACT", 2);
  s.c_act(p, 0, 0, 0, 18'h0301);
  e = p + s.cur.rrd_l + 4;
  s.c_act(e, 0, 1 % NBG, 1, 18'h0302);  // errant: ignored
  s.c_act(e + s.cur.rrd_l + 4, 0, 0, 3, 18'h0303);  // in the alert window: ignored
  p = e + cd + s.cur.pl + extra + pw + 8;
  // Bank (0, 0) was open; the device precharged it, so it may be activated again at once.
  s.c_act(p, 0, 0, 0, 18'h0304);
  post = p;
  wait_pos(p + 8 * R);
  s.alert_since(e, n, first);
  s.check(first == e + cd + s.cur.pl + extra && n == pw, $sformatf(
          "%s: ALERT_n low from %0d for %0d nCK, expected %0d (%0d + %0d + PL %0d + %0d) for %0d",
          tag,
          first,
          n,
          e + cd + s.cur.pl + extra,
          e,
          cd,
          s.cur.pl,
          extra,
          pw
          ));
  s.check(u_mem.n_act - n_act0 == 2, $sformatf(
          "%s: %0d ACTs executed, expected 2 (errant one and one in the window ignored)",
          tag,
          u_mem.n_act - n_act0
          ));
  // A second error: no effect while the status bit is set (normal mode), an alert in
  // persistent mode.
  lost0 = u_mem.n_inject_lost;
  p = s.fut();
  if (p < post + s.cur.ras) p = post + s.cur.ras;
  s.c_pre(p, 0, 0, 0);
  p += s.cur.rp + 8;
  wait_pos(p - 4 * R);
  u_mem.inject_ca_parity_cmd("ACT", 1);
  s.c_act(p, 0, 0, 0, 18'h0305);
  post = p;
  wait_pos(p + cd + s.cur.pl + extra + pw + 16);
  s.alert_since(p, n, first);
  if (persist) begin
    s.check(n == pw && u_mem.n_inject_lost == lost0, $sformatf(
            "%s: second error alerts in persistent mode (%0d nCK low)", tag, n));
  end else begin
    s.check(n == 0 && u_mem.n_inject_lost == lost0 + 1, $sformatf(
            "%s: second error without effect while the status bit is set (%0d nCK low)", tag, n));
    // MR5 A4 = 0 clears the status: checking resumes.
    p = s.fut();
    if (p < post + s.cur.ras) p = post + s.cur.ras;
    s.c_pre(p, 0, 0, 0);
    p += s.cur.rp + 8;
    s.c_mrs(p, s.rk_mask(0), 5, m5);
    p += s.cur.mod;
    wait_pos(p - 4 * R);
    u_mem.inject_ca_parity_cmd("ACT", 1);
    s.c_act(p, 0, 0, 0, 18'h0306);
    wait_pos(p + cd + s.cur.pl + extra + pw + 16);
    s.alert_since(p, n, first);
    s.check(n == pw && first == p + cd + s.cur.pl + extra, $sformatf(
            "%s: error after MR5 cleared the status alerts again (%0d nCK low)", tag, n));
  end
  u_mem.set_phy_cmd_delay(0);
endtask

// Parity off (PL = 0): an injected error has no effect.
task automatic fc_parity_off();
  longint b;
  longint p;
  int n;
  longint first;
  int lost0;
  int n_act0;
  powerup(base_tm(), b);
  lost0  = u_mem.n_inject_lost;
  n_act0 = u_mem.n_act;
  u_mem.inject_ca_parity_cmd("ACT", 1);
  p = b;
  s.c_act(p, 0, 0, 0, 18'h0307);
  wait_pos(p + 200);
  s.alert_since(p, n, first);
  s.check(n == 0 && u_mem.n_inject_lost == lost0 + 1 && u_mem.n_act - n_act0 == 1,
          "CA parity off: injected error without effect, ACT executed");
endtask
// verilator lint_on WIDTHEXPAND
