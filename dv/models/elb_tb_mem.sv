// elb_tb_mem: testbench memory side of Elbe-DDRC: a DFI PHY model and one DDR4 device model per
// rank with a timing checker (testbench only). Each core cycle carries CFG.dfi_ratio DRAM clocks;
// phase p is DRAM clock p of the cycle, and position = cycle * ratio + phase counts nCK.
// Command path: the DFI command of every phase reaches the devices cmd_delay nCK later (default
// 0; the PHY delays commands, write data and read data alike, so DFI relations do not change).
// Write path: dfi_wrdata_en must start at WR + WL - tphy_wrdata (WL from the MRs, tphy_wrdata
// default 2 nCK); dfi_wrdata is taken tphy_wrdata after each wrdata_en phase and written by the
// device at WL. Read path: dfi_rddata_en must start at RD + RL - rden_gap (default 2 nCK, the
// trddata_en the PHY expects); the rddata_en phase RD + RL - rden_gap + w returns word w of that
// burst on dfi_rddata_valid phy_rdlat core cycles later (default 2) plus rd_phase phases.
// Handshakes: dfi_init_start -> dfi_init_complete after init_delay cycles; dfi_ctrlupd_ack after
// 2 cycles for 4 cycles; dfi_phyupd_req only from request_phyupd(); dfi_lp_ack 4 cycles after a
// low-power request. CA parity is checked once MR5 enables it; a parity error (wrong or injected)
// drives dfi_alert_n low cmd_delay + PL + tPAR_ALERT_ON after the command for tPAR_ALERT_PW.
// Training: one delay set per rank (true delays per rank and lane, set_lane_delay, and the
// controller's taps per rank and lane); the set of a command's rank, by its chip select, acts on
// its data: the write taps on a WR burst, the gate and eye taps on a RD burst (MPR reads
// included), and a write-leveling strobe uses the set of the rank in write-leveling mode (MR1
// A7). Write leveling, gate and eye training are answered from those sets; with
// set_tap_check(1) a lane whose taps are off for the command's rank corrupts its data; MRS
// values are checked against the programmed registers (set_mr_prog) but for the training mode
// bits.
// Fault-detector hooks: acknowledges withheld or held, dfi_init_complete delayed, a read burst
// dropped (drop_rd_burst, or the next read of a granule: drop_rd_gran), or every read burst
// taken in a window of core cycles (drop_rd_window).
// Write CRC (MR2 A12): a write burst is 10 UI, dfi_wrdata_en and data for 5 nCK; the device
// checks every executed burst's CRC per byte lane, stores its data as received and answers a
// mismatch with ALERT_n low tCRC_ALERT (3 to 13 ns) after the burst for tCRC_ALERT_PW (6 to 10
// nCK), both drawn per error from the run's seed. The PHY model inverts bits of chosen write
// bursts on the wire (by count, rate or address: inject_wr_err*, plusargs +PHY_WR_ERR_*), and
// drives ALERT_n glitches shorter than a CRC pulse on request (alert_glitch).
// Violations print "ELB_TB_ERROR: <rule>: <details>"; +MEM_REFRESH_CHECK_OFF turns the rule
// refresh_interval off for the run. Rules, functions and what is modelled: dv/models/README.rst.
module elb_tb_mem #(
    parameter string CFG_NAME = "vision_main",
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::elb_cfg_by_name(CFG_NAME)
) (
    input logic clk,
    input logic rst_n,
    // DFI command interface
    input logic [CFG.dfi_ratio-1:0][elb_pkg::ELB_DFI_ADDR_W-1:0] dfi_address,
    input logic [CFG.dfi_ratio-1:0][elb_pkg::ba_w(CFG)-1:0] dfi_bank,
    input logic [CFG.dfi_ratio-1:0][elb_pkg::bg_w(CFG)-1:0] dfi_bg,
    input logic [CFG.dfi_ratio-1:0] dfi_act_n,
    input logic [CFG.dfi_ratio-1:0] dfi_ras_n,
    input logic [CFG.dfi_ratio-1:0] dfi_cas_n,
    input logic [CFG.dfi_ratio-1:0] dfi_we_n,
    input logic [CFG.dfi_ratio-1:0][CFG.num_ranks-1:0] dfi_cs_n,
    input logic [CFG.dfi_ratio-1:0][CFG.num_ranks-1:0] dfi_cke,
    input logic [CFG.dfi_ratio-1:0][CFG.num_ranks-1:0] dfi_odt,
    input logic [CFG.dfi_ratio-1:0] dfi_reset_n,
    input logic [CFG.dfi_ratio-1:0] dfi_parity_in,
    output logic [CFG.dfi_ratio-1:0] dfi_alert_n,
    // DFI write data
    input logic [CFG.dfi_ratio-1:0][elb_pkg::dfi_data_w(CFG)-1:0] dfi_wrdata,
    input logic [CFG.dfi_ratio-1:0] dfi_wrdata_en,
    input logic [CFG.dfi_ratio-1:0][elb_pkg::dfi_mask_w(CFG)-1:0] dfi_wrdata_mask,
    // DFI read data
    input logic [CFG.dfi_ratio-1:0] dfi_rddata_en,
    output logic [CFG.dfi_ratio-1:0][elb_pkg::dfi_data_w(CFG)-1:0] dfi_rddata,
    output logic [CFG.dfi_ratio-1:0] dfi_rddata_valid,
    // DFI update
    input logic dfi_ctrlupd_req,
    output logic dfi_ctrlupd_ack,
    output logic dfi_phyupd_req,
    output logic [1:0] dfi_phyupd_type,
    input logic dfi_phyupd_ack,
    // DFI low power
    input logic dfi_lp_ctrl_req,
    input logic dfi_lp_data_req,
    input logic [3:0] dfi_lp_wakeup,
    output logic dfi_lp_ack,
    // DFI status
    input logic dfi_init_start,
    output logic dfi_init_complete,
    input logic [CFG.num_ranks-1:0] dfi_dram_clk_disable,
    // DFI training per byte lane, PHY delay taps per rank and byte lane
    input logic [elb_pkg::num_lanes(CFG)-1:0] dfi_wrlvl_en,
    input logic [elb_pkg::num_lanes(CFG)-1:0] dfi_wrlvl_strobe,
    output logic [elb_pkg::num_lanes(CFG)-1:0] dfi_wrlvl_resp,
    input logic [elb_pkg::num_lanes(CFG)-1:0] dfi_rdlvl_gate_en,
    input logic [elb_pkg::num_lanes(CFG)-1:0] dfi_rdlvl_en,
    input logic [CFG.num_ranks-1:0][elb_pkg::num_lanes(
CFG
)-1:0][elb_pkg::ELB_TAP_W-1:0] phy_wrlvl_delay,
    input logic [CFG.num_ranks-1:0][elb_pkg::num_lanes(
CFG
)-1:0][elb_pkg::ELB_TAP_W-1:0] phy_rdgate_delay,
    input logic [CFG.num_ranks-1:0][elb_pkg::num_lanes(
CFG
)-1:0][elb_pkg::ELB_TAP_W-1:0] phy_rdeye_delay
);
  import elb_ddr4_pkg::*;

  localparam int unsigned NPH = CFG.dfi_ratio;
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned BEAT_W = elb_pkg::beat_w(CFG);
  localparam int unsigned NL = elb_pkg::num_lanes(CFG);
  localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG);
  localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG);
  localparam int unsigned TAP_W = elb_pkg::ELB_TAP_W;
  // Write leveling: the response is valid T_WLRESP core cycles after the strobe; the DRAM
  // needs tWLMRD after the MRS that enters write-leveling mode.
  localparam int unsigned T_WLRESP = 16;
  localparam int unsigned T_WLMRD = 40;

  typedef logic [DFI_DW-1:0] word_t;
  typedef logic [DFI_MW-1:0] wmask_t;
  typedef logic [elb_pkg::ELB_MAX_LANES-1:0] lane_mask_t;

  // ------------------------------------------------------------------------------------------
  // Public statistics (read by the performance monitor every core cycle)
  // ------------------------------------------------------------------------------------------
  int n_act = 0;
  int n_pre = 0;
  int n_rd = 0;
  int n_wr = 0;
  int n_ref = 0;
  // Per rank: REFs executed, and the refresh debt of the device's interval rule at the last nCK
  // (REFs due minus REFs issued since the rule's start; negative: pulled in).
  int n_ref_rk[NR];
  int ref_debt_rk[NR];
  int ref_debt_last[NR];  // the debt just before the rank's last REF
  // DQ carries a burst in this core cycle / the DFI read-data slot is used in this core cycle.
  // Both sample phase 0 of the cycle, so that a 4-nCK burst counts 4 / ratio cycles whatever
  // its phase (exact utilization from one bit per cycle).
  logic dq_busy = 1'b0;
  logic rd_slot_busy = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Model settings (functions below)
  // ------------------------------------------------------------------------------------------
  elb_tb_timing_pkg::elb_tb_timing_t tm = elb_tb_timing_pkg::timing_by_cfg(CFG_NAME);
  int unsigned phy_rdlat = 2;  // rddata_en -> rddata_valid, core cycles
  int unsigned rd_phase = 0;  // extra phases on the read return
  int unsigned tphy_wrdata = 2;  // wrdata_en -> wrdata, nCK
  int unsigned rden_gap = 2;  // RL - trddata_en, nCK
  int unsigned cmd_delay = 0;  // DFI -> device pins, nCK
  int unsigned init_delay = 10;  // dfi_init_start -> dfi_init_complete, core cycles
  bit ctrlupd_ack_en = 1'b1;
  int unsigned ctrlupd_ack_delay = 2;
  int unsigned ctrlupd_ack_hold = 4;
  // The acknowledge is held past tctrlupd_max on purpose (fault-detector tests): the DFI
  // assertion on the request's fall is then off.
  logic phy_ctrlupd_overlong = 1'b0;
  // dfi_init_complete is withheld past the controller's init timeout on purpose: the DFI
  // assertion on the fall of dfi_init_start is then off.
  logic phy_init_overlong = 1'b0;
  int unsigned phyupd_resp = 1024;  // bound on dfi_phyupd_ack after dfi_phyupd_req, core cycles
  bit lp_accept = 1'b1;
  int unsigned lp_ack_delay = 4;
  int unsigned lp_release = 0;  // cycles dfi_lp_ack stays high after both requests fell
  int alert_extra = -1;  // nCK beyond PL to ALERT_n low; -1: ceil(6 ns / tCK)
  int alert_pw = -1;  // ALERT_n low time, nCK; -1: by speed (elb_ddr4_alert_pw)
  // CA parity ALERT_n low time drawn per error in [par_pw_min, par_pw_max] nCK from the model's
  // generator; -1: the fixed alert_pw above.
  int par_pw_min = -1;
  int par_pw_max = -1;
  // Write CRC alert (tCRC_ALERT, tCRC_ALERT_PW): delay after the burst and pulse width, nCK,
  // drawn per error in [min, max]; -1: the standard's range (ceil(3 ns), floor(13 ns); 6, 10).
  int crc_delay_min = -1;
  int crc_delay_max = -1;
  int crc_pw_min = -1;
  int crc_pw_max = -1;
  bit refresh_check_off = 1'b0;  // +MEM_REFRESH_CHECK_OFF
  elb_phy_lanes lanes[NR];  // per rank: true delays and tap delay lines per byte lane
  logic [17:0] mr_prog[NR][7];  // programmed MR register values (set_mr_prog)
  bit mr_prog_set[NR][7];

  // ------------------------------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------------------------------
  elb_ddr4_report rep;
  elb_ddr4_bus bus;
  elb_ddr4_rank rk[NR];
  longint cyc = 0;  // core cycle whose DFI inputs are sampled at this edge
  bit cke_prev[NR];
  longint cmd_count = 0;  // DFI command phases (any CS_n low) since the start
  longint inj_q[$];  // command numbers to treat as CA parity errors
  longint inj_cyc_q[$];  // core cycle of each injected parity error that took effect
  // inject_parity_rd: CA parity error on the next RD or RDA to a rank, bank group, bank and
  // granule column (A9..A3), key drop_gran_key with row 0
  bit inj_rd_q[longint];
  int unsigned n_inject = 0;
  int unsigned n_inject_lost = 0;
  int unsigned exp_wren[longint];  // wrdata_en expected at a position (per WR)
  int unsigned exp_rden[longint];  // rddata_en expected at a position (per RD)
  bit cap_at[longint];  // write data to take at a position
  word_t dq_word[longint];  // write words on DQ, by position
  wmask_t dq_mask[longint];
  elb_ddr4_burst wr_q[$];  // write bursts collecting their words
  word_t rd_at[longint];  // read words of the devices, by the rddata_en position that fetches them
  string inj_kind_q[$];  // command kinds ("ACT", "RD", ..., "any") to treat as CA parity errors
  int unsigned inj_left_q[$];  // commands of that kind still to pass before the errant one
  int inj_rank_q[$];  // counted only with this rank's CS_n low (-1: any rank)
  bit inj_chk_q[$];  // counted only where the device checks parity (checking on, no alert)
  word_t ret[longint];  // words to return on dfi_rddata, by position
  bit dq_map[longint];  // positions with a burst on DQ
  bit init_start_q = 1'b0;
  int unsigned init_cnt = 0;
  int unsigned ctrlupd_cnt = 0;
  bit ctrlupd_done = 1'b0;
  int unsigned phyupd_state = 0;  // 0 idle, 1 requesting, 2 acknowledged, 3 waiting ack low
  int unsigned phyupd_cnt = 0;
  int unsigned phyupd_hold = 0;
  bit phyupd_late = 1'b0;
  bit phyupd_ack_q = 1'b0;
  int unsigned lp_cnt = 0;
  int unsigned lp_rel_cnt = 0;
  bit clk_off_bad_q[NR];
  int unsigned wl_cnt[NL];
  bit wl_val[NL];
  bit rd_mpr[longint];  // read words that come from an MPR read, by rddata_en position
  int unsigned rd_rank[longint];  // rank of the RD of each read word, by rddata_en position
  bit rd_ign[longint];  // read words of a RD the devices ignored, by rddata_en position
  int unsigned wl_rank = 0;  // rank in write-leveling mode at the last strobe
  int unsigned n_wl_strobe_rk[NR] = '{default: 0};  // strobes per rank in write-leveling mode
  int unsigned n_mpr_rk[NR] = '{default: 0};  // MPR read words per rank
  // Training statistics
  int unsigned n_wl_strobe = 0;  // write-leveling strobes (all lanes of a cycle count once)
  int unsigned n_wl_mode_strobe = 0;  // ... with a rank in write-leveling mode
  int unsigned n_mpr_rd = 0;  // read words of MPR reads
  int unsigned n_gate_rd = 0;  // read words with a lane in gate-training mode
  int unsigned n_eye_rd = 0;  // read words with a lane in eye-training mode
  int unsigned n_tap_corrupt_wr = 0;  // write bursts stored corrupted by a lane's write tap
  int unsigned n_tap_corrupt_rd = 0;  // read words returned corrupted by a lane's read taps
  int unsigned n_rd_words = 0;
  int unsigned n_wr_bursts = 0;
  int unsigned n_ret_collide = 0;
  int unsigned n_rd_overlap = 0;
  // Dropped read bursts (drop_rd_burst): numbers of the read bursts to drop, counted from the
  // first read the devices return; positions whose word is not returned; the core cycle of the
  // first rddata_en phase of each dropped burst (for the tests' latency checks).
  longint n_rd_bursts = 0;
  bit drop_rd[longint];
  bit drop_at[longint];
  int unsigned n_rd_dropped = 0;
  longint drop_cyc_q[$];
  // drop_rd_gran: granules (rank, bank group, bank, row, column / 8) whose next read burst is
  // dropped as by drop_rd_burst
  int unsigned drop_rd_gran_q[longint];  // value: core cycles of further reads dropped
  longint drop_all_until = -1;  // every read burst taken up to this core cycle is dropped
  // Write CRC: bit errors the PHY injects into write bursts on the wire. A burst is chosen when
  // it is one of the inj_wr_count bursts after the next inj_wr_skip, by rate (inj_wr_rate per
  // 10,000 bursts), or by its address (rank, bank group, bank, row, column in inj_wr_addr[]);
  // each chosen burst gets inj_wr_bits inverted bits at distinct positions in UI 0 to 8
  // (inj_wr_ui 0), UI 0 to 7 only (1: the stored data is corrupted) or UI 8 only (2: the CRC).
  int unsigned inj_wr_skip = 0;
  int unsigned inj_wr_count = 0;
  int unsigned inj_wr_rate = 0;
  int unsigned inj_wr_bits = 1;
  int unsigned inj_wr_ui = 0;
  bit inj_wr_addr[longint];
  int unsigned rng_state = 1;  // the model's own generator (alert timing, injection draws)
  int unsigned n_wr_crc = 0;  // executed write bursts checked with CRC on
  int unsigned n_wr_inj = 0;  // write bursts the PHY corrupted
  int unsigned n_wr_inj_crc_off = 0;  // ... while CRC was off (nothing detects them)
  int unsigned n_wr_inj_missed = 0;  // ... with CRC on but a matching CRC (multi-bit aliasing)
  int unsigned n_crc_mismatch = 0;  // CRC mismatches, all causes
  int unsigned n_crc_unexpected = 0;  // CRC mismatches of bursts the PHY did not corrupt
  // ALERT_n as the PHY drives it: glitches (device times, exclusive end) and the low runs seen
  // on DFI with their width in nCK and what caused them (1 CRC, 2 CA parity, 4 glitch; 8 a CRC
  // and a parity pulse low in the same nCK), for the tests and the coverage.
  longint glitch_lo[$];
  longint glitch_hi[$];
  int unsigned alert_run = 0;
  int unsigned alert_run_why = 0;
  int unsigned alert_run_w_q[$];
  int unsigned alert_run_why_q[$];
  int unsigned cov_alert_w_q[$];  // the same runs for the coverage (taken by the testbench top)
  int unsigned cov_alert_why_q[$];
  // Write bursts on DQ (for the coverage, taken by the testbench top): the DFI phase of the
  // first dfi_wrdata_en, CRC on, and the nCK from the previous write burst's start (0 for the
  // first).
  longint wr_start_last = -1;
  int unsigned wr_start_ph_q[$];
  bit wr_start_crc_q[$];
  int unsigned wr_start_gap_q[$];
  // Write CRC retry, as the devices see it (independent of the design): every executed write
  // burst with CRC on is kept, with the data the controller sent (before the PHY's bit errors),
  // in a history of the last CRC_HIST bursts. A CRC mismatch opens a retry group whose
  // candidates are the history up to the failed burst; a later executed write equal in granule,
  // column and sent data to a candidate not yet matched is a re-sent write. The group closes,
  // and its length (re-sent writes) is recorded, when a write that matches no candidate follows
  // a match, or when the next mismatch opens a new group. A failed burst is repaired when a later
  // executed write to its granule carries the data it was sent with, superseded when a later
  // write carries other data; reads of its granule before that are held-read candidates (the
  // device returns the corrupted data), and the first read after the repair of a granule that
  // had one is the re-issued read.
  localparam int unsigned CRC_HIST = 64;
  typedef struct {
    longint key;  // granule (elb_ddr4_key with column bits 2..0 zero)
    int unsigned col;
    elb_ddr4_beat_t sent[ELB_DDR4_BURST_BEATS];
    bit matched;
  } crc_wr_rec_t;
  typedef struct {
    longint key;
    int unsigned col;
    elb_ddr4_beat_t sent[ELB_DDR4_BURST_BEATS];
    int unsigned state;  // 0 open, 1 repaired, 2 superseded
    int unsigned n_rd_before;  // reads of the granule while open
    bit reissued;  // a read of the granule came after the repair, with n_rd_before > 0
    elb_ddr4_burst rx;  // the burst as received (address, burst type, corrupted data)
  } crc_fail_rec_t;
  crc_wr_rec_t crc_hist[$];
  crc_wr_rec_t crc_cand[$];
  crc_fail_rec_t crc_fail_q[$];
  bit crc_grp_open = 1'b0;
  int unsigned crc_grp_len = 0;
  int unsigned crc_grp_len_q[$];  // lengths of the closed groups (tests)
  int unsigned cov_retry_len_q[$];  // the same for the coverage (taken by the testbench top)
  int unsigned cov_hold_q[$];  // 1: a held-read candidate, 2: its re-issued read (coverage)

  // Next values of the outputs (driven at the clock edge)
  logic [NPH-1:0][DFI_DW-1:0] nx_rddata;
  logic [NPH-1:0] nx_rddata_valid;
  logic [NPH-1:0] nx_alert_n;
  logic nx_init_complete = 1'b0;
  logic nx_ctrlupd_ack = 1'b0;
  logic nx_phyupd_req = 1'b0;
  logic [1:0] nx_phyupd_type = 2'b00;
  logic nx_lp_ack = 1'b0;
  logic [NL-1:0] nx_wrlvl_resp = '0;
  logic nx_dq_busy = 1'b0;
  logic nx_rd_slot_busy = 1'b0;

  // Output registers (the PHY drives its outputs from flops, valid from time 0)
  logic [NPH-1:0][DFI_DW-1:0] rddata_q = '0;
  logic [NPH-1:0] rddata_valid_q = '0;
  logic [NPH-1:0] alert_n_q = '1;
  logic init_complete_q = 1'b0;
  logic ctrlupd_ack_q = 1'b0;
  logic phyupd_req_q = 1'b0;
  logic [1:0] phyupd_type_q = 2'b00;
  logic lp_ack_q = 1'b0;
  logic [NL-1:0] wrlvl_resp_q = '0;

  assign dfi_rddata = rddata_q;
  assign dfi_rddata_valid = rddata_valid_q;
  assign dfi_alert_n = alert_n_q;
  assign dfi_init_complete = init_complete_q;
  assign dfi_ctrlupd_ack = ctrlupd_ack_q;
  assign dfi_phyupd_req = phyupd_req_q;
  assign dfi_phyupd_type = phyupd_type_q;
  assign dfi_lp_ack = lp_ack_q;
  assign dfi_wrlvl_resp = wrlvl_resp_q;

  // ------------------------------------------------------------------------------------------
  // Construction (on first use, so that a test may call the functions at time 0)
  // ------------------------------------------------------------------------------------------
  function automatic void ensure_init();
    if (rep != null) return;
    rep = new();
    bus = new(rep);
    for (int unsigned r = 0; r < NR; r++) begin
      rk[r] = new(r, CFG.num_bg, CFG.banks_per_bg, BEAT_W, CFG.row_w, rep, bus);
      cke_prev[r] = 1'b0;
      clk_off_bad_q[r] = 1'b0;
    end
    // True lane delays 0 with a window over every tap until set_lane_delay.
    for (int unsigned r = 0; r < NR; r++) lanes[r] = new(NL);
    for (int unsigned l = 0; l < NL; l++) begin
      wl_cnt[l] = 0;
      wl_val[l] = 1'b0;
    end
    foreach (mr_prog_set[r, n]) mr_prog_set[r][n] = 1'b0;
    apply_timing();
    // The named option +MEM_REFRESH_CHECK_OFF turns the refresh-interval rule off for the whole
    // run (for tests against a controller without its refresh unit).
    crc_plusargs();
    refresh_check_off = $test$plusargs("MEM_REFRESH_CHECK_OFF");
    if (refresh_check_off) begin
      void'(rep.set("refresh_interval", 1'b0));
      void'(rep.set("refresh_periodic", 1'b0));
      void'(rep.set("refresh_burst", 1'b0));
      $display("[mem] +MEM_REFRESH_CHECK_OFF: rules %s are off",
               "refresh_interval, refresh_periodic and refresh_burst (tREFI)");
    end
  endfunction

  function automatic void apply_timing();
    int extra;
    int pw;
    extra = (alert_extra >= 0) ? alert_extra : (6000 + tm.tck_ps - 1) / tm.tck_ps;
    pw = (alert_pw >= 0) ? alert_pw : int'(elb_ddr4_alert_pw(tm.tck_ps));
    for (int unsigned r = 0; r < NR; r++) begin
      rk[r].set_timing(tm);
      rk[r].alert_extra = extra;
      rk[r].alert_pw = pw;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Functions of the fixed interface
  // ------------------------------------------------------------------------------------------
  function automatic void set_timing(elb_tb_timing_pkg::elb_tb_timing_t t);
    ensure_init();
    tm = t;
    apply_timing();
  endfunction

  function automatic void set_phy_rdlat(int unsigned cycles);
    ensure_init();
    if (cycles < 1) begin
      rep.usage("set_phy_rdlat: at least 1 core cycle (not in the cycle of rddata_en)");
      cycles = 1;
    end
    phy_rdlat = cycles;
  endfunction

  function automatic void set_check(string name, bit on);
    ensure_init();
    // +MEM_REFRESH_CHECK_OFF wins over a test that turns the refresh-interval rule on.
    if (refresh_check_off && name == "refresh_interval" && on) return;
    if (!rep.set(name, on)) rep.usage($sformatf("set_check: unknown rule %s", name));
    // The refresh-interval rule takes the other two refresh-schedule rules with it.
    if (name == "refresh_interval") begin
      void'(rep.set("refresh_periodic", on));
      void'(rep.set("refresh_burst", on));
    end
  endfunction

  // The next REF of rank r is an extra REF of activation counting (the testbench calls this at
  // the refresh unit's grant of the extra REF; rule refresh_periodic leaves it out).
  function automatic void extra_ref(int unsigned r);
    rk[r].tc.extra_ref();
  endfunction

  function automatic int unsigned error_count();
    ensure_init();
    return rep.total;
  endfunction

  function automatic void inject_ca_parity(int unsigned nth_cmd);
    int unsigned n;
    ensure_init();
    n = (nth_cmd == 0) ? 1 : nth_cmd;
    inj_q.push_back(cmd_count + longint'(n));
  endfunction

  // CA parity error on the nth command of a kind from now (1: the next one). kind is a command
  // name as printed by the model (ACT, PRE, PREA, REF, MRS, ZQCL, ZQCS, RD, RDA, WR, WRA) or
  // "COL" (any column command) or "any".
  function automatic void inject_ca_parity_cmd(string kind, int unsigned nth);
    inject_ca_parity_rank(kind, nth, -1, 1'b0);
  endfunction

  // The same, counting only the commands to rank `rank` (-1: any rank) and, with `checked`, only
  // the commands the device checks (parity checking on and no alert window of that rank, or of
  // any selected rank for -1): an error armed while a device ignores commands or has its error
  // status set (non-persistent mode) falls on the first command it checks again.
  function automatic void inject_ca_parity_rank(string kind, int unsigned nth, int rank,
                                                bit checked);
    ensure_init();
    inj_kind_q.push_back(kind);
    inj_left_q.push_back((nth == 0) ? 1 : nth);
    inj_rank_q.push_back(rank);
    inj_chk_q.push_back(checked);
  endfunction

  // Drops every armed injection by command kind that has not yet fallen on a command.
  function automatic void inject_ca_parity_clear();
    ensure_init();
    inj_kind_q.delete();
    inj_left_q.delete();
    inj_rank_q.delete();
    inj_chk_q.delete();
  endfunction

  // CA parity error on the next RD or RDA to the granule at column col (any column of it) of
  // bank ba, bank group bg of rank rank (any row).
  function automatic void inject_parity_rd(int unsigned rank, int unsigned bg, int unsigned ba,
                                           int unsigned col);
    ensure_init();
    inj_rd_q[drop_gran_key(rank, bg, ba, 0, col)] = 1'b1;
  endfunction

  function automatic void flip_bit(int rank, int bg, int ba, int row, int col, int beat,
                                   int bit_idx);
    ensure_init();
    if (rank < 0 || rank >= int'(NR) || bg < 0 || bg >= int'(CFG.num_bg) || ba < 0 ||
        ba >= int'(CFG.banks_per_bg) || row < 0 || col < 0 || col > 1023 || beat < 0 ||
        beat > 7 || bit_idx < 0 || bit_idx >= int'(BEAT_W)) begin
      rep.usage($sformatf(
                "flip_bit(%0d, %0d, %0d, %0d, %0d, %0d, %0d): out of range",
                rank,
                bg,
                ba,
                row,
                col,
                beat,
                bit_idx
                ));
      return;
    end
    rk[rank].flip(bg, ba, row, col, beat, bit_idx);
  endfunction

  // ---- Stored code words, for the ECC tests ----
  // Beat `beat` (its position in the BL8 burst of a column access at `col`, DRAM column bits)
  // as the device stores it: data bits low, check bits above them; written = 0 for a beat no
  // write has stored since RESET_n (the value is then the model's fixed unwritten pattern).
  function automatic elb_ddr4_beat_t peek_beat(int rank, int bg, int ba, int row, int col, int beat,
                                               output bit written);
    longint key;
    ensure_init();
    written = 1'b0;
    if (rank < 0 || rank >= int'(NR) || beat < 0 || beat > 7) begin
      rep.usage($sformatf("peek_beat: rank %0d, beat %0d out of range", rank, beat));
      return '0;
    end
    key = elb_ddr4_key(rank, bg, ba, row, col, elb_ddr4_burst_loc(col & 7, beat, rk[rank].bt));
    written = rk[rank].mem.exists(key);
    return rk[rank].load(key);
  endfunction

  // XORs mask into the stored beat (several bit errors planted in one clock, so that no access
  // sees a part of them); bits above the beat width are ignored.
  function automatic void xor_beat(int rank, int bg, int ba, int row, int col, int beat,
                                   elb_ddr4_beat_t mask);
    longint key;
    ensure_init();
    if (rank < 0 || rank >= int'(NR) || beat < 0 || beat > 7) begin
      rep.usage($sformatf("xor_beat: rank %0d, beat %0d out of range", rank, beat));
      return;
    end
    key = elb_ddr4_key(rank, bg, ba, row, col, elb_ddr4_burst_loc(col & 7, beat, rk[rank].bt));
    rk[rank].mem[key] = rk[rank].load(key) ^ (mask & rk[rank].beat_mask());
  endfunction

  // Row hammer: the ACT counts per row of every rank (elb_ddr4_hammer, rule row_hammer).
  function automatic void hammer_setup(bit on, bit ref_mode, int unsigned radius, int unsigned thr,
                                       int unsigned k, int unsigned slack);
    ensure_init();
    for (int unsigned r = 0; r < NR; r++) rk[r].hammer.setup(on, ref_mode, radius, thr, k, slack);
  endfunction

  // A new window of rank r for the activations counted from DFI position pos on.
  // The controller issued a victim ACT to rank r, bank b of the rank (bg * banks + ba), row row.
  function automatic void victim_act(int unsigned r, int unsigned b, int unsigned row);
    rk[r].hammer.victim_act(b, row);
  endfunction

  function automatic void hammer_window(int unsigned r, longint pos);
    ensure_init();
    rk[r].hammer.new_window(pos);
  endfunction

  function automatic void report();
    ensure_init();
    $display("[mem] %s: DFI 1:%0d, %0d rank(s); PHY rdlat %0d cycles, rd phase %0d,", CFG_NAME,
             NPH, NR, phy_rdlat, rd_phase);
    $display("[mem]   tphy_wrdata %0d, trddata_en = RL - %0d, command delay %0d nCK", tphy_wrdata,
             rden_gap, cmd_delay);
    $display("[mem] commands: ACT %0d, PRE %0d, RD %0d, WR %0d, REF %0d; DFI command phases %0d",
             n_act, n_pre, n_rd, n_wr, n_ref, cmd_count);
    for (int unsigned r = 0; r < NR; r++) begin
      $display("[mem] rank %0d: %0d beats stored, %0d SRE, %0d PDE%s", r, rk[r].mem.num(),
               rk[r].n_sre, rk[r].n_pde, rk[r].dll_en ? "" : ", DLL off (MR1 A0)");
      $display("[mem]   %0d CA parity errors, %0d commands ignored in alert windows",
               rk[r].n_par_err, rk[r].n_ignored);
      $display("[mem]   refresh: at most %0d postponed, at most %0d pulled in",
               rk[r].tc.ref_max_postponed, rk[r].tc.ref_max_pulled_in);
    end
    $display("[mem] CA parity injections: %0d applied, %0d without effect (checking off)",
             n_inject, n_inject_lost);
    $display("[mem] read words %0d, write bursts %0d, return collisions %0d, read overlaps %0d",
             n_rd_words, n_wr_bursts, n_ret_collide, n_rd_overlap);
    $display("[mem] training: %0d write-leveling strobes (%0d in write-leveling mode), %s %0d, %s",
             n_wl_strobe, n_wl_mode_strobe, "MPR read words", n_mpr_rd,
             $sformatf("gate-mode words %0d, eye-mode words %0d", n_gate_rd, n_eye_rd));
    $display("[mem] lane taps %s: %0d write bursts and %0d read words corrupted by lane taps",
             lanes[0].tap_check ? "checked" : "not checked", n_tap_corrupt_wr, n_tap_corrupt_rd);
    for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++) $display("[mem]   rank %0d %s", r, lanes[r].sprint(l));
    $display("[mem] training: write-leveling strobes per rank in write-leveling mode %s, %s",
             sprint_rk(n_wl_strobe_rk), $sformatf("MPR read words per rank %s", sprint_rk(n_mpr_rk
                                                  )));
    if (n_rd_dropped != 0) $display("[mem] read bursts dropped on request: %0d", n_rd_dropped);
    for (int unsigned r = 0; r < NR; r++) begin
      $display(
          "[mem] rank %0d write CRC %s: %0d bursts checked, %0d mismatches, status MR5 A3 %0d", r,
          rk[r].crc_en ? "on" : "off", rk[r].n_crc_checked, rk[r].n_crc_err, rk[r].crc_status);
      if (rk[r].hammer.on) $display("[mem] row hammer %s", rk[r].hammer.sprint());
    end
    $display("[mem] write CRC: %0d bursts checked, %0d mismatches (%0d not PHY-caused); %s",
             n_wr_crc, n_crc_mismatch, n_crc_unexpected,
             $sformatf("PHY bit errors in %0d bursts (%0d with CRC off, %0d undetected)", n_wr_inj,
                       n_wr_inj_crc_off, n_wr_inj_missed));
    if (!rep.is_on("refresh_interval")) begin
      $display(
          "[mem] refresh interval check (tREFI postponement, pull-in) OFF: rule refresh_interval");
    end
    if (rep.expected_seen != 0) $display("[mem] planted violations seen: %0d", rep.expected_seen);
    rep.print();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Further settings (for tests that need them)
  // ------------------------------------------------------------------------------------------
  function automatic void set_phy_wrdata(int unsigned nck);
    tphy_wrdata = nck;
  endfunction

  function automatic void set_phy_rden_gap(int unsigned nck);
    rden_gap = nck;
  endfunction

  function automatic void set_phy_rd_phase(int unsigned phases);
    rd_phase = phases;
  endfunction

  function automatic void set_phy_cmd_delay(int unsigned nck);
    cmd_delay = nck;
  endfunction

  function automatic void set_phy_init_delay(int unsigned cycles, bit overlong = 1'b0);
    init_delay = (cycles == 0) ? 1 : cycles;
    phy_init_overlong = overlong;
  endfunction

  // overlong (fault-detector hooks): the hold is past tctrlupd_max on purpose.
  function automatic void set_phy_ctrlupd(bit ack_en, int unsigned delay, int unsigned hold,
                                          bit overlong = 1'b0);
    ctrlupd_ack_en = ack_en;
    ctrlupd_ack_delay = delay;
    ctrlupd_ack_hold = (hold == 0) ? 1 : hold;
    phy_ctrlupd_overlong = overlong;
  endfunction

  // release_hold (fault-detector hooks): cycles dfi_lp_ack stays high after both requests fell.
  function automatic void set_phy_lp(bit accept, int unsigned delay, int unsigned release_hold = 0);
    lp_accept = accept;
    lp_ack_delay = delay;
    lp_release = release_hold;
  endfunction

  // Fault-detector hooks: the nth read burst from now (1: the next one the devices return) gets
  // no dfi_rddata_valid: its rddata_en phases are checked as usual and their words dropped.
  function automatic void drop_rd_burst(int unsigned nth);
    ensure_init();
    drop_rd[n_rd_bursts+longint'((nth==0)?1 : nth)] = 1'b1;
  endfunction

  function automatic longint drop_gran_key(int unsigned rank, int unsigned bg, int unsigned ba,
                                           int unsigned row, int unsigned col);
    return (longint'(rank) << 48) | (longint'(bg) << 44) | (longint'(ba) << 40) |
        (longint'(row) << 16) | longint'(col >> 3);
  endfunction

  // The next read burst (RD or RDA) to the granule at DRAM column col (any column of it) gets no
  // dfi_rddata_valid, as for drop_rd_burst, and so does every read burst of the hold core
  // cycles after it (the PHY has stopped returning read data: every read in flight is lost).
  function automatic void drop_rd_gran(int unsigned rank, int unsigned bg, int unsigned ba,
                                       int unsigned row, int unsigned col, int unsigned hold = 0);
    ensure_init();
    drop_rd_gran_q[drop_gran_key(rank, bg, ba, row, col)] = hold;
  endfunction

  // Every read burst (RD or RDA) the devices take in this core cycle and the hold - 1 after it
  // gets no dfi_rddata_valid, as for drop_rd_burst: the PHY returns no data at all for the reads
  // issued in that window (the first rddata_en phase of each goes to drop_cyc_q).
  function automatic void drop_rd_window(int unsigned hold);
    ensure_init();
    if (hold != 0) drop_all_until = cyc + longint'(hold) - 1;
  endfunction

  // The PHY raises dfi_phyupd_req with the type, holds it for hold_cycles after the acknowledge,
  // then drops it; the acknowledge must come within phyupd_resp core cycles.
  function automatic void request_phyupd(int unsigned upd_type, int unsigned hold_cycles);
    ensure_init();
    if (phyupd_state != 0) begin
      rep.usage("request_phyupd: a PHY update is already in progress");
      return;
    end
    nx_phyupd_type = 2'(upd_type & 3);
    phyupd_hold = (hold_cycles == 0) ? 1 : hold_cycles;
    phyupd_state = 1;
    phyupd_cnt = 0;
    phyupd_late = 1'b0;
  endfunction

  function automatic void set_phyupd_resp(int unsigned cycles);
    phyupd_resp = cycles;
  endfunction

  // Power-up minimums in nCK: RESET_n low and RESET_n high to CKE high (scaled defaults 64).
  function automatic void set_init_waits(int unsigned reset_low_nck, int unsigned cke_wait_nck);
    ensure_init();
    for (int unsigned r = 0; r < NR; r++) begin
      rk[r].min_reset_low = int'(reset_low_nck);
      rk[r].min_cke_wait  = int'(cke_wait_nck);
    end
  endfunction

  // ALERT_n timing after a CA parity error: nCK beyond PL and pulse width (-1 keeps defaults).
  function automatic void set_alert(int extra_nck, int pw_nck);
    ensure_init();
    alert_extra = extra_nck;
    alert_pw = pw_nck;
    apply_timing();
  endfunction

  // ALERT_n width after each CA parity error drawn in [pwmin, pwmax] nCK (-1: the fixed width
  // of set_alert or of the speed bin).
  function automatic void set_par_alert_pw(int pwmin, int pwmax);
    ensure_init();
    par_pw_min = pwmin;
    par_pw_max = pwmax;
    apply_timing();
  endfunction

  // True delays of byte lane l of rank r in taps: write delay, gate delay, eye centre, half-eye.
  function automatic void set_lane_delay(int unsigned r, int unsigned lane, int wd, int gd, int ec,
                                         int he);
    ensure_init();
    if (lane >= NL || r >= NR)
      rep.usage($sformatf("set_lane_delay: rank %0d of %0d, lane %0d of %0d", r, NR, lane, NL));
    else lanes[r].set(lane, wd, gd, ec, he);
  endfunction

  // Data corruption by lanes whose taps are off (outside training).
  function automatic void set_tap_check(bit on);
    ensure_init();
    for (int unsigned r = 0; r < NR; r++) lanes[r].tap_check = on;
  endfunction

  function automatic string sprint_rk(int unsigned v[NR]);
    string s;
    s = "";
    for (int unsigned r = 0; r < NR; r++) s = {s, $sformatf("%s%0d", (r == 0) ? "" : " / ", v[r])};
    return s;
  endfunction

  // Programmed value of MR n of a rank (register MR[rank][n]): rule mr_program.
  function automatic void set_mr_prog(int unsigned rank, int unsigned n, logic [17:0] v);
    ensure_init();
    if (rank >= NR || n >= 7) return;
    mr_prog[rank][n] = v;
    mr_prog_set[rank][n] = 1'b1;
  endfunction

  // Forgets the programmed values (a controller reset returns the registers to reset values).
  function automatic void clear_mr_prog();
    ensure_init();
    foreach (mr_prog_set[r, n]) mr_prog_set[r][n] = 1'b0;
  endfunction

  // ---- Write CRC: alert timing and PHY bit-error injection ----
  // The model's own generator (xorshift), seeded from +SEED, so that the tests' random streams
  // do not move when the model draws.
  function automatic int unsigned rng();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Uniform in [lo, hi].
  function automatic int rng_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rng() % 32'(hi - lo + 1));
  endfunction

  function automatic int crc_dmin();
    return (crc_delay_min >= 0) ? crc_delay_min : (3000 + tm.tck_ps - 1) / tm.tck_ps;
  endfunction

  function automatic int crc_dmax();
    return (crc_delay_max >= 0) ? crc_delay_max : 13000 / tm.tck_ps;
  endfunction

  function automatic int crc_pwmin();
    return (crc_pw_min >= 0) ? crc_pw_min : 6;
  endfunction

  function automatic int crc_pwmax();
    return (crc_pw_max >= 0) ? crc_pw_max : 10;
  endfunction

  // CRC alert timing: delay after the burst and pulse width ranges in nCK (-1 keeps the
  // standard's range).
  function automatic void set_crc_alert(int dmin, int dmax, int pwmin, int pwmax);
    ensure_init();
    crc_delay_min = dmin;
    crc_delay_max = dmax;
    crc_pw_min = pwmin;
    crc_pw_max = pwmax;
  endfunction

  // Bit errors in the count write bursts after the next skip ones (bits per burst, UI choice
  // 0 any of UI 0 to 8, 1 data UIs, 2 the CRC UI).
  function automatic void inject_wr_err(int unsigned skip, int unsigned count, int unsigned bits,
                                        int unsigned ui);
    ensure_init();
    inj_wr_skip = skip;
    inj_wr_count = count;
    inj_wr_bits = (bits == 0) ? 1 : bits;
    inj_wr_ui = ui;
  endfunction

  // Bit errors in each write burst with probability rate / 10,000 (0: off).
  function automatic void inject_wr_err_rate(int unsigned rate, int unsigned bits, int unsigned ui);
    ensure_init();
    inj_wr_rate = rate;
    inj_wr_bits = (bits == 0) ? 1 : bits;
    inj_wr_ui   = ui;
  endfunction

  // Bit errors in every write burst to one granule (on = 0 removes it).
  function automatic void inject_wr_err_addr(int unsigned rank, int unsigned bg, int unsigned ba,
                                             int unsigned row, int unsigned col, bit on);
    longint key;
    ensure_init();
    key = elb_ddr4_key(rank, bg, ba, row, col & ~32'd7, 0);
    if (on) inj_wr_addr[key] = 1'b1;
    else if (inj_wr_addr.exists(key)) inj_wr_addr.delete(key);
  endfunction

  // ALERT_n low for width nCK from delay nCK after the current cycle's phase 0 (DFI side): a
  // glitch of the board, no device error.
  function automatic void alert_glitch(int unsigned delay, int unsigned width);
    ensure_init();
    glitch_lo.push_back((cyc + 1) * longint'(NPH) + longint'(delay));
    glitch_hi.push_back((cyc + 1) * longint'(NPH) + longint'(delay) + longint'(width));
  endfunction

  // Plusargs of the injection (doc: dv/models/README.rst): +PHY_WR_ERR_COUNT, _SKIP, _RATE,
  // _ADDR=<rank>:<bg>:<ba>:<row hex>:<col hex>, _BITS, _UI=<any|data|crc>; and the generator's
  // seed from +SEED.
  function automatic void crc_plusargs();
    int unsigned v;
    int unsigned sk;
    int unsigned r, g, b, row, col;
    string str;
    if (!$value$plusargs("SEED=%d", v)) v = 1;
    rng_state = (v ^ 32'h5bd1_e995) | 32'd1;
    if ($value$plusargs("PHY_WR_ERR_BITS=%d", v)) inj_wr_bits = (v == 0) ? 1 : v;
    if ($value$plusargs("PHY_WR_ERR_UI=%s", str)) begin
      if (str == "any") inj_wr_ui = 0;
      else if (str == "data") inj_wr_ui = 1;
      else if (str == "crc") inj_wr_ui = 2;
      else rep.usage($sformatf("+PHY_WR_ERR_UI=%s: any, data or crc", str));
    end
    if (!$value$plusargs("PHY_WR_ERR_SKIP=%d", sk)) sk = 0;
    if ($value$plusargs("PHY_WR_ERR_COUNT=%d", v)) inject_wr_err(sk, v, inj_wr_bits, inj_wr_ui);
    if ($value$plusargs("PHY_WR_ERR_RATE=%d", v)) inj_wr_rate = v;
    if ($value$plusargs("PHY_WR_ERR_ADDR=%s", str)) begin
      if ($sscanf(str, "%d:%d:%d:%h:%h", r, g, b, row, col) == 5)
        inject_wr_err_addr(r, g, b, row, col, 1'b1);
      else rep.usage($sformatf("+PHY_WR_ERR_ADDR=%s: <rank>:<bg>:<ba>:<row hex>:<col hex>", str));
    end
    if (inj_wr_count != 0 || inj_wr_rate != 0 || inj_wr_addr.num() != 0)
      $display(
          "[mem] write bit errors: %0d bursts after %0d, rate %0d / 10000, %0d address(es), %s",
          inj_wr_count,
          inj_wr_skip,
          inj_wr_rate,
          inj_wr_addr.num(),
          $sformatf(
              "%0d bit(s) per burst, UI choice %0d", inj_wr_bits, inj_wr_ui
          )
      );
  endfunction

  // Whether the PHY corrupts this write burst (called once per burst, when it completes).
  function automatic bit wr_err_chosen(elb_ddr4_burst b);
    bit hit;
    hit = 1'b0;
    if (inj_wr_skip != 0) inj_wr_skip--;
    else if (inj_wr_count != 0) begin
      inj_wr_count--;
      hit = 1'b1;
    end
    if (inj_wr_rate != 0 && (rng() % 10000) < inj_wr_rate) hit = 1'b1;
    if (inj_wr_addr.exists(elb_ddr4_key(b.rank, b.bg, b.ba, b.row, b.col & ~32'd7, 0))) hit = 1'b1;
    return hit;
  endfunction

  // Inverts inj_wr_bits distinct bits of the burst as it travels on DQ (UI 0 to 8 of the
  // lanes the configuration has).
  function automatic void wr_err_apply(elb_ddr4_burst b);
    int unsigned lo_ui;
    int unsigned n_ui;
    int unsigned nbits;
    bit used[int unsigned];
    lo_ui = (inj_wr_ui == 2) ? 8 : 0;
    n_ui  = (inj_wr_ui == 1) ? 8 : ((inj_wr_ui == 2) ? 1 : (b.crc ? 9 : 8));
    nbits = inj_wr_bits;
    if (nbits > n_ui * BEAT_W) nbits = n_ui * BEAT_W;
    while (used.num() < nbits) begin
      int unsigned k;
      int unsigned ui;
      int unsigned bi;
      k = rng() % (n_ui * BEAT_W);
      if (used.exists(k)) continue;
      used[k] = 1'b1;
      ui = lo_ui + k / BEAT_W;
      bi = k % BEAT_W;
      if (ui < 8) b.data[ui][bi] = ~b.data[ui][bi];
      else b.crc_ui[0][bi] = ~b.crc_ui[0][bi];
    end
    b.inj_bits = nbits;
  endfunction

  // ---- Write CRC retry tracker (see the declarations) ----
  function automatic bit crc_same(elb_ddr4_beat_t a[ELB_DDR4_BURST_BEATS],
                                  elb_ddr4_beat_t b[ELB_DDR4_BURST_BEATS]);
    for (int unsigned i = 0; i < ELB_DDR4_BURST_BEATS; i++) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void crc_grp_close();
    if (crc_grp_open && crc_grp_len != 0) begin
      crc_grp_len_q.push_back(crc_grp_len);
      if (cov_retry_len_q.size() < 64) cov_retry_len_q.push_back(crc_grp_len);
      $display("[mem] write CRC retry: %0d write(s) re-sent (t=%0t)", crc_grp_len, $time);
    end
    crc_grp_open = 1'b0;
    crc_grp_len  = 0;
    crc_cand.delete();
  endfunction

  // An executed write burst with CRC on: sent = the data before the PHY's bit errors, bad = its
  // CRC mismatched.
  function automatic void crc_track_write(elb_ddr4_burst b,
                                          elb_ddr4_beat_t sent[ELB_DDR4_BURST_BEATS], bit bad);
    crc_wr_rec_t w;
    bit hit;
    bit again;
    w.key = elb_ddr4_key(b.rank, b.bg, b.ba, b.row, b.col & ~32'd7, 0);
    w.col = b.col;
    w.sent = sent;
    w.matched = 1'b0;
    // Failed bursts of this granule: repaired or superseded by this write; a re-sent write that
    // fails again leaves its failure open (again).
    again = 1'b0;
    foreach (crc_fail_q[i]) begin
      bit same;
      if (crc_fail_q[i].key != w.key || crc_fail_q[i].state != 0) continue;
      same = (crc_fail_q[i].col == w.col) && crc_same(crc_fail_q[i].sent, sent);
      if (same && bad) begin
        // Sent again and failed again: the granule now holds this burst as received.
        again = 1'b1;
        crc_fail_q[i].rx = b;
      end else begin
        crc_fail_q[i].state = same ? 1 : 2;
        if (!same)
          $display(
              "[mem] write CRC retry: failed %s superseded by other data (t=%0t)",
              crc_fail_q[i].rx.sprint(),
              $time
          );
      end
    end
    // Re-sent write of the open group?
    hit = 1'b0;
    if (crc_grp_open) begin
      foreach (crc_cand[i]) begin
        if (crc_cand[i].matched || crc_cand[i].key != w.key || crc_cand[i].col != w.col) continue;
        if (!crc_same(crc_cand[i].sent, sent)) continue;
        crc_cand[i].matched = 1'b1;
        hit = 1'b1;
        break;
      end
      if (hit) crc_grp_len++;
      else if (crc_grp_len != 0) crc_grp_close();
    end
    crc_hist.push_back(w);
    while (crc_hist.size() > CRC_HIST) void'(crc_hist.pop_front());
    if (bad) begin
      crc_fail_rec_t f;
      crc_grp_close();
      crc_grp_open = 1'b1;
      crc_cand = crc_hist;
      f.key = w.key;
      f.col = w.col;
      f.sent = sent;
      f.state = 0;
      f.n_rd_before = 0;
      f.reissued = 1'b0;
      f.rx = b;
      if (!again) crc_fail_q.push_back(f);
    end
  endfunction

  // An executed read burst (not MPR): held-read candidates and re-issued reads.
  function automatic void crc_track_read(elb_ddr4_burst b);
    longint key;
    key = elb_ddr4_key(b.rank, b.bg, b.ba, b.row, b.col & ~32'd7, 0);
    foreach (crc_fail_q[i]) begin
      if (crc_fail_q[i].key != key) continue;
      if (crc_fail_q[i].state == 0) begin
        crc_fail_q[i].n_rd_before++;
        if (cov_hold_q.size() < 64) cov_hold_q.push_back(1);
      end else if (crc_fail_q[i].state == 1 && crc_fail_q[i].n_rd_before != 0 &&
                   !crc_fail_q[i].reissued) begin
        crc_fail_q[i].reissued = 1'b1;
        if (cov_hold_q.size() < 64) cov_hold_q.push_back(2);
      end
    end
  endfunction

  // Self-check of the device model's storage: for every failed burst still open (not repaired
  // or superseded), the stored granule must hold the data as received; st[0] open failures,
  // st[1] of those stored as received, st[2] of those whose received data differs from the sent
  // data (bit errors in the data UIs).
  function automatic void crc_stored_check(output int st[3]);
    st = '{default: 0};
    foreach (crc_fail_q[i]) begin
      elb_ddr4_burst t;
      if (crc_fail_q[i].state != 0) continue;
      st[0]++;
      t = new();
      t.rank = crc_fail_q[i].rx.rank;
      t.bg = crc_fail_q[i].rx.bg;
      t.ba = crc_fail_q[i].rx.ba;
      t.row = crc_fail_q[i].rx.row;
      t.col = crc_fail_q[i].rx.col;
      t.bt = crc_fail_q[i].rx.bt;
      rk[t.rank].read_data(t);
      if (crc_same(t.data, crc_fail_q[i].rx.data)) st[1]++;
      if (!crc_same(crc_fail_q[i].rx.data, crc_fail_q[i].sent)) st[2]++;
    end
  endfunction

  // Counts of the tracker: st[0] failed bursts, [1] repaired, [2] superseded, [3] still open,
  // [4] held-read candidates, [5] failed bursts with a re-issued read, [6] closed groups.
  function automatic void crc_retry_stats(output int st[7]);
    st = '{default: 0};
    st[0] = crc_fail_q.size();
    foreach (crc_fail_q[i]) begin
      if (crc_fail_q[i].state == 1) st[1]++;
      else if (crc_fail_q[i].state == 2) st[2]++;
      else st[3]++;
      st[4] += int'(crc_fail_q[i].n_rd_before);
      if (crc_fail_q[i].reissued) st[5]++;
    end
    st[6] = crc_grp_len_q.size() + ((crc_grp_open && crc_grp_len != 0) ? 1 : 0);
  endfunction

  // A completed write burst: PHY injection, lane taps, the device's CRC check, then storage.
  function automatic void wr_complete(elb_ddr4_burst b);
    logic [15:0] bad;
    longint t_end;
    elb_ddr4_beat_t sent[ELB_DDR4_BURST_BEATS];
    sent = b.data;
    if (b.execute && wr_err_chosen(b)) begin
      wr_err_apply(b);
      n_wr_inj++;
      if (!b.crc) n_wr_inj_crc_off++;
      $display("[mem] write bit errors: %0d bit(s) inverted in %s (CRC %s, t=%0t)", b.inj_bits,
               b.sprint(), b.crc ? "on" : "off", $time);
    end
    lane_write(b);
    if (b.execute && b.crc) begin
      n_wr_crc++;
      t_end = b.pos + longint'(cmd_delay) + longint'(b.lat) + 5;
      bad = rk[b.rank].crc_check(b, t_end, rng_range(crc_dmin(), crc_dmax()),
                                 rng_range(crc_pwmin(), crc_pwmax()));
      if (bad != '0) begin
        n_crc_mismatch++;
        if (b.inj_bits == 0) begin
          n_crc_unexpected++;
          rep.flag("wr_crc", $sformatf(
                   "rank %0d: %s: CRC mismatch on lanes %b of a burst the PHY did not corrupt",
                   b.rank,
                   b.sprint(),
                   bad[NL-1:0]
                   ));
        end
      end else if (b.inj_bits != 0) begin
        n_wr_inj_missed++;
        $display("[mem] write bit errors in %s not detected by the CRC (%0d bits)", b.sprint(),
                 b.inj_bits);
      end
      if (b.dq && !b.mpr) crc_track_write(b, sent, bad != '0);
    end
    rk[b.rank].commit(b);
  endfunction

  function automatic void set_print_limit(int unsigned n);
    ensure_init();
    rep.print_limit = n;
  endfunction

  // The next n violations of a rule are planted by a self-test (printed, not counted).
  function automatic void expect_violation(string name, int unsigned n);
    ensure_init();
    if (!rep.expect_next(name, n)) rep.usage($sformatf("expect_violation: unknown rule %s", name));
  endfunction

  function automatic int unsigned rule_count(string name);
    ensure_init();
    if (!rep.count.exists(name)) return 0;
    return rep.count[name];
  endfunction

  function automatic int unsigned expected_count();
    ensure_init();
    return rep.expected_seen;
  endfunction

  // Planted violations of one rule seen so far, and those announced but not seen yet.
  function automatic int unsigned planted_count(string name);
    ensure_init();
    if (!rep.planted.exists(name)) return 0;
    return rep.planted[name];
  endfunction

  function automatic int unsigned planted_pending(string name);
    ensure_init();
    return rep.pending(name);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Command decode
  // ------------------------------------------------------------------------------------------
  function automatic elb_ddr4_cmd_e decode(int unsigned p);
    if (!dfi_act_n[p]) return ELB_DDR4_ACT;
    case ({
      dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p]
    })
      3'b000:  return ELB_DDR4_MRS;
      3'b001:  return ELB_DDR4_REF;
      3'b010:  return dfi_address[p][10] ? ELB_DDR4_PREA : ELB_DDR4_PRE;
      3'b100:  return dfi_address[p][10] ? ELB_DDR4_WRA : ELB_DDR4_WR;
      3'b101:  return dfi_address[p][10] ? ELB_DDR4_RDA : ELB_DDR4_RD;
      3'b110:  return dfi_address[p][10] ? ELB_DDR4_ZQCL : ELB_DDR4_ZQCS;
      3'b111:  return ELB_DDR4_NOP;
      default: return ELB_DDR4_RFU;
    endcase
  endfunction

  // Even parity over the DDR4 parity coverage of phase p: ACT_n, RAS_n/A16, CAS_n/A15,
  // WE_n/A14, BG, BA, A17, A13..A0.
  function automatic logic ca_parity(int unsigned p);
    return ^{dfi_act_n[p], dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p], dfi_bg[p], dfi_bank[p],
             dfi_address[p][17], dfi_address[p][13:0]};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Per-lane delay model (elb_phy_lanes): read words, write bursts, MR values in training
  // ------------------------------------------------------------------------------------------
  // r: the rank of the RD whose burst the word belongs to (its chip select); dev: the devices
  // executed that RD (0: a RD they ignored in a CA parity alert window, whose data enable the
  // PHY still answers with arbitrary data; such a word is exempt from rule rdlvl_mpr).
  function automatic word_t lane_read(word_t w, bit mpr, int unsigned r, bit dev);
    bit train;
    bit bad;
    bit gate_any;
    bit eye_any;
    train = 1'b0;
    bad = 1'b0;
    gate_any = 1'b0;
    eye_any = 1'b0;
    for (int unsigned l = 0; l < NL; l++) begin
      train |= dfi_rdlvl_gate_en[l] || dfi_rdlvl_en[l];
      gate_any |= dfi_rdlvl_gate_en[l];
      eye_any |= dfi_rdlvl_en[l];
      for (int unsigned b = 0; b < 2; b++) begin
        w[b*BEAT_W+l*8+:8] =
            lanes[r].read_byte(l, w[b*BEAT_W+l*8+:8], dfi_rdlvl_gate_en[l], dfi_rdlvl_en[l], bad);
      end
    end
    if (mpr) begin
      n_mpr_rd++;
      n_mpr_rk[r]++;
    end
    if (gate_any) n_gate_rd++;
    if (eye_any) n_eye_rd++;
    if (bad) n_tap_corrupt_rd++;
    if (train && !mpr && dev) begin
      rep.flag("rdlvl_mpr", $sformatf(
               "read word at cycle %0d in gate or eye training mode (gate %b, eye %b) not from MPR",
               cyc,
               dfi_rdlvl_gate_en,
               dfi_rdlvl_en
               ));
    end
    return w;
  endfunction

  // A write burst's data as the lanes deliver it to the devices: the write taps of its rank.
  function automatic void lane_write(elb_ddr4_burst b);
    logic [elb_pkg::ELB_MAX_LANES-1:0] bad;
    bad = lanes[b.rank].write_bad();
    if (bad == '0 || !b.execute) return;
    n_tap_corrupt_wr++;
    for (int unsigned i = 0; i < ELB_DDR4_BURST_BEATS; i++)
    for (int unsigned l = 0; l < NL; l++) if (bad[l]) b.data[i][l*8+:8] = ~b.data[i][l*8+:8];
  endfunction

  // An MRS to rank r: the value must be the programmed one but for the training mode bits (MR1
  // A7 with A12 clear: write leveling; MR3 A2 with A1:A0 and A12:A11 clear: MPR page 0, serial).
  // A16..A14 are command pins and not compared.
  function automatic void check_mr(int unsigned r, int unsigned n, logic [17:0] v, longint pos);
    logic [17:0] exp;
    logic [17:0] cmp;
    string what;
    if (n >= 7 || !mr_prog_set[r][n]) return;
    exp  = mr_prog[r][n];
    what = "the programmed value";
    if (n == 1 && v[7] && !exp[7]) begin
      exp[7] = 1'b1;
      exp[12] = 1'b0;
      what = "the programmed value with A7 (write leveling) set and A12 (Qoff) clear";
    end else if (n == 3 && v[2] && !exp[2]) begin
      exp[2] = 1'b1;
      exp[1:0] = 2'b00;
      exp[12:11] = 2'b00;
      what = "the programmed value with A2 (MPR) set, A1:A0 and A12:A11 clear";
    end
    cmp = 18'h23FFF;
    if ((v & cmp) != (exp & cmp)) begin
      rep.flag("mr_program", $sformatf(
               "rank %0d: MRS MR%0d = %05h at nCK %0d, expected %05h (%s)",
               r,
               n,
               v & cmp,
               pos,
               exp & cmp,
               what
               ));
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Data path of one column access
  // ------------------------------------------------------------------------------------------
  function automatic void expect_at(ref int unsigned m[longint], input longint k);
    if (m.exists(k)) m[k] = m[k] + 1;
    else m[k] = 1;
  endfunction

  function automatic word_t rand_word();
    word_t w;
    for (int unsigned i = 0; i < DFI_DW; i += 16) w[i+:16] = 16'($urandom());
    return w;
  endfunction

  function automatic void take_burst(elb_ddr4_burst b);
    if (!b.write) begin
      bit drop;
      longint gk;
      n_rd_bursts++;
      gk = drop_gran_key(b.rank, b.bg, b.ba, b.row, b.col);
      drop = drop_rd.exists(n_rd_bursts) || (!b.mpr && drop_rd_gran_q.exists(gk)) ||
          cyc <= drop_all_until;
      if (drop) begin
        if (drop_rd.exists(n_rd_bursts)) drop_rd.delete(n_rd_bursts);
        else if (!b.mpr && drop_rd_gran_q.exists(gk)) begin
          drop_all_until = cyc + longint'(drop_rd_gran_q[gk]);
          drop_rd_gran_q.delete(gk);
        end
        n_rd_dropped++;
        $display("[mem] read burst %0d dropped (no dfi_rddata_valid for its words, t=%0t)",
                 n_rd_bursts, $time);
      end
      for (int unsigned w = 0; w < 4; w++) begin
        longint k;
        k = b.pos + longint'(b.lat) - longint'(rden_gap) + longint'(w);
        // drop_at: 1 marks the first word of the burst (its cycle is recorded), 0 the others.
        if (drop) drop_at[k] = (w == 0);
        // Two bursts on one position (a same-rank timing fault, flagged by the checker): the
        // earlier burst keeps the position.
        if (rd_at.exists(k)) begin
          n_rd_overlap++;
        end else begin
          rd_at[k]   = {b.data[2*w+1][BEAT_W-1:0], b.data[2*w][BEAT_W-1:0]};
          rd_rank[k] = b.rank;
          if (b.mpr) rd_mpr[k] = 1'b1;
          if (!b.execute) rd_ign[k] = 1'b1;
        end
        expect_at(exp_rden, k);
        if (b.execute) dq_map[b.pos+longint'(b.lat)+longint'(w)] = 1'b1;
      end
      if (b.execute && !b.mpr && crc_fail_q.size() != 0) crc_track_read(b);
    end else if (b.dq) begin
      // dfi_wrdata_en for every word (5 with CRC); DQ utilization counts the data UIs only.
      for (int unsigned w = 0; w < b.n_words(); w++) begin
        expect_at(exp_wren, b.pos + longint'(b.lat) - longint'(tphy_wrdata) + longint'(w));
        if (b.execute && w < 4) dq_map[b.pos+longint'(b.lat)+longint'(w)] = 1'b1;
      end
      wr_start(b);
      wr_q.push_back(b);
    end
  endfunction

  // Coverage record of a write burst's start on DFI (phase of its first dfi_wrdata_en).
  function automatic void wr_start(elb_ddr4_burst b);
    longint p0;
    p0 = b.pos + longint'(b.lat) - longint'(tphy_wrdata);  // first dfi_wrdata_en phase
    wr_start_ph_q.push_back(int'(p0 % longint'(NPH)));
    wr_start_crc_q.push_back(b.crc);
    wr_start_gap_q.push_back((wr_start_last < 0) ? 0 : int'(p0 - wr_start_last));
    wr_start_last = p0;
    while (wr_start_ph_q.size() > 64) begin
      void'(wr_start_ph_q.pop_front());
      void'(wr_start_crc_q.pop_front());
      void'(wr_start_gap_q.pop_front());
    end
  endfunction

  // A write burst takes the DQ word at its position pos (each nCK of its 4, or 5 with CRC:
  // word 4 carries UI 8, the CRC, and UI 9).
  function automatic void collect_writes(longint pos);
    int unsigned i;
    i = 0;
    while (i < wr_q.size()) begin
      elb_ddr4_burst b;
      b = wr_q[i];
      if (b.pos + longint'(b.lat) + longint'(b.words) == pos) begin
        word_t  w;
        wmask_t m;
        if (dq_word.exists(pos)) begin
          w = dq_word[pos];
          m = dq_mask[pos];
        end else begin
          // No write data on DQ at this position: the device latches arbitrary data.
          w = rand_word();
          m = '0;
          b.word_missing = 1'b1;
        end
        if (b.words < 4) begin
          b.data[2*b.words]   = elb_ddr4_beat_t'(w[BEAT_W-1:0]);
          b.data[2*b.words+1] = elb_ddr4_beat_t'(w[2*BEAT_W-1:BEAT_W]);
          b.mask[2*b.words]   = lane_mask_t'(m[NL-1:0]);
          b.mask[2*b.words+1] = lane_mask_t'(m[2*NL-1:NL]);
        end else begin
          b.crc_ui[0]   = elb_ddr4_beat_t'(w[BEAT_W-1:0]);
          b.crc_ui[1]   = elb_ddr4_beat_t'(w[2*BEAT_W-1:BEAT_W]);
          b.crc_mask[0] = lane_mask_t'(m[NL-1:0]);
          b.crc_mask[1] = lane_mask_t'(m[2*NL-1:NL]);
        end
        b.words++;
        if (b.words == b.n_words()) begin
          wr_complete(b);
          n_wr_bursts++;
          wr_q.delete(i);
          continue;
        end
      end
      i++;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // One DRAM clock: command, parity, devices, write and read data
  // ------------------------------------------------------------------------------------------
  function automatic void do_phase(int unsigned p);
    longint pos;
    longint t;
    bit any_cs;
    bit par_err;
    elb_ddr4_cmd_t c;
    elb_ddr4_cmd_e dc;
    pos = cyc * longint'(NPH) + longint'(p);
    t = pos + longint'(cmd_delay);
    any_cs = (dfi_cs_n[p] != '1);
    par_err = 1'b0;
    dc = decode(p);
    if (any_cs && rst_n) begin
      bit injected;
      bit checking;
      bit enabled;
      cmd_count++;
      injected = 1'b0;
      foreach (inj_q[i]) begin
        if (inj_q[i] == cmd_count) begin
          injected = 1'b1;
          inj_q.delete(i);
          break;
        end
      end
      checking = 1'b0;
      enabled  = 1'b0;
      for (int unsigned r = 0; r < NR; r++) begin
        if (!dfi_cs_n[p][r]) begin
          checking |= rk[r].parity_checking() && !rk[r].in_alert(t);
          enabled |= rk[r].parity_enabled();
        end
      end
      for (int i = inj_kind_q.size() - 1; i >= 0; i--) begin
        bit kind_ok;
        bit rank_ok;
        bit chk_ok;
        kind_ok = inj_kind_q[i] == "any" || inj_kind_q[i] == elb_ddr4_cmd_name(dc) ||
            (inj_kind_q[i] == "COL" && elb_ddr4_is_col(dc));
        rank_ok = (inj_rank_q[i] < 0) || (inj_rank_q[i] < int'(NR) && !dfi_cs_n[p][inj_rank_q[i]]);
        chk_ok = !inj_chk_q[i] || (inj_rank_q[i] < 0 && checking) ||
            (rank_ok && inj_rank_q[i] >= 0 && rk[inj_rank_q[i]].parity_checking() &&
             !rk[inj_rank_q[i]].in_alert(t));
        if (kind_ok && rank_ok && chk_ok) begin
          inj_left_q[i]--;
          if (inj_left_q[i] == 0) begin
            injected = 1'b1;
            inj_kind_q.delete(i);
            inj_left_q.delete(i);
            inj_rank_q.delete(i);
            inj_chk_q.delete(i);
          end
        end
      end
      if ((dc == ELB_DDR4_RD || dc == ELB_DDR4_RDA) && inj_rd_q.size() != 0) begin
        for (int unsigned r = 0; r < NR; r++) begin
          longint k;
          k = drop_gran_key(r, int'(dfi_bg[p]), int'(dfi_bank[p]), 0, int'(dfi_address[p][9:0]));
          if (!dfi_cs_n[p][r] && inj_rd_q.exists(k)) begin
            injected = 1'b1;
            inj_rd_q.delete(k);
          end
        end
      end
      if (enabled && (ca_parity(p) != dfi_parity_in[p])) begin
        rep.flag("ca_parity", $sformatf(
                 "%s at nCK %0d: dfi_parity_in %0b, expected %0b",
                 elb_ddr4_cmd_name(
                     dc
                 ),
                 pos,
                 dfi_parity_in[p],
                 ca_parity(
                     p
                 )
                 ));
        par_err = 1'b1;
      end
      if (injected) begin
        par_err = 1'b1;
        if (checking) begin
          n_inject++;
          inj_cyc_q.push_back(cyc);
          $display("[mem] CA parity error injected on command %0d (%s at nCK %0d, t=%0t)",
                   cmd_count, elb_ddr4_cmd_name(dc), pos, $time);
        end else begin
          n_inject_lost++;
          $display("[mem] CA parity error injected on command %0d (%s at nCK %0d): no effect, %s",
                   cmd_count, elb_ddr4_cmd_name(dc), pos,
                   "checking is off (MR5 PL 0, or error status set without persistent mode)");
        end
      end
      if (dfi_address[p][16:14] != {dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p]}) begin
        rep.flag("ca_pins", $sformatf(
                 "%s at nCK %0d: address A16..A14 %03b differ from RAS_n, CAS_n, WE_n %03b",
                 elb_ddr4_cmd_name(
                     dc
                 ),
                 pos,
                 dfi_address[p][16:14],
                 {
                   dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p]
                 }
                 ));
      end
      if (!dfi_init_complete) begin
        rep.flag("dfi_init", $sformatf(
                 "%s at nCK %0d before dfi_init_complete", elb_ddr4_cmd_name(dc), pos));
      end
    end
    if (rst_n) begin
      bit active;
      active = any_cs || dfi_wrdata_en[p] || dfi_rddata_en[p];
      if (active && dfi_ctrlupd_ack) begin
        rep.flag("ctrlupd_idle", $sformatf(
                 "DFI activity at nCK %0d while dfi_ctrlupd_ack is high", pos));
      end
      if (active && dfi_phyupd_ack && dfi_phyupd_req) begin
        rep.flag("phyupd_idle", $sformatf("DFI activity at nCK %0d during a PHY update", pos));
      end
      if (any_cs && dfi_lp_ack && dfi_lp_ctrl_req) begin
        rep.flag("lp_idle", $sformatf("command at nCK %0d during DFI low power", pos));
      end
    end
    // A drawn ALERT_n width for the error of this command (every rank it selects).
    if (par_err && par_pw_min >= 0 && par_pw_max >= par_pw_min) begin
      int pw;
      pw = rng_range(par_pw_min, par_pw_max);
      for (int unsigned r = 0; r < NR; r++) rk[r].alert_pw = pw;
    end
    // Devices
    c.cmd = dc;
    c.t   = t;
    c.pos = pos;
    c.bg  = int'(dfi_bg[p]);
    c.ba  = int'(dfi_bank[p]);
    c.a   = {dfi_address[p][17], dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p], dfi_address[p][13:0]};
    for (int unsigned r = 0; r < NR; r++) begin
      elb_ddr4_cmd_t cr;
      elb_ddr4_burst b;
      cr = c;
      if (dc == ELB_DDR4_MRS && !dfi_cs_n[p][r] && rst_n)
        check_mr(r, {c.bg[0], c.ba[1:0]}, {c.a[17], 3'b000, c.a[13:0]}, pos);
      // The pins sampled at the very first clock edge under reset are the controller's flops
      // before any edge: from a random initial state an asynchronous reset that starts low has
      // no falling edge in simulation, so those flops take their reset value only at this edge
      // (in silicon the reset level holds them). They are no command.
      if (dfi_cs_n[p][r] || (cyc == 0 && !rst_n)) cr.cmd = ELB_DDR4_DES;
      if (!dfi_cs_n[p][r] && !(cyc == 0 && !rst_n) && dfi_dram_clk_disable[r]) begin
        rep.flag(
            "clk_disable", $sformatf(
            "rank %0d: %s at nCK %0d with the DRAM clock disabled", r, elb_ddr4_cmd_name(dc), pos));
      end
      // Refresh debt of this nCK before its command, so that a REF on the nCK at which a ninth
      // postponed REF falls due is already late.
      rk[r].tc.tick(t);
      ref_debt_rk[r] = rk[r].tc.debt(t);
      rk[r].pin_reset(t, dfi_reset_n[p], dfi_cke[p][r]);
      b = rk[r].step(cr, cke_prev[r], dfi_cke[p][r], par_err);
      cke_prev[r] = dfi_cke[p][r];
      if (rk[r].last_exec) begin
        case (cr.cmd)
          ELB_DDR4_ACT: n_act++;
          ELB_DDR4_PRE, ELB_DDR4_PREA: n_pre++;
          ELB_DDR4_RD, ELB_DDR4_RDA: n_rd++;
          ELB_DDR4_WR, ELB_DDR4_WRA: n_wr++;
          ELB_DDR4_REF: begin
            n_ref++;
            n_ref_rk[r]++;
            ref_debt_last[r] = ref_debt_rk[r];
          end
          default: ;
        endcase
      end
      if (b != null && rst_n) take_burst(b);
    end
    if (!rst_n) return;
    // Write data: wrdata_en at its position, data tphy_wrdata later, the device takes it at WL.
    if (exp_wren.exists(pos)) begin
      exp_wren.delete(pos);
      if (!dfi_wrdata_en[p]) begin
        rep.flag("wrdata_en", $sformatf(
                 "dfi_wrdata_en low at nCK %0d: a WR expects it (WL - tphy_wrdata %0d after it)",
                 pos,
                 tphy_wrdata
                 ));
      end
    end else if (dfi_wrdata_en[p]) begin
      rep.flag("wrdata_en", $sformatf("dfi_wrdata_en high at nCK %0d where no WR expects it", pos));
    end
    if (dfi_wrdata_en[p]) cap_at[pos+longint'(tphy_wrdata)] = 1'b1;
    if (cap_at.exists(pos)) begin
      cap_at.delete(pos);
      dq_word[pos] = dfi_wrdata[p];
      dq_mask[pos] = dfi_wrdata_mask[p];
    end
    collect_writes(pos);
    if (dq_word.exists(pos)) begin
      dq_word.delete(pos);
      dq_mask.delete(pos);
    end
    // Read data: every rddata_en phase returns the next word of the devices' read stream.
    if (exp_rden.exists(pos)) begin
      exp_rden.delete(pos);
      if (!dfi_rddata_en[p]) begin
        rep.flag("rddata_en", $sformatf(
                 "dfi_rddata_en low at nCK %0d: a RD expects it there (RL - %0d after the RD)",
                 pos,
                 rden_gap
                 ));
      end
    end else if (dfi_rddata_en[p]) begin
      rep.flag("rddata_en", $sformatf("dfi_rddata_en high at nCK %0d where no RD expects it", pos));
    end
    if (dfi_rddata_en[p]) begin
      word_t  w;
      longint rpos;
      if (rd_at.exists(pos)) w = rd_at[pos];
      else w = rand_word();
      w = lane_read(w, rd_mpr.exists(pos), rd_rank.exists(pos) ? rd_rank[pos] : 0,
                    !rd_ign.exists(pos));
      rpos = pos + longint'(NPH * phy_rdlat) + longint'(rd_phase);
      if (drop_at.exists(pos)) begin
        // A dropped burst: the word is fetched but never returned (no rddata_valid).
        if (drop_at[pos]) drop_cyc_q.push_back(cyc);
        drop_at.delete(pos);
      end else begin
        if (ret.exists(rpos)) n_ret_collide++;
        ret[rpos] = w;
      end
      n_rd_words++;
    end
  endfunction

  // PHY state after a controller reset: nothing in flight.
  function automatic void phy_reset();
    exp_wren.delete();
    exp_rden.delete();
    cap_at.delete();
    dq_word.delete();
    dq_mask.delete();
    wr_q.delete();
    rd_at.delete();
    rd_mpr.delete();
    ret.delete();
    init_start_q = 1'b0;
    init_cnt = 0;
    nx_init_complete = 1'b0;
    ctrlupd_cnt = 0;
    ctrlupd_done = 1'b0;
    nx_ctrlupd_ack = 1'b0;
    lp_cnt = 0;
    lp_rel_cnt = 0;
    nx_lp_ack = 1'b0;
    drop_at.delete();
    phyupd_state  = 0;
    nx_phyupd_req = 1'b0;
    nx_wrlvl_resp = '0;
  endfunction

  // Handshakes, sampled once per core cycle.
  function automatic void do_handshakes();
    // Init: dfi_init_complete falls at a rising dfi_init_start and rises init_delay cycles later.
    if (dfi_init_start && !init_start_q) begin
      nx_init_complete = 1'b0;
      init_cnt = init_delay;
    end else if (init_cnt != 0) begin
      init_cnt--;
      if (init_cnt == 0) nx_init_complete = 1'b1;
    end
    init_start_q = dfi_init_start;
    // Controller update: acknowledge after a delay, hold, then release (the request must fall).
    if (!dfi_ctrlupd_req) begin
      ctrlupd_cnt = 0;
      ctrlupd_done = 1'b0;
      nx_ctrlupd_ack = 1'b0;
    end else if (ctrlupd_ack_en && !ctrlupd_done) begin
      ctrlupd_cnt++;
      if (ctrlupd_cnt > ctrlupd_ack_delay) nx_ctrlupd_ack = 1'b1;
      if (ctrlupd_cnt > ctrlupd_ack_delay + ctrlupd_ack_hold) begin
        nx_ctrlupd_ack = 1'b0;
        ctrlupd_done   = 1'b1;
      end
    end
    // PHY update (only when a test requested it).
    if (dfi_phyupd_ack && !phyupd_ack_q && !dfi_phyupd_req) begin
      rep.flag("phyupd_ack", "dfi_phyupd_ack raised without dfi_phyupd_req");
    end
    phyupd_ack_q = dfi_phyupd_ack;
    case (phyupd_state)
      1: begin
        nx_phyupd_req = 1'b1;
        if (dfi_phyupd_req && dfi_phyupd_ack) begin
          phyupd_state = 2;
          phyupd_cnt   = 0;
        end else if (dfi_phyupd_req) begin
          phyupd_cnt++;
          if (phyupd_cnt > phyupd_resp && !phyupd_late) begin
            phyupd_late = 1'b1;
            rep.flag("phyupd_resp", $sformatf(
                     "no dfi_phyupd_ack within %0d cycles of dfi_phyupd_req", phyupd_resp));
          end
        end
      end
      2: begin
        phyupd_cnt++;
        if (phyupd_cnt >= phyupd_hold) begin
          nx_phyupd_req = 1'b0;
          phyupd_state  = 3;
        end
      end
      3: if (!dfi_phyupd_ack) phyupd_state = 0;
      default: nx_phyupd_req = 1'b0;
    endcase
    // Low power: acknowledge a request after a delay, release when both requests fall.
    if (dfi_lp_ctrl_req || dfi_lp_data_req) begin
      lp_rel_cnt = 0;
      if (lp_cnt < lp_ack_delay) lp_cnt++;
      else if (lp_accept) nx_lp_ack = 1'b1;
    end else begin
      lp_cnt = 0;
      if (nx_lp_ack && lp_rel_cnt < lp_release) begin
        lp_rel_cnt++;
      end else begin
        lp_rel_cnt = 0;
        nx_lp_ack  = 1'b0;
      end
    end
    // DRAM clock disable only for a rank in power-down or self-refresh.
    for (int unsigned r = 0; r < NR; r++) begin
      bit bad;
      bad = dfi_dram_clk_disable[r] && !(rk[r].ps == elb_ddr4_rank::PS_PD ||
                                         rk[r].ps == elb_ddr4_rank::PS_SR);
      if (bad && !clk_off_bad_q[r]) begin
        rep.flag("clk_disable", $sformatf("rank %0d: dfi_dram_clk_disable high while CKE is high", r
                 ));
      end
      clk_off_bad_q[r] = bad;
    end
    do_wrlvl();
  endfunction

  // Write leveling: a strobe on a lane samples the lane's write tap against its true delay, in
  // a rank in write-leveling mode (MR1 A7 = 1, A12 = 0, tWLMRD after its MRS). The response is
  // the complement of the sample from the strobe on and the sample from T_WLRESP core cycles
  // after the strobe, until the next strobe.
  function automatic void do_wrlvl();
    bit mode_ok;
    longint t_now;
    if (dfi_wrlvl_strobe & ~dfi_wrlvl_en) begin
      rep.flag("wrlvl_strobe", $sformatf(
               "dfi_wrlvl_strobe %b without dfi_wrlvl_en %b at cycle %0d",
               dfi_wrlvl_strobe,
               dfi_wrlvl_en,
               cyc
               ));
    end
    mode_ok = 1'b0;
    if (|(dfi_wrlvl_strobe & dfi_wrlvl_en)) begin
      int unsigned n_wl;
      string why;
      t_now = cyc * longint'(NPH) + longint'(cmd_delay);
      why   = "no rank in write-leveling mode (MR1 A7)";
      n_wl  = 0;
      for (int unsigned r = 0; r < NR; r++) begin
        if (!rk[r].wl_mode) continue;
        // The strobe goes out with the write taps of the rank in write-leveling mode.
        wl_rank = r;
        n_wl++;
        if (rk[r].mr[1][12]) why = $sformatf("rank %0d: MR1 A12 (Qoff) set", r);
        else if (t_now - rk[r].t_mr1 < longint'(T_WLMRD))
          why = $sformatf(
              "rank %0d: %0d nCK after its MRS, tWLMRD %0d", r, t_now - rk[r].t_mr1, T_WLMRD
          );
        else mode_ok = 1'b1;
      end
      if (n_wl > 1) begin
        mode_ok = 1'b0;
        why = $sformatf("%0d ranks in write-leveling mode at once", n_wl);
      end
      n_wl_strobe++;
      if (mode_ok) begin
        n_wl_mode_strobe++;
        n_wl_strobe_rk[wl_rank]++;
      end else
        rep.flag("wrlvl_strobe", $sformatf("write-leveling strobe at cycle %0d: %s", cyc, why));
    end
    for (int unsigned l = 0; l < NL; l++) begin
      if (!dfi_wrlvl_en[l]) begin
        wl_cnt[l] = 0;
        nx_wrlvl_resp[l] = 1'b0;
      end else begin
        if (dfi_wrlvl_strobe[l]) begin
          wl_val[l] = mode_ok && lanes[wl_rank].wl_sample(l);
          nx_wrlvl_resp[l] = !wl_val[l];
          wl_cnt[l] = T_WLRESP;
        end
        if (wl_cnt[l] != 0) begin
          wl_cnt[l]--;
          if (wl_cnt[l] == 0) nx_wrlvl_resp[l] = wl_val[l];
        end
      end
    end
  endfunction

  // Low runs of ALERT_n on DFI, one nCK at a time: on each rise, the run's width and causes.
  function automatic void alert_track(bit low, logic [3:0] why);
    if (low) begin
      alert_run++;
      alert_run_why |= 32'(why);
    end else if (alert_run != 0) begin
      alert_run_w_q.push_back(alert_run);
      alert_run_why_q.push_back(alert_run_why);
      if (cov_alert_w_q.size() < 64) begin
        cov_alert_w_q.push_back(alert_run);
        cov_alert_why_q.push_back(alert_run_why);
      end
      $display("[mem] ALERT_n low for %0d nCK (%s%s%s%s) until nCK %0d", alert_run,
               alert_run_why[0] ? " CRC" : "", alert_run_why[1] ? " CA-parity" : "",
               alert_run_why[2] ? " glitch" : "", alert_run_why[3] ? " overlapped" : "",
               (cyc + 1) * longint'(NPH));
      alert_run = 0;
      alert_run_why = 0;
      while (alert_run_w_q.size() > 256) begin
        void'(alert_run_w_q.pop_front());
        void'(alert_run_why_q.pop_front());
      end
    end
  endfunction

  // Outputs of the next core cycle.
  function automatic void next_outputs();
    longint base;
    longint k;
    base = (cyc + 1) * longint'(NPH);
    for (int unsigned p = 0; p < NPH; p++) begin
      longint npos;
      bit low;
      npos = base + longint'(p);
      nx_rddata_valid[p] = ret.exists(npos);
      nx_rddata[p] = ret.exists(npos) ? ret[npos] : '0;
      if (ret.exists(npos)) ret.delete(npos);
      // Device times run cmd_delay behind DFI positions (t = pos + cmd_delay) and ALERT_n comes
      // back without further delay: DFI sees it cmd_delay + PL + tPAR_ALERT_ON after the errant
      // command.
      // A CRC error pulls ALERT_n low tCRC_ALERT after its burst (device times likewise); the
      // devices of all ranks share the wire, with the PHY's glitches.
      begin
        bit par_low;
        bit crc_low;
        bit gl_low;
        par_low = 1'b0;
        crc_low = 1'b0;
        gl_low  = 1'b0;
        for (int unsigned r = 0; r < NR; r++) begin
          par_low |= rk[r].alert_low(npos);
          crc_low |= rk[r].crc_alert_low(npos);
        end
        foreach (glitch_lo[i]) gl_low |= (npos >= glitch_lo[i] && npos < glitch_hi[i]);
        low = par_low || crc_low || gl_low;
        alert_track(low, {crc_low && par_low, gl_low, par_low, crc_low});
      end
      nx_alert_n[p] = !low;
    end
    for (int unsigned r = 0; r < NR; r++) rk[r].crc_prune(base - 64);
    while (glitch_hi.size() > 0 && glitch_hi[0] < base - 64) begin
      void'(glitch_lo.pop_front());
      void'(glitch_hi.pop_front());
    end
    nx_rd_slot_busy = nx_rddata_valid[0];
    // Statistics of the sampled cycle, and clean-up of positions that have passed.
    nx_dq_busy = dq_map.exists(cyc * longint'(NPH));
    while (dq_map.first(k) != 0 && k < base) dq_map.delete(k);
    while (ret.first(k) != 0 && k < base) ret.delete(k);
    while (rd_at.first(k) != 0 && k < base) rd_at.delete(k);
    while (rd_mpr.first(k) != 0 && k < base) rd_mpr.delete(k);
    while (rd_rank.first(k) != 0 && k < base) rd_rank.delete(k);
    while (rd_ign.first(k) != 0 && k < base) rd_ign.delete(k);
  endfunction

  // The model evaluates the DFI inputs of the cycle that ends at this edge (blocking updates of
  // its own state, which nothing else reads in this time step) and drives its outputs for the
  // next cycle through non-blocking assignments.
  always @(posedge clk) begin
    ensure_init();
    if (!rst_n) phy_reset();
    for (int unsigned p = 0; p < NPH; p++) do_phase(p);
    if (rst_n) do_handshakes();
    for (int unsigned r = 0; r < NR; r++)
    for (int unsigned l = 0; l < NL; l++)
    lanes[r].clock(l, int'(phy_wrlvl_delay[r][l]), int'(phy_rdgate_delay[r][l]),
                   int'(phy_rdeye_delay[r][l]));
    next_outputs();
    rddata_q <= nx_rddata;
    rddata_valid_q <= nx_rddata_valid;
    alert_n_q <= nx_alert_n;
    init_complete_q <= nx_init_complete;
    ctrlupd_ack_q <= nx_ctrlupd_ack;
    phyupd_req_q <= nx_phyupd_req;
    phyupd_type_q <= nx_phyupd_type;
    lp_ack_q <= nx_lp_ack;
    wrlvl_resp_q <= nx_wrlvl_resp;
    dq_busy <= nx_dq_busy;
    rd_slot_busy <= nx_rd_slot_busy;
    cyc <= cyc + 1;
  end

  // ------------------------------------------------------------------------------------------
  // ODT pattern (rule odt_pattern): once set_odt() has given the programmed pattern, every
  // phase's dfi_odt of every rank must equal the union of the windows of the RD, RDA, WR and WRA
  // commands on DFI: a command to target rank t at position P drives rank r's ODT at positions
  // P + delay .. P + delay + len - 1 when bit 2t + r of its map is set. Commands are taken from
  // the DFI pins before the PHY's command delay, as the controller places ODT.
  // ------------------------------------------------------------------------------------------
  bit odt_on = 1'b0;
  int unsigned odt_map[2];  // [0] writes, [1] reads: bit 2t + r
  int unsigned odt_delay[2];
  int unsigned odt_len[2];
  bit odt_exp[NR][longint];
  int n_odt[NR];  // ODT-high phases checked per rank

  function automatic void set_odt(int unsigned wr_map, int unsigned rd_map, int unsigned wr_delay,
                                  int unsigned wr_len, int unsigned rd_delay, int unsigned rd_len);
    ensure_init();
    odt_on = 1'b1;
    odt_map = '{wr_map, rd_map};
    odt_delay = '{wr_delay, rd_delay};
    odt_len = '{wr_len, rd_len};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (odt_exp[r]) odt_exp[r].delete();
    end else if (odt_on) begin
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        longint pos;
        pos = cyc * NPH + ph;
        for (int unsigned t = 0; t < NR; t++) begin
          int unsigned d;
          if (dfi_cs_n[ph][t] !== 1'b0 || dfi_act_n[ph] !== 1'b1 || dfi_ras_n[ph] !== 1'b1 ||
              dfi_cas_n[ph] !== 1'b0)
            continue;
          d = (dfi_we_n[ph] === 1'b0) ? 0 : 1;
          for (int unsigned r = 0; r < NR; r++) begin
            if (((odt_map[d] >> (2 * t + r)) & 1) == 0) continue;
            for (int unsigned k = 0; k < odt_len[d]; k++) odt_exp[r][pos+odt_delay[d]+k] = 1'b1;
          end
        end
      end
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        longint pos;
        pos = cyc * NPH + ph;
        for (int unsigned r = 0; r < NR; r++) begin
          bit e;
          e = odt_exp[r].exists(pos);
          if (dfi_odt[ph][r] !== e)
            rep.flag("odt_pattern", $sformatf(
                     "rank %0d ODT %b at cycle %0d phase %0d, the programmed pattern gives %0d",
                     r,
                     dfi_odt[ph][r],
                     cyc,
                     ph,
                     e
                     ));
          if (e) begin
            odt_exp[r].delete(pos);
            n_odt[r]++;
          end
        end
      end
    end
  end

  // Write CRC on at the devices (rank 0's MR2 A12; every rank is programmed alike), for the
  // DFI assertions' write-burst length.
  logic wr_crc_on = 1'b0;
  always @(posedge clk) wr_crc_on <= (rk[0] != null) && rk[0].crc_en;

  // Unused inputs: the low-power wake-up code is accepted and not modelled.
  logic unused_inputs;
  assign unused_inputs = ^{dfi_lp_wakeup};

  // DFI protocol assertions (dv/sva/elb_sva_dfi.sv) on the same signals.
  elb_sva_dfi #(.CFG(CFG)) u_sva_dfi (.*);

endmodule : elb_tb_mem
