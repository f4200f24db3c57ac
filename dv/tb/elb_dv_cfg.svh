// elb_dv_cfg: run-time configuration of the top-level testbench. Holds the hardware configuration
// (elb_pkg::elb_cfg_t of the build), the DDR4 timing set, the clock periods and the address map,
// scheduler and port settings that the firmware model programs. The reference model and the
// traffic generators read the address map from here, so both sides use the same map.
// Register settings can be overridden for an experiment by plusargs (apply_plusargs, called by
// the firmware model before it programs them): +DV_PAGE_POLICY, +DV_PICK_MODE, +DV_WR_HI_WM,
// +DV_WR_LO_WM, +DV_PROMOTE, +DV_WR_QUOTA (every port), +DV_RD_HP_RESERVE, +DV_WR_CRC (write
// CRC on: set_wr_crc), +DV_CRC_RETRY=<CRC_WINDOW> (the write-CRC retry on with that window).
class elb_dv_cfg;
  string name;
  elb_pkg::elb_cfg_t hw;
  elb_tb_timing_pkg::elb_tb_timing_t tm;

  // Derived sizes
  int unsigned num_ports;
  int unsigned bus_bytes;  // AXI data bytes per beat
  int unsigned id_w;
  int unsigned addr_w;
  int unsigned gran_bytes;
  int unsigned gran_off_w;
  int unsigned gcol_w;

  // Write CRC (DFI_CTRL.WR_CRC_EN, MR2 A12; set_wr_crc)
  bit wr_crc = 0;
  int unsigned crc_retry_win = 0;  // CRC_WINDOW with CRC_CTRL.RETRY_EN set; 0: retry off
  // CA parity persistent mode (MR5 A9): the device checks parity again as soon as ALERT_n
  // rises, not only after an MR5 write clears its error status
  bit ca_par_persist = 0;

  // Clock periods (ps) and per-port aclk phase offsets
  longint unsigned core_ps = 2500;
  longint unsigned aclk_ps = 2000;
  longint unsigned pclk_ps = 10000;

  // Address map: system address bit per DRAM address bit (registers MAP_*)
  int unsigned map_rank;
  int unsigned map_bg[2];
  int unsigned map_ba[2];
  int unsigned map_row[18];
  int unsigned map_col[8];
  bit xor_bg_en[2];
  int unsigned xor_bg_row[2];
  bit xor_ba_en[2];
  int unsigned xor_ba_row[2];
  int unsigned capacity_mb;

  // Scheduler and port settings (registers SCHED_*, PORT_CFG, RD_HP_RESERVE, QOS_CLASS)
  int unsigned page_policy = 0;  // 0 open, 1 closed, 2 adaptive
  int unsigned pick_mode = 0;
  bit fwd_en = 1;
  int unsigned wr_hi_wm;
  int unsigned wr_lo_wm;
  int unsigned promote_cycles = 0;
  int unsigned wr_quota;
  int unsigned wr_quota_port[DV_MAX_PORTS];  // per port; 0 takes wr_quota
  int unsigned rd_hp_reserve = 2;
  bit excl_en = 1;
  bit ecc_en = 1;
  bit ref_en = 1;
  // Refresh, ZQ and DFI update settings (registers REF_CTRL, ZQCS_INTERVAL, CTRLUPD_*, ...)
  int unsigned ref_postpone = 8;
  int unsigned ref_pullin = 8;
  int unsigned ref_pullin_idle = 256;
  int unsigned zqcs_interval = 0;  // core cycles, 0 = off
  int unsigned ctrlupd_interval = 0;  // core cycles, 0 = off
  int unsigned ctrlupd_min = 4;
  int unsigned ctrlupd_max = 128;
  int unsigned phyupd_resp = 512;
  int unsigned phy_rdlat = 2;  // rddata_en -> rddata_valid in core cycles (PHY model)

  // ODT per target rank (DFI_CTRL): map bit 2t + r drives rank r for a command to target rank t
  int unsigned odt_wr_map;
  int unsigned odt_rd_map;
  int unsigned odt_wr_delay;
  int unsigned odt_wr_len;
  int unsigned odt_rd_delay;
  int unsigned odt_rd_len;

  // Simulation init waits (core cycles), kept small
  int unsigned init_reset_cycles = 32;
  int unsigned init_cke_cycles = 64;

  // ---- Training ----
  // True delays of the PHY model per rank and byte lane (write delay, gate delay, eye centre,
  // half-eye, in taps: the PHY's delay set of each rank), drawn per run from the seed by
  // lane_setup(), each rank from its own indices of the generator, and given to the model by the
  // testbench top whenever lane_dirty is set. train_built: the controller under test has
  // training built (+DV_TRAINING, default 1): the model's tap check is on and the firmware model
  // checks the trained taps. taps_zero (+PHY_TAPS_ZERO, debug only): zero delays, training
  // skipped.
  int lane_w[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES];
  int lane_g[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES];
  int lane_e[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES];
  int lane_h[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES];
  bit lane_dirty = 1;
  int unsigned lane_seed = 1;  // the seed lane_setup() drew the delays from
  bit train_built = 1;
  bit taps_zero = 0;

  // ---- Bring-up path ----
  // fast_boot: the firmware model's fast boot (elb_fw): the taps stored by an earlier boot
  // (stored_tap) written into TRAIN_TAP before INIT_CTRL.START, training skipped; otherwise the
  // full bring-up with every training step. Chosen per test by boot_select().
  // Bring-up profile: the testbench top records, while prof_on, the core cycles of the first
  // MRS, the first and the last ZQCL and the first MRS after a ZQCL (training's first) on the
  // DFI pins and of the ECC self-test's start and done (0 = not seen); the firmware model arms
  // it at INIT_CTRL.START and prints it.
  bit fast_boot = 0;
  bit prof_on = 0;
  longint unsigned prof_mrs = 0;
  longint unsigned prof_zqcl_first = 0;
  longint unsigned prof_zqcl_last = 0;
  longint unsigned prof_bist_start = 0;
  longint unsigned prof_bist_done = 0;
  longint unsigned prof_train_mrs = 0;

  function new(string cfg_name);
    name = cfg_name;
    hw = elb_pkg::elb_cfg_by_name(cfg_name);
    tm = elb_tb_timing_pkg::timing_by_cfg(cfg_name);
    num_ports = hw.num_ports;
    bus_bytes = hw.axi_data_w / 8;
    id_w = hw.axi_id_w;
    addr_w = hw.axi_addr_w;
    gran_bytes = elb_pkg::gran_bytes(hw);
    gran_off_w = elb_pkg::gran_off_w(hw);
    gcol_w = elb_pkg::gcol_w(hw);
    default_odt();
    // Drain watermarks well below what the write quotas of two or three writing ports can
    // queue, so that writes drain under a continuous read load.
    wr_hi_wm = hw.wr_pool / 4;
    wr_lo_wm = hw.wr_pool / 16;
    wr_quota = (hw.wr_pool / hw.num_ports > 4) ? hw.wr_pool / hw.num_ports : 4;
    foreach (wr_quota_port[i]) wr_quota_port[i] = 0;
    default_map();
  endfunction

  // Write-data slot quota of port p.
  function int unsigned quota(int unsigned p);
    return (wr_quota_port[p] != 0) ? wr_quota_port[p] : wr_quota;
  endfunction

  // Experiment overrides of register settings; each one used is printed.
  function void apply_plusargs();
    int unsigned v;
    if ($value$plusargs("DV_PAGE_POLICY=%d", v)) page_policy = v;
    if ($value$plusargs("DV_PICK_MODE=%d", v)) pick_mode = v;
    if ($value$plusargs("DV_WR_HI_WM=%d", v)) wr_hi_wm = v;
    if ($value$plusargs("DV_WR_LO_WM=%d", v)) wr_lo_wm = v;
    if ($value$plusargs("DV_PROMOTE=%d", v)) promote_cycles = v;
    if ($value$plusargs("DV_RD_HP_RESERVE=%d", v)) rd_hp_reserve = v;
    if ($value$plusargs("DV_REF_POSTPONE=%d", v)) ref_postpone = v;
    if ($value$plusargs("DV_REF_PULLIN=%d", v)) ref_pullin = v;
    if ($value$plusargs("DV_REF_PULLIN_IDLE=%d", v)) ref_pullin_idle = v;
    if ($value$plusargs("DV_ZQCS_INTERVAL=%d", v)) zqcs_interval = v;
    if ($value$plusargs("DV_CTRLUPD_INTERVAL=%d", v)) ctrlupd_interval = v;
    if ($value$plusargs("DV_WR_CRC=%d", v)) set_wr_crc(v != 0);
    if ($value$plusargs("DV_CRC_RETRY=%d", v)) crc_retry_win = v;
    if ($test$plusargs("DV_MAP_RESET")) begin
      reset_map();
      $display("[cfg] address map: the register reset values (+DV_MAP_RESET)");
    end
    if ($value$plusargs("DV_WR_QUOTA=%d", v)) begin
      wr_quota = v;
      foreach (wr_quota_port[i]) wr_quota_port[i] = 0;
    end
    $display("[cfg] page policy %0d, pick mode %0d, write drain %0d..%0d, promote %0d, %s %0d",
             page_policy, pick_mode, wr_lo_wm, wr_hi_wm, promote_cycles, "read HP reserve",
             rd_hp_reserve);
    for (int unsigned p = 0; p < num_ports; p++)
    $display("[cfg] port %0d write-slot quota %0d", p, quota(p));
    $display("[cfg] refresh %0d (tREFI %0d nCK, postpone %0d, pull-in %0d after %0d idle)", ref_en,
             tm.refi, ref_postpone, ref_pullin, ref_pullin_idle);
    $display("[cfg] ZQCS interval %0d, controller-update interval %0d", zqcs_interval,
             ctrlupd_interval);
  endfunction

  // Bank-group interleaved map: granule offset, bank group, granule column, bank, rank, row from
  // the low end. Consecutive granules alternate bank groups (tCCD_S), a row spans all groups.
  // ODT as a two-rank DDR4 system uses it: a rank terminates its own writes (RTT_WR), and during
  // a read the other rank terminates (RTT_NOM), its ODT raised RL - WL after the RD so that
  // the DRAM's ODT latency (WL - 2) puts RTT_NOM on from RL - 2 to RL + 4. ODTH8 = 6 nCK.
  // Write CRC as firmware sets it up (DFI interface specification, "Write CRC and the 10-UI
  // burst"; register specification, "Write CRC"): DFI_CTRL.WR_CRC_EN, MR2 A12 (write CRC) and
  // MR5 A10 = 0 (DM off: the controller writes with every strobe set, and with DM on the DDR4
  // standard's longer tWR_CRC_DM and tWTR_x_CRC_DM would apply), the write ODT window one nCK
  // longer for the 10-UI burst. The timing registers keep their DDR4 values.
  function void set_wr_crc(bit on);
    wr_crc = on;
    odt_wr_len = on ? 7 : 6;
    $display("[cfg] write CRC %s (DFI_CTRL.WR_CRC_EN, MR2 A12, DM off, write ODT %0d nCK)",
             on ? "on" : "off", odt_wr_len);
  endfunction

  function void default_odt();
    int rd_delay;
    odt_wr_map = (hw.num_ranks > 1) ? 'b1001 : 'b01;
    odt_rd_map = (hw.num_ranks > 1) ? 'b0110 : 'b00;
    rd_delay = int'(tm.cl) - int'(tm.cwl);
    odt_wr_delay = 0;
    odt_wr_len = 6;
    odt_rd_delay = (rd_delay < 0) ? 0 : ((rd_delay > 15) ? 15 : rd_delay);
    odt_rd_len = 6;
  endfunction

  function void default_map();
    int unsigned b;
    b = gran_off_w;
    for (int i = 0; i < 2; i++) begin
      map_bg[i] = 63;
      map_ba[i] = 63;
      xor_bg_en[i] = 0;
      xor_ba_en[i] = 0;
      xor_bg_row[i] = 0;
      xor_ba_row[i] = 0;
    end
    for (int i = 0; i < elb_pkg::bg_w(hw); i++) begin
      map_bg[i] = b;
      b++;
    end
    for (int i = 0; i < 8; i++) begin
      map_col[i] = 63;
      if (i < gcol_w) begin
        map_col[i] = b;
        b++;
      end
    end
    for (int i = 0; i < elb_pkg::ba_w(hw); i++) begin
      map_ba[i] = b;
      b++;
    end
    map_rank = 63;
    if (hw.num_ranks > 1) begin
      map_rank = b;
      b++;
    end
    for (int i = 0; i < 18; i++) begin
      map_row[i] = 63;
      if (i < hw.row_w) begin
        map_row[i] = b;
        b++;
      end
    end
    // Capacity: every mapped bit below the AXI address width.
    capacity_mb = 32'(64'(1) << (b - 20));
    if (b > addr_w) capacity_mb = 32'(64'(1) << (addr_w - 20));
  endfunction

  // The recommended DDR4 map of the register reset values (doc/registers.rst, "Address map
  // defaults"): bank group 7:6, column 14:8, bank 16:15, row 32:17, rank 33, the bank-group
  // bits XORed with row bits 0 and 1, the bank bits with row bits 3 and 4. Written for
  // vision_main; firmware programs it like any map.
  function void reset_map();
    map_bg[0] = 6;
    map_bg[1] = 7;
    for (int i = 0; i < 8; i++) map_col[i] = (i < 7) ? 8 + i : 0;
    map_ba[0] = 15;
    map_ba[1] = 16;
    for (int i = 0; i < 18; i++) map_row[i] = (i < 16) ? 17 + i : 0;
    map_rank = 33;
    xor_bg_en = '{1, 1};
    xor_ba_en = '{1, 1};
    xor_bg_row = '{0, 1};
    xor_ba_row = '{3, 4};
    capacity_mb = 16384;
  endfunction

  function longint unsigned capacity_bytes();
    return longint'(capacity_mb) << 20;
  endfunction

  function bit is_decerr(bit [63:0] a);
    return (a >> 20) >= 64'(capacity_mb);
  endfunction

  // DRAM granule address of a system byte address, as the address mapper forms it.
  function void dram_addr(input bit [63:0] a, output int unsigned rank, output int unsigned bg,
                          output int unsigned ba, output int unsigned row,
                          output int unsigned gcol);
    bit [17:0] r;
    r = '0;
    for (int i = 0; i < hw.row_w; i++) r[i] = a[map_row[i]];
    row  = r;
    gcol = 0;
    for (int i = 0; i < gcol_w; i++) gcol |= int'(a[map_col[i]]) << i;
    rank = (hw.num_ranks > 1) ? int'(a[map_rank]) : 0;
    bg   = 0;
    for (int i = 0; i < elb_pkg::bg_w(hw); i++) begin
      bit v;
      v = a[map_bg[i]] ^ (xor_bg_en[i] && xor_bg_row[i] < hw.row_w && r[xor_bg_row[i]]);
      bg |= int'(v) << i;
    end
    ba = 0;
    for (int i = 0; i < elb_pkg::ba_w(hw); i++) begin
      bit v;
      v = a[map_ba[i]] ^ (xor_ba_en[i] && xor_ba_row[i] < hw.row_w && r[xor_ba_row[i]]);
      ba |= int'(v) << i;
    end
  endfunction

  // System byte address of a granule (rank, bg, ba, row, granule column; offset 0): the inverse
  // of dram_addr for a map whose selected bits are distinct (address mapper specification,
  // "Function"): the row bits are placed first, then each hashed bank bit's system bit is the
  // DRAM bit XOR its enabled row bit, so the address maps back to the same bank.
  function bit [63:0] sys_addr(int unsigned rank, int unsigned bg, int unsigned ba,
                               int unsigned row, int unsigned gcol);
    bit [63:0] a;
    bit [17:0] r;
    a = '0;
    r = 18'(row);
    if (hw.num_ranks > 1 && map_rank < 63) a[map_rank] = rank[0];
    for (int i = 0; i < hw.row_w; i++) a[map_row[i]] = r[i];
    for (int i = 0; i < gcol_w; i++) a[map_col[i]] = gcol[i];
    for (int i = 0; i < elb_pkg::bg_w(hw); i++)
    a[map_bg[i]] = bg[i] ^ (xor_bg_en[i] && xor_bg_row[i] < hw.row_w && r[xor_bg_row[i]]);
    for (int i = 0; i < elb_pkg::ba_w(hw); i++)
    a[map_ba[i]] = ba[i] ^ (xor_ba_en[i] && xor_ba_row[i] < hw.row_w && r[xor_ba_row[i]]);
    return a;
  endfunction

  // Flat bank index (rank * num_bg + bg) * banks_per_bg + ba of a system address.
  function int unsigned flat_bank(bit [63:0] a);
    int unsigned rank, bg, ba, row, gcol;
    dram_addr(a, rank, bg, ba, row, gcol);
    return (rank * hw.num_bg + bg) * hw.banks_per_bg + ba;
  endfunction

  // Timing conversions for printing and latency targets.
  function real nck_to_core(int nck);
    return real'(nck) / real'(hw.dfi_ratio);
  endfunction

  // ---- Training ----
  // A value of the run's lane generator: a hash of the seed and an index (not $urandom, so
  // that the tests' random streams stay where they were).
  static function int unsigned lane_hash(int unsigned seed, int unsigned k);
    bit [31:0] x;
    x = seed * 32'h9E37_79B1 + (k + 1) * 32'h85EB_CA77;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  static function int lane_pick(int unsigned seed, int unsigned k, int lo, int hi);
    return lo + int'(lane_hash(seed, k) % 32'(hi - lo + 1));
  endfunction

  // +<name>=<v>[,<v>...]: one value for every lane, or one per lane from lane 0 (every rank).
  function void lane_plusarg(string name,
                             ref int v[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES]);
    string s;
    int vals[$];
    int cur;
    bit have;
    if (!$value$plusargs({name, "=%s"}, s)) return;
    cur  = 0;
    have = 0;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ",") begin
        vals.push_back(cur);
        cur  = 0;
        have = 0;
      end else if (s[i] >= "0" && s[i] <= "9") begin
        cur  = cur * 10 + int'(s[i] - "0");
        have = 1;
      end else begin
        $display("ELB_TB_ERROR: cfg: +%s=%s: not a list of numbers", name, s);
        return;
      end
    end
    if (have) vals.push_back(cur);
    for (int unsigned r = 0; r < elb_pkg::ELB_MAX_RANKS; r++)
    for (int unsigned l = 0; l < elb_pkg::num_lanes(hw); l++) begin
      if (vals.size() == 1) v[r][l] = vals[0];
      else if (l < vals.size()) v[r][l] = vals[l];
    end
    $display("[cfg] +%s=%s", name, s);
  endfunction

  // True lane delays of the run: W and G in 4..120, H in 6..16, E in H + 1 .. 126 - H, so that
  // every step has its transition or window inside the 128 taps; rank r draws from the indices
  // 64 r + 4 l .. 64 r + 4 l + 3 (rank 0 as before the delay sets per rank), so the ranks differ;
  // then the plusargs (the same values for every rank).
  function void lane_setup(int unsigned seed);
    int v;
    if ($value$plusargs("DV_TRAINING=%d", v)) train_built = (v != 0);
    taps_zero = $test$plusargs("PHY_TAPS_ZERO");
    lane_seed = seed;
    for (int unsigned r = 0; r < elb_pkg::ELB_MAX_RANKS; r++)
    for (int unsigned l = 0; l < elb_pkg::ELB_MAX_LANES; l++) begin
      int unsigned k;
      k = 64 * r + 4 * l;
      lane_w[r][l] = lane_pick(seed, k, 4, 120);
      lane_g[r][l] = lane_pick(seed, k + 1, 4, 120);
      lane_h[r][l] = lane_pick(seed, k + 2, 6, 16);
      lane_e[r][l] = lane_pick(seed, k + 3, lane_h[r][l] + 1, 126 - lane_h[r][l]);
      if (taps_zero) begin
        lane_w[r][l] = 0;
        lane_g[r][l] = 0;
        lane_e[r][l] = 0;
      end
    end
    lane_plusarg("PHY_W", lane_w);
    lane_plusarg("PHY_G", lane_g);
    lane_plusarg("PHY_E", lane_e);
    lane_plusarg("PHY_H", lane_h);
    lane_dirty = 1;
    $display("[cfg] training %s; lane taps %s%s", str_if(train_built, "built (+DV_TRAINING=1)",
                                                         "not built (+DV_TRAINING=0)"), str_if(
             train_built, "checked by the PHY model", "not checked"), str_if(
             taps_zero, "; +PHY_TAPS_ZERO: zero delays, training skipped (debug only)", ""));
    for (int unsigned r = 0; r < hw.num_ranks; r++)
    for (int unsigned l = 0; l < elb_pkg::num_lanes(hw); l++)
    $display(
        "[cfg] rank %0d lane %0d: W %0d, G %0d, E %0d, H %0d",
        r,
        l,
        lane_w[r][l],
        lane_g[r][l],
        lane_e[r][l],
        lane_h[r][l]
    );
  endfunction

  // ---- Bring-up path ----
  // Tests that keep the full training bring-up in every configuration: their subject is init,
  // training, the ECC boot self-test, ZQ calibration, the PHY's delays or reset and recovery
  // (the test plan, section "Bring-up paths", gives each one's reason).
  static function bit full_train_test(string t);
    string full[] = '{
        "init_mr",
        "init_paths",
        "init_grant_timeout",
        "training",
        "train_alert",
        "bist_fail",
        "random_init",
        "reset_traffic",
        "dfi_tmo_once",
        "fault_detect",
        "fault_inject",
        "ca_parity_replay",
        "safety_corner",
        "recovery_start",
        "wr_crc_persist",
        "refresh",
        "refresh_corner"
    };
    foreach (full[i]) if (full[i] == t) return 1;
    return 0;
  endfunction

  // Bring-up path of test t: the fast boot in vision_main for every test not in
  // full_train_test(), the full training bring-up in dashcam_lite and for those tests;
  // +DV_FULL_TRAIN or +DV_FAST_BOOT selects either path for any test (both together: returns 0,
  // which the testbench top counts as an error). +PHY_TAPS_ZERO (debug) keeps its own path
  // (zero delays, training skipped).
  function bit boot_select(string t);
    bit full_arg;
    bit fast_arg;
    string why;
    full_arg = $test$plusargs("DV_FULL_TRAIN");
    fast_arg = $test$plusargs("DV_FAST_BOOT");
    fast_boot = (name == "vision_main") && !full_train_test(t);
    why = (name != "vision_main") ? $sformatf("the default of %s", name) :
        (fast_boot ? "the default of vision_main" : "the test's subject needs training");
    if (full_arg && fast_arg) return 0;
    if (full_arg) begin
      fast_boot = 0;
      why = "+DV_FULL_TRAIN";
    end else if (fast_arg) begin
      fast_boot = 1;
      why = "+DV_FAST_BOOT";
    end
    if (taps_zero) begin
      fast_boot = 0;
      why = "+PHY_TAPS_ZERO";
    end
    $display("[cfg] bring-up: %s (%s)", str_if(
             fast_boot, "fast boot, stored taps, training skipped", "full training"), why);
    return 1;
  endfunction

  // Tap k (0 write leveling, 1 read gate, 2 read eye) of byte lane l of rank r that the fast
  // boot programs, as a training of an earlier boot could have left it: the true delay of the
  // PHY model plus an offset drawn per lane from the seed (lane generator indices 1024 and up,
  // apart from the delays' own), within one tap: write leveling and read eye -1, 0 or +1, read
  // gate 0 or +1 (the gate's edge search finds the first passing tap, and a gate below the true
  // delay is off), kept inside the 128 taps.
  function int stored_tap(int unsigned r, int unsigned l, int unsigned k);
    int v;
    int d;
    case (k)
      0: v = lane_w[r][l];
      1: v = lane_g[r][l];
      default: v = lane_e[r][l];
    endcase
    d = (k == 1) ? lane_pick(lane_seed, 1024 + 64 * r + 4 * l + k, 0, 1) :
        lane_pick(lane_seed, 1024 + 64 * r + 4 * l + k, -1, 1);
    v += d;
    if (v < 0) v = 0;
    if (v > (1 << elb_pkg::ELB_TAP_W) - 1) v = (1 << elb_pkg::ELB_TAP_W) - 1;
    return v;
  endfunction

  function string sprint();
    return $sformatf(
        "%s: %0d ports x %0d-bit AXI, %0d rank(s), %0d BG, DQ %0d+%0d, DFI 1:%0d, %s",
        name,
        num_ports,
        hw.axi_data_w,
        hw.num_ranks,
        hw.num_bg,
        hw.dq_data_w,
        hw.dq_check_w,
        hw.dfi_ratio,
        str_if(
            tm.tck_ps == 625, "DDR4-3200", "DDR4-1600"
        )
    );
  endfunction
endclass
