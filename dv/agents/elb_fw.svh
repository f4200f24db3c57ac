// elb_fw: firmware model. Brings the controller up in the required order over APB:
//   1. timing registers (nCK), DFI latencies and mode-register values (computed from the timing
//      set by elb_mr_calc), with the address map, scheduler and port settings;
//   2. start initialization (INIT_CTRL.START, which also applies the shadowed timing set);
//   3. wait for the training-done interrupt (irq pin, IRQ_STATUS.TRAIN_DONE), clear it, and
//      check the result (check_training);
//   4. enable the ports (PORT_EN).
// Two paths (elb_dv_cfg::boot_select). Full training: TRAIN_CTRL all steps, SKIP_TRAINING 0;
// after init TRAIN_STATUS at pass without a failed lane and, with training built, the trained
// taps and eye edges of every populated rank within one tap of the PHY model's true delays.
// Fast boot, as firmware that keeps the taps of an earlier boot: the stored taps
// (elb_dv_cfg::stored_tap) into TRAIN_TAP of every populated rank and lane in step 1,
// INIT_CFG.SKIP_TRAINING 1 (TRAIN_CTRL still all steps), the rest of init unchanged; after it
// TRAIN_STATUS 0, TRAIN_TAP as programmed, TRAIN_EYE 0 (register specification, "Training").
// Both check IRQ_STATUS (TRAIN_DONE, INIT_DONE), STATUS (INIT_DONE, TRAIN_DONE, not INIT_BUSY),
// the irq pin falling after the clear and FAULT_STATUS.INIT clear. +PHY_TAPS_ZERO (debug) skips
// training with zero delays. Offsets and fields come from the register map package
// elb_reg_pkg. Every access that answers PSLVERR is an error.
class elb_fw;
  elb_dv_cfg cfg;
  elb_apb_agent apb;
  virtual elb_tb_clk_if vif;
  int unsigned n_err;
  int unsigned init_timeout = 200000;  // core cycles
  // Fast boot: the TRAIN_TAP value written per rank and lane (stored_taps)
  bit [31:0] tap_prog[elb_pkg::ELB_MAX_RANKS][elb_pkg::ELB_MAX_LANES];
  // Core cycles of the last bring-up: INIT_CTRL.START written, training-done interrupt seen
  longint unsigned t_init_start;
  longint unsigned t_irq;

  function new(elb_dv_cfg c, elb_apb_agent a, virtual elb_tb_clk_if v);
    cfg   = c;
    apb   = a;
    vif   = v;
    n_err = 0;
  endfunction

  function void error(string msg);
    n_err++;
    $display("ELB_TB_ERROR: fw: %s (t=%0t)", msg, $time);
  endfunction

  task wr(bit [11:0] a, bit [31:0] d);
    bit err;
    apb.write(a, d, err);
    if (err) error($sformatf("APB write %03h = %08h answered PSLVERR", a, d));
  endtask

  task rd(bit [11:0] a, output bit [31:0] d);
    bit err;
    apb.read(a, d, err);
    if (err) error($sformatf("APB read %03h answered PSLVERR", a));
  endtask

  // DFI latencies from the timing set: the PHY model drives DQ at the programmed latencies, so
  // tphy_wrlat + tphy_wrdata = WL and trddata_en = RL - 2 (DRAM clocks).
  function int unsigned wl();
    return cfg.tm.al + cfg.tm.cwl + cfg.tm.pl;
  endfunction

  function int unsigned rl();
    return cfg.tm.al + cfg.tm.cl + cfg.tm.pl;
  endfunction

  localparam int unsigned TPHY_WRDATA = 2;

  task program_timing();
    elb_tb_timing_pkg::elb_tb_timing_t t;
    t = cfg.tm;
    wr(elb_reg_pkg::ELB_REG_T_RCD_OFFSET, t.rcd);
    wr(elb_reg_pkg::ELB_REG_T_RP_OFFSET, t.rp);
    wr(elb_reg_pkg::ELB_REG_T_RAS_OFFSET, t.ras);
    wr(elb_reg_pkg::ELB_REG_T_RC_OFFSET, t.rc);
    wr(elb_reg_pkg::ELB_REG_T_RRD_S_OFFSET, t.rrd_s);
    wr(elb_reg_pkg::ELB_REG_T_RRD_L_OFFSET, t.rrd_l);
    wr(elb_reg_pkg::ELB_REG_T_FAW_OFFSET, t.faw);
    wr(elb_reg_pkg::ELB_REG_T_CCD_S_OFFSET, t.ccd_s);
    wr(elb_reg_pkg::ELB_REG_T_CCD_L_OFFSET, t.ccd_l);
    wr(elb_reg_pkg::ELB_REG_T_WTR_S_OFFSET, t.wtr_s);
    wr(elb_reg_pkg::ELB_REG_T_WTR_L_OFFSET, t.wtr_l);
    wr(elb_reg_pkg::ELB_REG_T_WR_OFFSET, t.wr);
    wr(elb_reg_pkg::ELB_REG_T_RTP_OFFSET, t.rtp);
    wr(elb_reg_pkg::ELB_REG_T_RTRS_OFFSET, t.rtrs);
    wr(elb_reg_pkg::ELB_REG_T_RTW_GAP_OFFSET, t.rtw_gap);
    wr(elb_reg_pkg::ELB_REG_T_MRD_OFFSET, t.mrd);
    wr(elb_reg_pkg::ELB_REG_T_MOD_OFFSET, t.mod);
    wr(elb_reg_pkg::ELB_REG_T_XP_OFFSET, t.xp);
    wr(elb_reg_pkg::ELB_REG_T_CKE_OFFSET, t.cke);
    wr(elb_reg_pkg::ELB_REG_T_ZQCS_OFFSET, t.zqcs);
    wr(elb_reg_pkg::ELB_REG_T_RFC_OFFSET, t.rfc);
    wr(elb_reg_pkg::ELB_REG_T_REFI_OFFSET, t.refi);
    wr(elb_reg_pkg::ELB_REG_T_XPR_OFFSET, t.xpr);
    wr(elb_reg_pkg::ELB_REG_T_XS_OFFSET, t.xs);
    wr(elb_reg_pkg::ELB_REG_T_XSDLL_OFFSET, t.xsdll);
    wr(elb_reg_pkg::ELB_REG_T_ZQINIT_OFFSET, t.zqinit);
    wr(elb_reg_pkg::ELB_REG_T_ZQOPER_OFFSET, t.zqoper);
    wr(elb_reg_pkg::ELB_REG_T_CL_OFFSET, t.cl);
    wr(elb_reg_pkg::ELB_REG_T_CWL_OFFSET, t.cwl);
    wr(elb_reg_pkg::ELB_REG_T_AL_OFFSET, t.al);
    wr(elb_reg_pkg::ELB_REG_T_PL_OFFSET, t.pl);
    wr(elb_reg_pkg::ELB_REG_DFI_WRLAT_OFFSET, wl() - TPHY_WRDATA);
    wr(elb_reg_pkg::ELB_REG_DFI_WRDATA_OFFSET, TPHY_WRDATA);
    wr(elb_reg_pkg::ELB_REG_DFI_RDDATA_EN_OFFSET, rl() - 2);
    wr(elb_reg_pkg::ELB_REG_DFI_RDLAT_MAX_OFFSET, cfg.phy_rdlat + 8);
    wr(elb_reg_pkg::ELB_REG_DFI_CTRL_OFFSET,
       (32'((t.pl != 0) ? 1 : 0) << elb_reg_pkg::ELB_REG_DFI_CTRL_PARITY_EN_LSB) |
       (32'(cfg.odt_wr_map) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_WR_MAP_LSB) |
       (32'(cfg.odt_rd_map) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_RD_MAP_LSB) |
       (32'(cfg.odt_wr_delay) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_WR_DELAY_LSB) |
       (32'(cfg.odt_wr_len) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_WR_LEN_LSB) |
       (32'(cfg.odt_rd_delay) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_RD_DELAY_LSB) |
       (32'(cfg.odt_rd_len) << elb_reg_pkg::ELB_REG_DFI_CTRL_ODT_RD_LEN_LSB) |
       (32'(cfg.wr_crc) << elb_reg_pkg::ELB_REG_DFI_CTRL_WR_CRC_EN_LSB));
    // Write-CRC retry (safety monitor specification, "Write-CRC retry"): the window first, then
    // the enable.
    if (cfg.crc_retry_win != 0) begin
      wr(elb_reg_pkg::ELB_REG_CRC_WINDOW_OFFSET, cfg.crc_retry_win);
      wr(elb_reg_pkg::ELB_REG_CRC_CTRL_OFFSET, 32'h31);
    end
  endtask

  task program_mr();
    for (int r = 0; r < cfg.hw.num_ranks; r++) begin
      for (int n = 0; n < 7; n++) begin
        bit ok;
        bit [17:0] v;
        v = elb_mr_calc::mr(n, cfg.tm, ok);
        if (!ok) error($sformatf("MR%0d: timing set value without a DDR4 encoding", n));
        // Write CRC: MR2 A12 on, MR5 A10 (DM) off (elb_dv_cfg::set_wr_crc).
        if (cfg.wr_crc && n == 2) v[12] = 1'b1;
        if (cfg.wr_crc && n == 5) v[10] = 1'b0;
        if (cfg.ca_par_persist && n == 5) v[9] = 1'b1;
        wr(
            12'(elb_reg_pkg::ELB_REG_MR_OFFSET + r * elb_reg_pkg::ELB_REG_MR_STRIDE0 +
               n * elb_reg_pkg::ELB_REG_MR_STRIDE1),
            32'(v));
      end
    end
  endtask

  task program_map();
    bit [31:0] v;
    wr(elb_reg_pkg::ELB_REG_MAP_RANK_OFFSET, cfg.map_rank);
    v = (32'(cfg.map_bg[0]) << elb_reg_pkg::ELB_REG_MAP_BANK_BG0_LSB) |
        (32'(cfg.map_bg[1]) << elb_reg_pkg::ELB_REG_MAP_BANK_BG1_LSB) |
        (32'(cfg.map_ba[0]) << elb_reg_pkg::ELB_REG_MAP_BANK_BA0_LSB) |
        (32'(cfg.map_ba[1]) << elb_reg_pkg::ELB_REG_MAP_BANK_BA1_LSB);
    wr(elb_reg_pkg::ELB_REG_MAP_BANK_OFFSET, v);
    v = (32'(cfg.xor_bg_row[0]) << elb_reg_pkg::ELB_REG_MAP_XOR_BG0_ROW_LSB) |
        (32'(cfg.xor_bg_en[0]) << elb_reg_pkg::ELB_REG_MAP_XOR_BG0_EN_LSB) |
        (32'(cfg.xor_bg_row[1]) << elb_reg_pkg::ELB_REG_MAP_XOR_BG1_ROW_LSB) |
        (32'(cfg.xor_bg_en[1]) << elb_reg_pkg::ELB_REG_MAP_XOR_BG1_EN_LSB) |
        (32'(cfg.xor_ba_row[0]) << elb_reg_pkg::ELB_REG_MAP_XOR_BA0_ROW_LSB) |
        (32'(cfg.xor_ba_en[0]) << elb_reg_pkg::ELB_REG_MAP_XOR_BA0_EN_LSB) |
        (32'(cfg.xor_ba_row[1]) << elb_reg_pkg::ELB_REG_MAP_XOR_BA1_ROW_LSB) |
        (32'(cfg.xor_ba_en[1]) << elb_reg_pkg::ELB_REG_MAP_XOR_BA1_EN_LSB);
    wr(elb_reg_pkg::ELB_REG_MAP_XOR_OFFSET, v);
    wr(elb_reg_pkg::ELB_REG_MAP_CAPACITY_OFFSET, cfg.capacity_mb);
    for (int i = 0; i < 6; i++) begin
      v = (32'(cfg.map_row[3*i]) << elb_reg_pkg::ELB_REG_MAP_ROW_SEL0_LSB) |
          (32'(cfg.map_row[3*i+1]) << elb_reg_pkg::ELB_REG_MAP_ROW_SEL1_LSB) |
          (32'(cfg.map_row[3*i+2]) << elb_reg_pkg::ELB_REG_MAP_ROW_SEL2_LSB);
      wr(12'(elb_reg_pkg::ELB_REG_MAP_ROW_OFFSET + i * elb_reg_pkg::ELB_REG_MAP_ROW_STRIDE0), v);
    end
    for (int i = 0; i < 2; i++) begin
      v = (32'(cfg.map_col[4*i]) << elb_reg_pkg::ELB_REG_MAP_COL_SEL0_LSB) |
          (32'(cfg.map_col[4*i+1]) << elb_reg_pkg::ELB_REG_MAP_COL_SEL1_LSB) |
          (32'(cfg.map_col[4*i+2]) << elb_reg_pkg::ELB_REG_MAP_COL_SEL2_LSB) |
          (32'(cfg.map_col[4*i+3]) << elb_reg_pkg::ELB_REG_MAP_COL_SEL3_LSB);
      wr(12'(elb_reg_pkg::ELB_REG_MAP_COL_OFFSET + i * elb_reg_pkg::ELB_REG_MAP_COL_STRIDE0), v);
    end
  endtask

  task program_sched();
    wr(elb_reg_pkg::ELB_REG_SCHED_CTRL_OFFSET,
       (32'(cfg.pick_mode) << elb_reg_pkg::ELB_REG_SCHED_CTRL_PICK_MODE_LSB) |
       (32'(cfg.page_policy) << elb_reg_pkg::ELB_REG_SCHED_CTRL_PAGE_POLICY_LSB) |
       (32'(cfg.fwd_en) << elb_reg_pkg::ELB_REG_SCHED_CTRL_FWD_EN_LSB));
    wr(elb_reg_pkg::ELB_REG_SCHED_WM_OFFSET,
       (32'(cfg.wr_hi_wm) << elb_reg_pkg::ELB_REG_SCHED_WM_HI_LSB) |
       (32'(cfg.wr_lo_wm) << elb_reg_pkg::ELB_REG_SCHED_WM_LO_LSB));
    wr(elb_reg_pkg::ELB_REG_SCHED_PROMOTE_OFFSET, cfg.promote_cycles);
    program_maint();
  endtask

  // Refresh, ZQCS and DFI update windows (tREFI itself is in the timing set).
  task program_maint();
    wr(elb_reg_pkg::ELB_REG_REF_CTRL_OFFSET,
       (32'(cfg.ref_en) << elb_reg_pkg::ELB_REG_REF_CTRL_EN_LSB) |
       (32'(cfg.ref_postpone) << elb_reg_pkg::ELB_REG_REF_CTRL_POSTPONE_LSB) |
       (32'(cfg.ref_pullin) << elb_reg_pkg::ELB_REG_REF_CTRL_PULLIN_LSB));
    wr(elb_reg_pkg::ELB_REG_REF_PULLIN_IDLE_OFFSET, cfg.ref_pullin_idle);
    wr(elb_reg_pkg::ELB_REG_ZQCS_INTERVAL_OFFSET, cfg.zqcs_interval);
    wr(elb_reg_pkg::ELB_REG_CTRLUPD_INTERVAL_OFFSET, cfg.ctrlupd_interval);
    wr(elb_reg_pkg::ELB_REG_CTRLUPD_TIME_OFFSET,
       (32'(cfg.ctrlupd_min) << elb_reg_pkg::ELB_REG_CTRLUPD_TIME_MIN_LSB) |
       (32'(cfg.ctrlupd_max) << elb_reg_pkg::ELB_REG_CTRLUPD_TIME_MAX_LSB));
    wr(elb_reg_pkg::ELB_REG_PHYUPD_RESP_OFFSET, cfg.phyupd_resp);
  endtask

  task program_ports();
    for (int p = 0; p < cfg.num_ports; p++) begin
      int unsigned q;
      q = cfg.quota(p);
      wr(12'(elb_reg_pkg::ELB_REG_PORT_CFG_OFFSET + p * elb_reg_pkg::ELB_REG_PORT_CFG_STRIDE0),
         (32'(q) << elb_reg_pkg::ELB_REG_PORT_CFG_WR_QUOTA_LSB) |
         (32'(1) << elb_reg_pkg::ELB_REG_PORT_CFG_ARB_WEIGHT_LSB));
    end
    // AxQOS 0-3 low, 4-11 normal, 12-15 high
    wr(elb_reg_pkg::ELB_REG_QOS_CLASS_OFFSET, 32'hAA55_5500);
    wr(elb_reg_pkg::ELB_REG_RD_HP_RESERVE_OFFSET, cfg.rd_hp_reserve);
    wr(elb_reg_pkg::ELB_REG_EXCL_CTRL_OFFSET, 32'(cfg.excl_en));
  endtask

  task program_init();
    wr(elb_reg_pkg::ELB_REG_INIT_RESET_CYCLES_OFFSET, cfg.init_reset_cycles);
    wr(elb_reg_pkg::ELB_REG_INIT_CKE_CYCLES_OFFSET, cfg.init_cke_cycles);
    wr(elb_reg_pkg::ELB_REG_INIT_CFG_OFFSET,
       (32'((1 << cfg.hw.num_ranks) - 1) << elb_reg_pkg::ELB_REG_INIT_CFG_RANK_EN_LSB) |
       (32'(cfg.taps_zero || cfg.fast_boot) << elb_reg_pkg::ELB_REG_INIT_CFG_SKIP_TRAINING_LSB) |
       (32'(cfg.ecc_en) << elb_reg_pkg::ELB_REG_INIT_CFG_ECC_EN_LSB));
    wr(elb_reg_pkg::ELB_REG_TRAIN_CTRL_OFFSET,
       (32'(1) << elb_reg_pkg::ELB_REG_TRAIN_CTRL_WRLVL_EN_LSB) |
       (32'(1) << elb_reg_pkg::ELB_REG_TRAIN_CTRL_RDGATE_EN_LSB) |
       (32'(1) << elb_reg_pkg::ELB_REG_TRAIN_CTRL_RDEYE_EN_LSB));
    wr(elb_reg_pkg::ELB_REG_IRQ_ENABLE_OFFSET,
       32'(1) << elb_reg_pkg::ELB_REG_IRQ_ENABLE_TRAIN_DONE_LSB);
  endtask

  // Fast boot: the stored taps into TRAIN_TAP[l][r] of every populated rank and lane, before
  // INIT_CTRL.START (the skipped steps leave them as programmed).
  task stored_taps();
    for (int unsigned r = 0; r < cfg.hw.num_ranks; r++)
      for (int unsigned l = 0; l < elb_pkg::num_lanes(cfg.hw); l++) begin
        bit [31:0] v;
        v = (32'(cfg.stored_tap(r, l, 0)) << elb_reg_pkg::ELB_REG_TRAIN_TAP_WRLVL_LSB) |
            (32'(cfg.stored_tap(r, l, 1)) << elb_reg_pkg::ELB_REG_TRAIN_TAP_RDGATE_LSB) |
            (32'(cfg.stored_tap(r, l, 2)) << elb_reg_pkg::ELB_REG_TRAIN_TAP_RDEYE_LSB);
        tap_prog[r][l] = v;
        wr(tap_off(r, l), v);
      end
  endtask

  static function bit [11:0] tap_off(int unsigned r, int unsigned l);
    return 12'(elb_reg_pkg::ELB_REG_TRAIN_TAP_OFFSET + l * elb_reg_pkg::ELB_REG_TRAIN_TAP_STRIDE0 +
               r * elb_reg_pkg::ELB_REG_TRAIN_TAP_STRIDE1);
  endfunction

  static function bit [11:0] eye_off(int unsigned r, int unsigned l);
    return 12'(elb_reg_pkg::ELB_REG_TRAIN_EYE_OFFSET + l * elb_reg_pkg::ELB_REG_TRAIN_EYE_STRIDE0 +
               r * elb_reg_pkg::ELB_REG_TRAIN_EYE_STRIDE1);
  endfunction

  // ---- Training ----
  // Trained taps of byte lane l of rank r from TRAIN_TAP[l][r].
  static function int field(bit [31:0] v, int unsigned lsb, int unsigned w);
    return int'((v >> lsb) & ((32'(1) << w) - 1));
  endfunction

  task read_taps(int unsigned r, int unsigned l, output int wl, output int gate, output int eye);
    bit [31:0] v;
    rd(
        12'(elb_reg_pkg::ELB_REG_TRAIN_TAP_OFFSET + l * elb_reg_pkg::ELB_REG_TRAIN_TAP_STRIDE0 +
           r * elb_reg_pkg::ELB_REG_TRAIN_TAP_STRIDE1),
        v);
    wl = field(v, elb_reg_pkg::ELB_REG_TRAIN_TAP_WRLVL_LSB, elb_reg_pkg::ELB_REG_TRAIN_TAP_WRLVL_W);
    gate = field(v, elb_reg_pkg::ELB_REG_TRAIN_TAP_RDGATE_LSB,
                 elb_reg_pkg::ELB_REG_TRAIN_TAP_RDGATE_W);
    eye =
        field(v, elb_reg_pkg::ELB_REG_TRAIN_TAP_RDEYE_LSB, elb_reg_pkg::ELB_REG_TRAIN_TAP_RDEYE_W);
  endtask

  // TRAIN_STATUS.STEP values and fields.
  localparam int unsigned TRAIN_STEP_IDLE = 0;
  localparam int unsigned TRAIN_STEP_PASS = 4;
  localparam int unsigned TRAIN_STEP_FAIL = 5;

  static function int train_step(bit [31:0] st);
    return field(st, elb_reg_pkg::ELB_REG_TRAIN_STATUS_STEP_LSB,
                 elb_reg_pkg::ELB_REG_TRAIN_STATUS_STEP_W);
  endfunction

  // Failing lanes of step k (0 write leveling, 1 read gate, 2 read eye): ERROR_LANES when the
  // step's fail flag names step k, else none.
  static function int train_err_lanes(bit [31:0] st, int unsigned k);
    int unsigned fail_lsb;
    case (k)
      0: fail_lsb = elb_reg_pkg::ELB_REG_TRAIN_STATUS_WRLVL_FAIL_LSB;
      1: fail_lsb = elb_reg_pkg::ELB_REG_TRAIN_STATUS_RDGATE_FAIL_LSB;
      default: fail_lsb = elb_reg_pkg::ELB_REG_TRAIN_STATUS_RDEYE_FAIL_LSB;
    endcase
    if (!st[fail_lsb]) return 0;
    return field(
        st,
        elb_reg_pkg::ELB_REG_TRAIN_STATUS_ERROR_LANES_LSB,
        elb_reg_pkg::ELB_REG_TRAIN_STATUS_ERROR_LANES_W
    );
  endfunction

  // Every error field: the failing lanes, the step fail flags, the timeout and alert flags (not
  // the step, the rank or the repeat count).
  static function bit [31:0] train_errors(bit [31:0] st);
    bit [31:0] m;
    m = 32'((1 << elb_reg_pkg::ELB_REG_TRAIN_STATUS_ERROR_LANES_W) - 1) <<
        elb_reg_pkg::ELB_REG_TRAIN_STATUS_ERROR_LANES_LSB;
    m[elb_reg_pkg::ELB_REG_TRAIN_STATUS_WRLVL_FAIL_LSB] = 1'b1;
    m[elb_reg_pkg::ELB_REG_TRAIN_STATUS_RDGATE_FAIL_LSB] = 1'b1;
    m[elb_reg_pkg::ELB_REG_TRAIN_STATUS_RDEYE_FAIL_LSB] = 1'b1;
    m[elb_reg_pkg::ELB_REG_TRAIN_STATUS_TIMEOUT_LSB] = 1'b1;
    m[elb_reg_pkg::ELB_REG_TRAIN_STATUS_ALERT_LSB] = 1'b1;
    return st & m;
  endfunction

  static function int train_rank(bit [31:0] st);
    return field(st, elb_reg_pkg::ELB_REG_TRAIN_STATUS_RANK_LSB,
                 elb_reg_pkg::ELB_REG_TRAIN_STATUS_RANK_W);
  endfunction

  static function int train_repeats(bit [31:0] st);
    return field(
        st,
        elb_reg_pkg::ELB_REG_TRAIN_STATUS_REPEATS_LSB,
        elb_reg_pkg::ELB_REG_TRAIN_STATUS_REPEATS_W
    );
  endfunction

  static function bit within_one(int a, int b);
    return (a - b <= 1) && (b - a <= 1);
  endfunction

  // Every lane's trained taps of every populated rank within one tap of the PHY model's true
  // W, G and E of that rank, and (when trained) the eye edges of the rank's last sweep
  // (TRAIN_EYE[l][r]) within one tap of E - H and E + H; returns the number of lanes (of all
  // ranks) that pass (each other lane one error line).
  task check_taps(output int unsigned n_ok);
    n_ok = 0;
    for (int unsigned r = 0; r < cfg.hw.num_ranks; r++)
      for (int unsigned l = 0; l < elb_pkg::num_lanes(cfg.hw); l++) begin
        int wl, gate, eye, first, last;
        bit [31:0] v;
        bit ok;
        read_taps(r, l, wl, gate, eye);
        rd(
            12'(elb_reg_pkg::ELB_REG_TRAIN_EYE_OFFSET + l * elb_reg_pkg::ELB_REG_TRAIN_EYE_STRIDE0 +
             r * elb_reg_pkg::ELB_REG_TRAIN_EYE_STRIDE1),
            v);
        first = field(v, elb_reg_pkg::ELB_REG_TRAIN_EYE_FIRST_LSB,
                      elb_reg_pkg::ELB_REG_TRAIN_EYE_FIRST_W);
        last = field(v, elb_reg_pkg::ELB_REG_TRAIN_EYE_LAST_LSB,
                     elb_reg_pkg::ELB_REG_TRAIN_EYE_LAST_W);
        ok = within_one(wl, cfg.lane_w[r][l]);
        ok &= within_one(gate, cfg.lane_g[r][l]);
        ok &= within_one(eye, cfg.lane_e[r][l]);
        if (!cfg.taps_zero) begin
          ok &= within_one(first, cfg.lane_e[r][l] - cfg.lane_h[r][l]);
          ok &= within_one(last, cfg.lane_e[r][l] + cfg.lane_h[r][l]);
        end
        if (ok) begin
          n_ok++;
          continue;
        end
        error($sformatf(
              "rank %0d lane %0d trained taps write %0d, gate %0d, eye %0d (edges %0d, %0d); %s",
              r,
              l,
              wl,
              gate,
              eye,
              first,
              last,
              $sformatf(
                  "true W %0d, G %0d, E %0d, H %0d",
                  cfg.lane_w[r][l],
                  cfg.lane_g[r][l],
                  cfg.lane_e[r][l],
                  cfg.lane_h[r][l]
              )
              ));
      end
  endtask

  // After training-done: TRAIN_STATUS at step pass (idle when skipped) without a failed lane or
  // timeout, no init fault, and with training built the taps.
  task check_training();
    bit [31:0] st;
    int unsigned n_ok;
    int step;
    if (cfg.fast_boot) begin
      check_fast_boot();
      return;
    end
    rd(elb_reg_pkg::ELB_REG_TRAIN_STATUS_OFFSET, st);
    step = train_step(st);
    if (train_errors(st) != 0 || step != (cfg.taps_zero ? TRAIN_STEP_IDLE : TRAIN_STEP_PASS)) begin
      error($sformatf(
            "TRAIN_STATUS %08h after training done: step %0d, error fields %08h",
            st,
            step,
            train_errors(
                st
            )
            ));
    end
    rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    if (st[elb_reg_pkg::ELB_REG_FAULT_STATUS_INIT_LSB])
      error($sformatf("FAULT_STATUS %08h after training done: INIT set", st));
    if (!cfg.train_built) return;
    check_taps(n_ok);
    $display(
        "[fw] trained taps of %0d of %0d lanes (%0d rank(s)) within one tap of the true delays",
        n_ok, elb_pkg::num_lanes(cfg.hw) * cfg.hw.num_ranks, cfg.hw.num_ranks);
  endtask

  // After the training-done interrupt of a fast boot (register specification, "Training"; init
  // unit specification, "Training sequencer", status): TRAIN_STATUS 0 (STEP idle, as skipped;
  // no error field, RANK 0 and REPEATS 0 as cleared at the start), no init fault, every
  // populated rank's TRAIN_TAP reads the value written before the start (a skipped step leaves
  // its field as programmed) and TRAIN_EYE reads 0 (cleared at the start, no sweep ran).
  task check_fast_boot();
    bit [31:0] st;
    int unsigned n_ok;
    rd(elb_reg_pkg::ELB_REG_TRAIN_STATUS_OFFSET, st);
    if (st != 0)
      error($sformatf(
            "TRAIN_STATUS %08h after a bring-up without training: step %0d, error fields %08h",
            st,
            train_step(
                st
            ),
            train_errors(
                st
            )
            ));
    rd(elb_reg_pkg::ELB_REG_FAULT_STATUS_OFFSET, st);
    if (st[elb_reg_pkg::ELB_REG_FAULT_STATUS_INIT_LSB])
      error($sformatf("FAULT_STATUS %08h after training done: INIT set", st));
    n_ok = 0;
    for (int unsigned r = 0; r < cfg.hw.num_ranks; r++)
      for (int unsigned l = 0; l < elb_pkg::num_lanes(cfg.hw); l++) begin
        bit [31:0] v;
        bit [31:0] e;
        rd(tap_off(r, l), v);
        rd(eye_off(r, l), e);
        if (v == tap_prog[r][l] && e == 0) begin
          n_ok++;
          continue;
        end
        error($sformatf(
              "rank %0d lane %0d after a start without training: TRAIN_TAP %08h, %s %08h, %s %08h",
              r,
              l,
              v,
              "programmed",
              tap_prog[r][l],
              "TRAIN_EYE",
              e
              ));
      end
    $display("[fw] fast boot: TRAIN_TAP of %0d of %0d lanes (%0d rank(s)) %s", n_ok,
             elb_pkg::num_lanes(cfg.hw) * cfg.hw.num_ranks, cfg.hw.num_ranks,
             "read back as programmed, TRAIN_EYE 0");
  endtask

  // Waits for the irq pin with TRAIN_DONE pending, then clears it. ok = 0 on a time-out.
  task wait_train_done(output bit ok);
    bit [31:0] st;
    int unsigned n;
    ok = 0;
    n  = 0;
    while (n < init_timeout) begin
      @(posedge vif.core_clk);
      n++;
      if (vif.irq) break;
    end
    if (!vif.irq) begin
      error($sformatf(
            "no training-done interrupt within %0d core cycles of init start", init_timeout));
      return;
    end
    t_irq = vif.core_cycle;
    cfg.prof_on = 0;
    rd(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET, st);
    if (!st[elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB]) begin
      error($sformatf("irq raised with IRQ_STATUS %08h: TRAIN_DONE not set", st));
      return;
    end
    // done_o rises with train_done_o, so INIT_DONE is set too (not enabled, not cleared here).
    if (!st[elb_reg_pkg::ELB_REG_IRQ_STATUS_INIT_DONE_LSB])
      error($sformatf("irq raised with IRQ_STATUS %08h: INIT_DONE not set", st));
    wr(elb_reg_pkg::ELB_REG_IRQ_STATUS_OFFSET,
       32'(1) << elb_reg_pkg::ELB_REG_IRQ_STATUS_TRAIN_DONE_LSB);
    rd(elb_reg_pkg::ELB_REG_STATUS_OFFSET, st);
    if (!st[elb_reg_pkg::ELB_REG_STATUS_INIT_DONE_LSB] ||
        !st[elb_reg_pkg::ELB_REG_STATUS_TRAIN_DONE_LSB] ||
        st[elb_reg_pkg::ELB_REG_STATUS_INIT_BUSY_LSB])
      error($sformatf(
            "STATUS %08h after training done: INIT_DONE or TRAIN_DONE clear or INIT_BUSY set", st));
    repeat (16) @(posedge vif.core_clk);
    if (vif.irq) error("irq still high after IRQ_STATUS.TRAIN_DONE was cleared");
    check_training();
    ok = 1;
  endtask

  task enable_ports(bit [7:0] mask);
    wr(elb_reg_pkg::ELB_REG_PORT_EN_OFFSET, 32'(mask));
  endtask

  // The whole bring-up in the required order; ports = mask of ports to enable.
  task bring_up(bit [7:0] ports, output bit ok);
    bit [31:0] id;
    longint unsigned t0;
    t0 = vif.core_cycle;
    rd(elb_reg_pkg::ELB_REG_ID_OFFSET, id);
    if (id[31:16] != 16'hEDDC) error($sformatf("ID register reads %08h", id));
    cfg.apply_plusargs();
    // 1. timing and mode registers, with the rest of the static configuration
    program_timing();
    program_mr();
    program_map();
    program_sched();
    program_ports();
    program_init();
    if (cfg.fast_boot) stored_taps();
    // 2. start initialization (applies the shadowed timing set)
    start_init();
    // 3. training-done interrupt
    wait_train_done(ok);
    // 4. enable the ports
    if (ok) enable_ports(ports);
    $display("[fw] bring-up %s after %0d core cycles (%0d APB accesses), %s", str_if(
             ok, "done", "FAILED"), vif.core_cycle - t0, apb.n_access, str_if(
             cfg.fast_boot, "fast boot", "full training"));
    if (ok) profile(t0);
    ok = ok && (n_err == 0);
  endtask

  // INIT_CTRL.START, with the bring-up profile armed.
  task start_init();
    cfg.prof_mrs = 0;
    cfg.prof_zqcl_first = 0;
    cfg.prof_zqcl_last = 0;
    cfg.prof_bist_start = 0;
    cfg.prof_bist_done = 0;
    cfg.prof_train_mrs = 0;
    cfg.prof_on = 1;
    wr(elb_reg_pkg::ELB_REG_INIT_CTRL_OFFSET, 32'(1) << elb_reg_pkg::ELB_REG_INIT_CTRL_START_LSB);
    t_init_start = vif.core_cycle;
  endtask

  // Where the core cycles of the bring-up from t0 went: register programming up to the start,
  // power-up (DFI initialization, RESET_n, CKE, tXPR) to the first MRS, the MRS commands to the
  // first ZQCL, the ZQCL commands, the ECC self-test, the waits between (tZQinit after the last
  // ZQCL, overlapping the self-test, and the hand-overs), training from its first MRS to the
  // interrupt (0 when skipped), and the checks after the interrupt with the port enable. From
  // the DFI pins and the self-test's start and done, recorded by the testbench top; no register
  // access (the bring-up's APB sequence is the same with or without it).
  task profile(longint unsigned t0);
    longint unsigned t_end;
    longint pu;
    longint mrs;
    longint zq;
    longint bist;
    longint train;
    longint rest;
    t_end = vif.core_cycle;
    if (cfg.prof_mrs == 0 || cfg.prof_zqcl_last == 0) begin
      $display("[fw] bring-up profile: no MRS or ZQCL seen on the DFI pins");
      return;
    end
    pu   = longint'(cfg.prof_mrs) - longint'(t_init_start);
    mrs  = longint'(cfg.prof_zqcl_first) - longint'(cfg.prof_mrs);
    zq   = longint'(cfg.prof_zqcl_last) - longint'(cfg.prof_zqcl_first) + 1;
    bist = 0;
    if (cfg.prof_bist_done != 0)
      bist = longint'(cfg.prof_bist_done) - longint'(cfg.prof_bist_start) + 1;
    train = 0;
    if (cfg.prof_train_mrs != 0) train = longint'(t_irq) - longint'(cfg.prof_train_mrs);
    rest = longint'(t_irq) - longint'(cfg.prof_zqcl_last) - 1 - bist - train;
    $display("[fw] bring-up profile (core cycles): %s %0d, %s %0d, MRS %0d, ZQCL %0d, %s %0d, %s",
             "registers", t_init_start - t0, "power-up", pu, mrs, zq, "ECC self-test", bist,
             $sformatf("other waits %0d, training %0d, checks and port enable %0d; total %0d",
                       rest, train, t_end - t_irq, t_end - t0));
  endtask
endclass
