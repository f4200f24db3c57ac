// elb_ddr4_rank: one DDR4 rank (all devices of a chip select seen as one wide device): power-up
// sequence (RESET_n, CKE), power states (power-down, self-refresh), mode registers and their
// decode, bank states, sparse storage of data and check bits per beat, MPR page 0, write
// leveling mode, the CA parity error state (alert window) and the write CRC check (MR2 A12: every
// executed write burst's CRC checked per byte lane, its data stored as received, a mismatch
// answered by a short ALERT_n pulse and the CRC error status MR5 A3). step() takes one DRAM clock of
// this rank: the CKE levels and the decoded command; it runs the legality checks here and the
// timing checks in elb_ddr4_timing, updates the state, and returns the column access of a RD or
// WR (also of one it did not execute, so that the DFI data path stays in step), or null.
class elb_ddr4_rank;
  typedef enum int {
    PS_OFF,       // no RESET_n pulse seen yet
    PS_RESET,     // RESET_n low
    PS_WAIT_CKE,  // RESET_n high, CKE still low
    PS_IDLE,      // CKE high: active or precharged standby
    PS_PD,        // power-down (CKE low)
    PS_SR         // self-refresh (CKE low)
  } pstate_e;

  int unsigned id;
  int unsigned nbg;
  int unsigned nba;
  int unsigned beat_w;
  int unsigned nl;
  int unsigned row_w;
  elb_ddr4_report rep;
  elb_ddr4_timing tc;
  elb_ddr4_bus bus;
  elb_ddr4_hammer hammer;  // ACT counts per row per window (rule row_hammer)
  elb_tb_timing_pkg::elb_tb_timing_t tm;
  string cmd_str;
  bit last_exec;  // step() executed its command

  // Power-up
  pstate_e ps;
  longint t_reset_fall;
  longint t_reset_rise;
  int min_reset_low;  // nCK (scaled for simulation; the standard's tPW_RESET / tINIT1 is longer)
  int min_cke_wait;  // nCK, RESET_n high to CKE high (tINIT3 scaled likewise)

  // Mode registers: raw values and decoded fields
  logic [17:0] mr[ELB_DDR4_NUM_MR];
  bit mr_set[ELB_DDR4_NUM_MR];
  bit init_mr_flagged;
  int cl;
  int cwl;
  int pl;
  int nwr;
  int nrtp;
  int al_code;
  int bl_mode;  // MR0 A1:A0: 0 BL8, 1 on the fly, 2 BC4
  bit bt;
  bit dll_en;
  bit wl_mode;
  longint t_mr1;  // nCK of the last MRS to MR1 (write-leveling entry: tWLMRD from it)
  bit mpr_on;
  int mpr_page;
  int mpr_fmt;
  bit dm_en;
  bit par_persist;
  bit par_status;
  int ccd_l_mr;
  bit crc_en;  // MR2 A12: write CRC
  bit crc_status;  // MR5 A3: CRC error status, set by a mismatch, cleared by an MRS with A3 = 0

  // Banks and storage
  bit open[ELB_DDR4_MAX_BANKS];
  int unsigned row[ELB_DDR4_MAX_BANKS];
  elb_ddr4_beat_t mem[longint];
  logic [7:0] mpr_reg[4];

  // CA parity error: commands ignored from the errant one until ALERT_n rises
  bit alert_busy;
  longint alert_start;
  longint alert_end;
  longint alert_lo;  // ALERT_n low from here (PL + alert_extra after the errant command)
  int alert_extra;  // nCK beyond PL to ALERT_n low (tPAR_ALERT_ON = PL + 6 ns at most)
  int alert_pw;  // nCK of ALERT_n low (tPAR_ALERT_PW)

  // Write CRC errors: ALERT_n low intervals (device times, exclusive end), and every failed burst
  longint crc_lo[$];
  longint crc_hi[$];
  elb_ddr4_crc_fail_t crc_fail[$];

  // Statistics
  int unsigned n_crc_checked;  // executed write bursts with CRC on
  int unsigned n_crc_err;  // ... whose CRC did not match
  int unsigned n_exec[int'(ELB_DDR4_RFU)+1];
  int unsigned n_sre;
  int unsigned n_pde;
  int unsigned n_ignored;
  int unsigned n_par_err;

  function new(int unsigned rank_id, int unsigned num_bg, int unsigned num_ba,
               int unsigned beat_bits, int unsigned row_bits, elb_ddr4_report r, elb_ddr4_bus b);
    id = rank_id;
    nbg = num_bg;
    nba = num_ba;
    beat_w = beat_bits;
    nl = beat_bits / 8;
    row_w = row_bits;
    rep = r;
    bus = b;
    tc = new(r, this, num_bg, num_ba);
    hammer = new(r, rank_id, num_bg * num_ba, row_bits);
    min_reset_low = 64;
    min_cke_wait = 64;
    ps = PS_OFF;
    t_reset_fall = ELB_DDR4_NEVER;
    t_reset_rise = ELB_DDR4_NEVER;
    cmd_str = "";
    last_exec = 1'b0;
    foreach (n_exec[i]) n_exec[i] = 0;
    n_sre = 0;
    n_pde = 0;
    n_ignored = 0;
    n_par_err = 0;
    n_crc_checked = 0;
    n_crc_err = 0;
    alert_busy = 1'b0;
    alert_start = ELB_DDR4_NEVER;
    alert_end = ELB_DDR4_NEVER;
    alert_lo = ELB_DDR4_NEVER;
    alert_extra = 10;
    alert_pw = 96;
    reset_state();
  endfunction

  function void set_timing(elb_tb_timing_pkg::elb_tb_timing_t t);
    tm = t;
    tc.tm = t;
    bus.rtrs = t.rtrs;
    if (!mr_set[0]) begin
      cl   = t.cl;
      nwr  = t.wr;
      nrtp = t.rtp;
    end
    if (!mr_set[2]) cwl = t.cwl;
    if (!mr_set[5]) pl = t.pl;
    if (!mr_set[1]) al_code = (t.al == 0) ? 0 : ((t.al == t.cl - 1) ? 1 : 2);
  endfunction

  // Device state after RESET_n: banks closed, MRs unprogrammed (latencies of the timing set
  // until programmed), storage lost, MPR page 0 at its default pattern.
  function void reset_state();
    foreach (mr[i]) begin
      mr[i] = '0;
      mr_set[i] = 1'b0;
    end
    init_mr_flagged = 1'b0;
    cl = tm.cl;
    cwl = tm.cwl;
    pl = tm.pl;
    nwr = tm.wr;
    nrtp = tm.rtp;
    al_code = (tm.al == 0) ? 0 : ((tm.al == tm.cl - 1) ? 1 : 2);
    bl_mode = 0;
    bt = 1'b0;
    dll_en = 1'b1;
    wl_mode = 1'b0;
    t_mr1 = ELB_DDR4_NEVER;
    mpr_on = 1'b0;
    mpr_page = 0;
    mpr_fmt = 0;
    dm_en = 1'b1;
    par_persist = 1'b0;
    par_status = 1'b0;
    ccd_l_mr = tm.ccd_l;
    crc_en = 1'b0;
    crc_status = 1'b0;
    crc_lo.delete();
    crc_hi.delete();
    foreach (open[i]) begin
      open[i] = 1'b0;
      row[i]  = 0;
    end
    mem.delete();
    mpr_reg[0]  = 8'b0101_0101;
    mpr_reg[1]  = 8'b0011_0011;
    mpr_reg[2]  = 8'b0000_1111;
    mpr_reg[3]  = 8'b0000_0000;
    alert_busy  = 1'b0;
    alert_start = ELB_DDR4_NEVER;
    alert_end   = ELB_DDR4_NEVER;
    alert_lo    = ELB_DDR4_NEVER;
    tc.clear();
    if (hammer != null) begin
      foreach (hammer.act_open[i]) begin
        hammer.act_open[i] = 1'b0;
        hammer.ann_vic[i] = 1'b0;
        hammer.closed_pend[i] = 1'b0;
      end
      hammer.new_window();
    end
  endfunction

  function int al();
    if (al_code == 1) return cl - 1;
    if (al_code == 2) return cl - 2;
    return 0;
  endfunction

  function int rl();
    return al() + cl + pl;
  endfunction

  function int wl();
    return al() + cwl + pl;
  endfunction

  function int unsigned bank(int unsigned bg, int unsigned ba);
    return bg * nba + ba;
  endfunction

  function bit any_open();
    for (int unsigned i = 0; i < nbg * nba; i++) if (open[i]) return 1'b1;
    return 1'b0;
  endfunction

  // CA parity is on once MR5 programs a parity latency.
  function bit parity_enabled();
    return mr_set[5] && (pl != 0);
  endfunction

  function bit parity_checking();
    return parity_enabled() && (!par_status || par_persist);
  endfunction

  function bit in_alert(longint t);
    return alert_busy && t >= alert_start && t < alert_end;
  endfunction

  // ---- RESET_n ----
  function void pin_reset(longint t, bit reset_n, bit cke);
    if (!reset_n && ps != PS_RESET) begin
      ps = PS_RESET;
      t_reset_fall = t;
      reset_state();
    end else if (reset_n && ps == PS_RESET) begin
      if (t - t_reset_fall < longint'(min_reset_low)) begin
        rep.flag("reset_low", $sformatf(
                 "rank %0d: RESET_n low for %0d nCK, minimum %0d (nCK %0d)",
                 id,
                 t - t_reset_fall,
                 min_reset_low,
                 t
                 ));
      end
      t_reset_rise = t;
      if (cke) begin
        rep.flag("reset_cke", $sformatf("rank %0d: CKE high when RESET_n rises (nCK %0d)", id, t));
        ps = PS_IDLE;
        tc.cke_rise(t, 1'b0, 1'b0, 1'b1);
      end else begin
        ps = PS_WAIT_CKE;
      end
    end
  endfunction

  // ---- Mode registers ----
  static function int cl_of(int code);
    int tbl[24] = '{
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        18,
        20,
        22,
        24,
        23,
        17,
        19,
        21,
        25,
        26,
        27,
        28,
        29,
        30,
        31,
        32
    };
    if (code < 0 || code > 23) return -1;
    return tbl[code];
  endfunction

  static function int wr_of(int code);
    int tbl[10] = '{10, 12, 14, 16, 18, 20, 24, 22, 26, 28};
    if (code < 0 || code > 9) return -1;
    return tbl[code];
  endfunction

  static function int cwl_of(int code);
    int tbl[8] = '{9, 10, 11, 12, 14, 16, 18, 20};
    return tbl[code&7];
  endfunction

  static function int pl_of(int code);
    int tbl[8] = '{0, 4, 5, 6, 8, -1, -1, -1};
    return tbl[code&7];
  endfunction

  function void mr_bad(int n, string msg);
    rep.flag("mr_value", $sformatf("rank %0d: MR%0d = %05h: %s", id, n, mr[n], msg));
  endfunction

  function void write_mr(int n, logic [17:0] v);
    int c;
    mr[n] = v;
    mr_set[n] = 1'b1;
    case (n)
      0: begin
        bl_mode = int'(v[1:0]);
        if (bl_mode == 3) mr_bad(0, "burst length code 11 is reserved");
        c = cl_of(int'({v[12], v[6:4], v[2]}));
        if (c < 0) mr_bad(0, "CAS latency code reserved");
        else cl = c;
        if (cl != tm.cl) mr_bad(0, $sformatf("CL %0d, timing set CL %0d", cl, tm.cl));
        bt = v[3];
        c  = wr_of(int'({v[13], v[11:9]}));
        if (c < 0) begin
          mr_bad(0, "WR/RTP code reserved");
        end else begin
          nwr  = c;
          nrtp = c / 2;
        end
        if (nwr < tm.wr) mr_bad(0, $sformatf("WR %0d below the timing set tWR %0d", nwr, tm.wr));
        if (nrtp < tm.rtp)
          mr_bad(0, $sformatf("RTP %0d below the timing set tRTP %0d", nrtp, tm.rtp));
      end
      1: begin
        dll_en  = v[0];
        al_code = int'(v[4:3]);
        if (al_code == 3) mr_bad(1, "additive latency code 11 is reserved");
        if (al() != tm.al) mr_bad(1, $sformatf("AL %0d, timing set AL %0d", al(), tm.al));
        wl_mode = v[7];
      end
      2: begin
        cwl = cwl_of(int'(v[5:3]));
        if (cwl != tm.cwl) mr_bad(2, $sformatf("CWL %0d, timing set CWL %0d", cwl, tm.cwl));
        crc_en = v[12];
      end
      3: begin
        mpr_page = int'(v[1:0]);
        mpr_on   = v[2];
        mpr_fmt  = int'(v[12:11]);
      end
      4: ;
      5: begin
        c = pl_of(int'(v[2:0]));
        if (c < 0) mr_bad(5, "parity latency code reserved");
        else pl = c;
        if (pl != tm.pl) mr_bad(5, $sformatf("PL %0d, timing set PL %0d", pl, tm.pl));
        par_status = v[4];
        // The CRC error status is cleared by the host writing A3 = 0; writing 1 keeps it.
        if (!v[3]) crc_status = 1'b0;
        mr[5][3] = crc_status;
        par_persist = v[9];
        dm_en = v[10];
      end
      6: begin
        ccd_l_mr = 4 + int'(v[12:10]);
        if (v[12:10] > 3'd4) mr_bad(6, "tCCD_L code reserved");
        if (ccd_l_mr != tm.ccd_l) begin
          mr_bad(6, $sformatf("tCCD_L %0d, timing set tCCD_L %0d", ccd_l_mr, tm.ccd_l));
        end
      end
      default: mr_bad(n, "MR7 is not a DRAM mode register");
    endcase
  endfunction

  function void need_mr();
    bit all;
    all = 1'b1;
    for (int i = 0; i < 7; i++) all &= mr_set[i];
    if (!all && !init_mr_flagged) begin
      init_mr_flagged = 1'b1;
      rep.flag("init_mr", $sformatf("rank %0d: %s before MR0..MR6 were all programmed", id, cmd_str
               ));
    end
  endfunction

  // ---- Data ----
  function elb_ddr4_beat_t beat_mask();
    elb_ddr4_beat_t m;
    m = '0;
    for (int unsigned i = 0; i < beat_w; i++) m[i] = 1'b1;
    return m;
  endfunction

  function elb_ddr4_beat_t load(longint key);
    if (mem.exists(key)) return mem[key];
    return elb_ddr4_unwritten(key) & beat_mask();
  endfunction

  function elb_ddr4_beat_t mpr_beat(int unsigned ba, int unsigned i);
    elb_ddr4_beat_t v;
    logic [7:0] m;
    v = '0;
    if (mpr_page != 0) return v;  // pages 1..3 (error log, MR readout) read as zeros
    m = mpr_reg[ba&3];
    for (int unsigned l = 0; l < nl; l++) begin
      if (mpr_fmt == 1) v[l*8+:8] = m;  // parallel: the pattern byte on every UI
      else v[l*8+:8] = {8{m[7-i]}};  // serial: UI i carries bit 7 - i on every DQ
    end
    return v;
  endfunction

  function elb_ddr4_burst new_burst(elb_ddr4_cmd_t c, bit exec);
    elb_ddr4_burst b;
    b = new();
    b.rank = id;
    b.write = elb_ddr4_is_wr(c.cmd);
    b.execute = exec;
    b.pos = c.pos;
    b.lat = b.write ? wl() : rl();
    b.bg = c.bg;
    b.ba = c.ba;
    b.row = row[bank(c.bg, c.ba)];
    b.col = int'(c.a[9:0]);
    b.bt = bt;
    b.crc = b.write && crc_en;
    if (!b.write) begin
      foreach (b.data[i]) b.data[i] = elb_ddr4_rand_beat() & beat_mask();
    end
    return b;
  endfunction

  // A RD or WR that the device does not execute still has its DFI data burst.
  function elb_ddr4_burst skip(elb_ddr4_cmd_t c);
    if (!elb_ddr4_is_col(c.cmd)) return null;
    return new_burst(c, 1'b0);
  endfunction

  function void read_data(elb_ddr4_burst b);
    for (int unsigned i = 0; i < ELB_DDR4_BURST_BEATS; i++) begin
      int unsigned loc;
      loc = elb_ddr4_burst_loc(b.col & 7, i, b.bt);
      b.data[i] = load(elb_ddr4_key(id, b.bg, b.ba, b.row, b.col, loc));
    end
  endfunction

  // Writes the collected words of a write burst (masked bytes keep their old content).
  function void commit(elb_ddr4_burst b);
    bit masked;
    masked = 1'b0;
    if (!b.execute) return;
    for (int unsigned i = 0; i < ELB_DDR4_BURST_BEATS; i++) begin
      int unsigned loc;
      longint key;
      elb_ddr4_beat_t v;
      loc = elb_ddr4_burst_loc(b.col & 7, i, b.bt);
      key = elb_ddr4_key(id, b.bg, b.ba, b.row, b.col, loc);
      v   = load(key);
      for (int unsigned l = 0; l < nl; l++) begin
        if (b.mask[i][l]) masked = 1'b1;
        if (!b.mask[i][l] || !dm_en) v[l*8+:8] = b.data[i][l*8+:8];
      end
      mem[key] = v;
    end
    if (masked && !dm_en) begin
      rep.flag("data_mask", $sformatf(
               "rank %0d: %s with masked bytes while DM is off (MR5 A10)", id, b.sprint()));
    end
  endfunction

  // ---- Write CRC ----
  // Checks a complete 10-UI burst (t_end: device time of the end of its UI 9) per byte lane:
  // the CRC the device computes over the received UI 0 to 7 (and DM_n while DM is on) against
  // the received UI 8. UI 9 must be all ones and, while DM is on, DM_n high in UI 8 and 9 (rule
  // crc_frame: the controller's frame format). On a mismatch the device sets MR5 A3 and pulls
  // ALERT_n low from t_end + delay for pw nCK (the caller draws both within tCRC_ALERT and
  // tCRC_ALERT_PW); the burst's data is stored as received all the same (commit), as the
  // standard lets a device write before the check ends. Returns the lanes that mismatched.
  function logic [15:0] crc_check(elb_ddr4_burst b, longint t_end, int delay, int pw);
    logic [15:0] bad;
    elb_ddr4_crc_fail_t f;
    bad = '0;
    if (!b.execute || !b.crc || !b.dq) return bad;
    n_crc_checked++;
    for (int unsigned l = 0; l < nl; l++) begin
      logic [7:0] ui[8];
      logic [7:0] dm_n;
      logic [7:0] got;
      for (int unsigned k = 0; k < 8; k++) begin
        ui[k]   = b.data[k][l*8+:8];
        dm_n[k] = !b.mask[k][l];
      end
      got = b.crc_ui[0][l*8+:8];
      if (elb_ddr4_crc8(elb_ddr4_crc_frame(ui, dm_n, dm_en)) != got) bad[l] = 1'b1;
      if (b.crc_ui[1][l*8+:8] != 8'hFF) begin
        rep.flag("crc_frame", $sformatf(
                 "rank %0d: %s: UI 9 of lane %0d is %02h, not all ones",
                 id,
                 b.sprint(),
                 l,
                 b.crc_ui[1][l*8+:8]
                 ));
      end
      if (dm_en && (b.crc_mask[0][l] || b.crc_mask[1][l])) begin
        rep.flag("crc_frame", $sformatf(
                 "rank %0d: %s: DM_n of lane %0d low in UI 8 or 9", id, b.sprint(), l));
      end
    end
    if (bad == '0) return bad;
    n_crc_err++;
    crc_status = 1'b1;
    mr[5][3] = 1'b1;
    f.rank = id;
    f.bg = b.bg;
    f.ba = b.ba;
    f.row = b.row;
    f.col = b.col;
    f.t_end = t_end;
    f.lanes = bad;
    f.inj_bits = b.inj_bits;
    f.alert_lo = t_end + longint'(delay);
    f.alert_hi = f.alert_lo + longint'(pw);
    crc_fail.push_back(f);
    crc_lo.push_back(f.alert_lo);
    crc_hi.push_back(f.alert_hi);
    return bad;
  endfunction

  // ALERT_n driven low for a CRC error at device time t.
  function bit crc_alert_low(longint t);
    foreach (crc_lo[i]) if (t >= crc_lo[i] && t < crc_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Forgets CRC alert intervals that ended before device time t.
  function void crc_prune(longint t);
    while (crc_hi.size() > 0 && crc_hi[0] < t) begin
      void'(crc_lo.pop_front());
      void'(crc_hi.pop_front());
    end
  endfunction

  function void flip(int unsigned bg, int unsigned ba, int unsigned r, int unsigned col,
                     int unsigned beat, int unsigned bit_idx);
    longint key;
    elb_ddr4_beat_t v;
    key = elb_ddr4_key(id, bg, ba, r, col, beat);
    v = load(key);
    v[bit_idx] = ~v[bit_idx];
    mem[key] = v;
  endfunction

  // ---- CA parity ----
  // The errant command at t: ALERT_n low from t + PL + alert_extra for alert_pw nCK; every
  // command until ALERT_n rises is ignored; then all banks are precharged. The status bit
  // (MR5 A4) is set; checking resumes when MR5 is written with A4 = 0, or at once in persistent
  // mode (MR5 A9).
  function void parity_error(longint t);
    n_par_err++;
    par_status = 1'b1;
    mr[5][4] = 1'b1;
    alert_busy = 1'b1;
    alert_start = t;
    alert_lo = t + longint'(pl) + longint'(alert_extra);
    alert_end = alert_lo + longint'(alert_pw);
  endfunction

  // The window of the last error stays known after the device has left it, so that a PHY that
  // delays ALERT_n still shows the whole pulse.
  function bit alert_low(longint t);
    return t >= alert_lo && t < alert_end;
  endfunction

  function void alert_done();
    for (int unsigned i = 0; i < nbg * nba; i++) begin
      if (open[i]) begin
        open[i] = 1'b0;
        hammer.pre(i, alert_end, 1'b1);
        tc.t_pre[i] = alert_end - longint'(tm.rp);
      end
    end
    alert_busy = 1'b0;
  endfunction

  // ---- One DRAM clock ----
  function elb_ddr4_burst step(elb_ddr4_cmd_t c, bit cke_prev, bit cke, bit par_err);
    bit is_cmd;
    elb_ddr4_burst bu;
    is_cmd = (c.cmd != ELB_DDR4_DES) && (c.cmd != ELB_DDR4_NOP);
    last_exec = 1'b0;
    cmd_str = $sformatf("%s bg %0d ba %0d", elb_ddr4_cmd_name(c.cmd), c.bg, c.ba);
    if (alert_busy && c.t >= alert_end) alert_done();
    // Power-up: nothing is executed before RESET_n and CKE have risen.
    if (ps == PS_OFF || ps == PS_RESET) begin
      if (is_cmd) begin
        rep.flag("cmd_before_init", $sformatf(
                 "rank %0d: %s %s (nCK %0d)",
                 id,
                 cmd_str,
                 (ps == PS_OFF) ? "before any RESET_n pulse" : "while RESET_n is low",
                 c.t
                 ));
      end
      return skip(c);
    end
    if (ps == PS_WAIT_CKE) begin
      if (cke && !cke_prev) begin
        if (c.t - t_reset_rise < longint'(min_cke_wait)) begin
          rep.flag("reset_cke", $sformatf(
                   "rank %0d: CKE high %0d nCK after RESET_n, minimum %0d",
                   id,
                   c.t - t_reset_rise,
                   min_cke_wait
                   ));
        end
        ps = PS_IDLE;
        tc.cke_rise(c.t, 1'b0, 1'b0, 1'b1);
      end
      if (is_cmd) begin
        rep.flag("cmd_before_init", $sformatf(
                 "rank %0d: %s before CKE high after RESET_n (nCK %0d)", id, cmd_str, c.t));
      end
      return skip(c);
    end
    // CA parity: the errant command and all commands of the alert window are ignored.
    if (in_alert(c.t)) begin
      if (is_cmd) n_ignored++;
      return skip(c);
    end
    if (c.cmd != ELB_DDR4_DES && par_err && parity_checking()) begin
      parity_error(c.t);
      n_ignored++;
      return skip(c);
    end
    // CKE edges and CKE low
    if (cke_prev && !cke) begin
      if (c.cmd == ELB_DDR4_REF) begin
        // Self-refresh entry: a REF with CKE falling.
        if (any_open()) begin
          rep.flag("ref_open_banks", $sformatf("rank %0d: self-refresh entry with open banks", id));
        end
        // The refresh-interval count stops before the command is counted: DDR4 allows a
        // self-refresh entry whatever the number of REFs issued before it, so SRE is neither a
        // pulled-in nor a postponed REF.
        tc.check(c);
        tc.stop_refresh();
        tc.update(c);
        tc.cke_fall(c.t, 1'b0);
        tc.stop_refresh();
        ps = PS_SR;
        n_sre++;
        n_exec[int'(ELB_DDR4_REF)]++;
        last_exec = 1'b1;
        return null;
      end
      if (is_cmd) begin
        rep.flag("illegal_cmd", $sformatf(
                 "rank %0d: %s with CKE falling (nCK %0d)", id, cmd_str, c.t));
      end
      tc.cke_fall(c.t, 1'b1);
      ps = PS_PD;
      n_pde++;
      return skip(c);
    end
    if (!cke_prev && cke) begin
      if (ps == PS_SR) tc.cke_rise(c.t, 1'b0, 1'b1, 1'b0);
      else tc.cke_rise(c.t, 1'b1, 1'b0, 1'b0);
      ps = PS_IDLE;
      if (is_cmd) begin
        rep.flag("illegal_cmd", $sformatf(
                 "rank %0d: %s with CKE rising: exit needs DES (nCK %0d)", id, cmd_str, c.t));
      end
      return skip(c);
    end
    if (!cke) begin
      if (is_cmd) begin
        rep.flag((ps == PS_SR) ? "cmd_in_self_refresh" : "cmd_in_power_down", $sformatf(
                 "rank %0d: %s while CKE is low (nCK %0d)", id, cmd_str, c.t));
      end
      return skip(c);
    end
    if (!is_cmd) return null;
    bu = execute(c);
    if (last_exec) n_exec[int'(c.cmd)]++;
    return bu;
  endfunction

  function elb_ddr4_burst execute(elb_ddr4_cmd_t c);
    int unsigned b;
    b = bank(c.bg, c.ba);
    if (c.bg >= nbg) begin
      rep.flag("illegal_cmd", $sformatf(
               "rank %0d: %s to bank group %0d of %0d", id, cmd_str, c.bg, nbg));
      return skip(c);
    end
    if (wl_mode && c.cmd != ELB_DDR4_MRS) begin
      rep.flag("wrlvl_mode", $sformatf("rank %0d: %s in write leveling mode (MR1 A7)", id, cmd_str
               ));
      return skip(c);
    end
    if (mpr_on && c.cmd == ELB_DDR4_ACT) begin
      rep.flag("mpr_mode", $sformatf("rank %0d: ACT in MPR mode (MR3 A2)", id));
      return null;
    end
    case (c.cmd)
      ELB_DDR4_ACT: begin
        if (open[b]) begin
          rep.flag("act_open_bank", $sformatf(
                   "rank %0d: %s row %0h: bank open with row %0h", id, cmd_str, act_row(c), row[b]
                   ));
          return null;
        end
        need_mr();
        tc.check(c);
        tc.update(c);
        open[b] = 1'b1;
        row[b]  = act_row(c);
        hammer.act(b, row[b], c.t, c.pos);
      end
      ELB_DDR4_PRE: begin
        tc.check(c);
        tc.update(c);
        if (open[b]) hammer.pre(b, c.t);
        open[b] = 1'b0;
      end
      ELB_DDR4_PREA: begin
        tc.check(c);
        tc.update(c);
        for (int unsigned i = 0; i < nbg * nba; i++) if (open[i]) hammer.pre(i, c.t, 1'b1);
        foreach (open[i]) open[i] = 1'b0;
      end
      ELB_DDR4_REF, ELB_DDR4_MRS, ELB_DDR4_ZQCL, ELB_DDR4_ZQCS: begin
        if (any_open()) begin
          rep.flag(
              (c.cmd == ELB_DDR4_REF) ? "ref_open_banks" :
                   (c.cmd == ELB_DDR4_MRS) ? "mrs_open_banks" : "zq_open_banks",
              $sformatf("rank %0d: %s with open banks (nCK %0d)", id, cmd_str, c.t));
          return null;
        end
        if (c.cmd == ELB_DDR4_REF) need_mr();
        tc.check(c);
        tc.update(c);
        if (c.cmd == ELB_DDR4_REF) hammer.refresh();
        if (c.cmd == ELB_DDR4_MRS) begin
          write_mr(int'({c.bg[0], c.ba[1:0]}), {c.a[17], 3'b000, c.a[13:0]});
          if ({c.bg[0], c.ba[1:0]} == 3'd1) t_mr1 = c.t;
        end
      end
      ELB_DDR4_RD, ELB_DDR4_RDA, ELB_DDR4_WR, ELB_DDR4_WRA: return column(c);
      default: begin
        rep.flag("illegal_cmd", $sformatf("rank %0d: reserved command encoding (nCK %0d)", id, c.t
                 ));
        return null;
      end
    endcase
    last_exec = 1'b1;
    return null;
  endfunction

  function int unsigned act_row(elb_ddr4_cmd_t c);
    logic [17:0] r;
    r = c.a;
    for (int unsigned i = row_w; i < 18; i++) r[i] = 1'b0;
    return int'(r);
  endfunction

  function elb_ddr4_burst column(elb_ddr4_cmd_t c);
    int unsigned   b;
    elb_ddr4_burst bu;
    b = bank(c.bg, c.ba);
    if (mpr_on) begin
      // MPR access: reads return the pattern of location BA1:BA0, writes load page 0 from A7:A0.
      // An MPR write moves no data on DQ: the next MPR access waits tWR_MPRR = tMOD + AL + PL
      // (instead of the write-to-read and write-recovery times of a WR).
      tc.need("tWR_MPRR", c.t, tc.t_mpr_wr, tm.mod + al() + pl, "MPR write");
      if (elb_ddr4_is_wr(c.cmd)) begin
        tc.t_mpr_wr = c.t;
      end else begin
        tc.check(c);
        tc.update(c);
      end
      bu = new_burst(c, 1'b1);
      bu.mpr = 1'b1;
      last_exec = 1'b1;
      if (bu.write) begin
        // The controller never writes MPR page 0 (training reads the default pattern).
        rep.flag("mpr_mode", $sformatf("rank %0d: %s (MPR write) in MPR mode (MR3 A2)", id, cmd_str
                 ));
        bu.dq = 1'b0;
        if (mpr_page == 0) mpr_reg[c.ba&3] = c.a[7:0];
        else
          rep.flag("mpr_mode", $sformatf("rank %0d: MPR write to read-only page %0d", id, mpr_page
                   ));
      end else begin
        foreach (bu.data[i]) bu.data[i] = mpr_beat(c.ba, i) & beat_mask();
      end
      return bu;
    end
    if (!open[b]) begin
      rep.flag("col_closed_bank", $sformatf(
               "rank %0d: %s col %0h to a closed bank (nCK %0d)", id, cmd_str, c.a[9:0], c.t));
      return skip(c);
    end
    if (bl_mode == 2 || (bl_mode == 1 && !c.a[12])) begin
      rep.flag("burst_chop", $sformatf(
               "rank %0d: %s as BC4: the model supports BL8 only", id, cmd_str));
    end
    need_mr();
    tc.check(c);
    bus.column(id, elb_ddr4_is_wr(c.cmd), c.t, elb_ddr4_is_wr(c.cmd) ? wl() : rl(), (elb_ddr4_is_wr(
               c.cmd) && crc_en) ? 5 : 4);
    tc.update(c);
    bu = new_burst(c, 1'b1);
    if (!bu.write) read_data(bu);
    hammer.column(b, c.cmd == ELB_DDR4_RDA || c.cmd == ELB_DDR4_WRA);
    if (c.cmd == ELB_DDR4_RDA || c.cmd == ELB_DDR4_WRA) open[b] = 1'b0;
    last_exec = 1'b1;
    return bu;
  endfunction
endclass
