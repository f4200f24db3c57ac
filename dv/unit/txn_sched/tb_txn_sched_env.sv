// tb_txn_sched_env: one configuration of the transaction scheduler unit test. Instantiates
// elb_txn_sched with the arbiter-side, bank-machine (index-form grants and issue registers) and
// data-buffer models and the scoreboard, and runs the phases: mixed random traffic, pool capacity
// with the read reserve, same-address ordering with and without forwarding, watermark drain, the
// two watermark boundaries, drain runs limited by MAX_WRITES and by RD_WAIT, promotion / write
// aging / write timeout with a reset in traffic, source grouping with small caps, the top level
// of high-priority reads with its guard, drain requests in grouping mode, light load (fast
// path), and the column supply rate of two banks with queued row hits (doc/units/txn.rst, timing
// rule 2: with the bank machines' registered requests and the next candidate taken in the grant
// cycle, one column command per bank every 2 core cycles, one per core cycle over two banks).
// Each phase starts from a reset and ends by serving every queued request. A watchdog fails a
// phase whose queued requests stop retiring.
`include "elb_typedefs.svh"

module tb_txn_sched_env #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "vision_main",
    parameter int unsigned HALF_PERIOD = 1250,
    parameter int unsigned PHASE_CYCLES = 3000
) (
    output logic        done_o,
    output int unsigned n_pass_o,
    output int unsigned n_fail_o
);
  import elb_pkg::*;
  import tb_txn_sched_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned RN = CFG.rd_pool;
  localparam int unsigned WN = CFG.wr_pool;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned HANG_CYCLES = 1500;
  localparam int unsigned DRAIN_CYCLES = 8000;
  localparam int unsigned ENTRY_W_L = elb_pkg::entry_w(CFG);

  logic clk;
  logic rst_n;
  int cycle;
  elb_csr_t csr;
  knobs_t knobs;
  logic ins_en;
  logic cmd_en;
  logic drain_req;

  logic ins_rd_valid;
  elb_req_t ins_rd;
  logic ins_rd_ready;
  logic ins_wr_valid;
  elb_req_t ins_wr;
  logic ins_wr_ready;
  logic [ENTRY_W_L:0] rd_free;
  logic [NB-1:0] cand_valid;
  elb_cand_t [NB-1:0] cand;
  logic [NB-1:0] cand_next_valid;
  elb_cand_t [NB-1:0] cand_next;
  logic [NB-1:0] bank_hit;
  elb_gnt_t row_gnt;
  elb_gnt_t col_gnt;
  elb_sched_req_t row_rd;
  elb_sched_req_t col_rd;
  logic drain;
  logic [CFG.num_ranks-1:0] rank_pend;
  logic cap_hit;
  elb_sched_sts_t sts;
  elb_row_issue_t row_issue;
  elb_col_issue_t col_issue;
  logic fwd_valid;
  elb_fwd_req_t fwd;
  logic fwd_ready;
  logic snoop_valid;
  elb_dram_addr_t snoop_addr;
  logic empty;
  logic flt_wr_timeout;
  logic slot_free_valid;
  logic [7:0] slot_free;
  int unsigned n_ins;
  int unsigned sb_pass;
  int unsigned sb_fail;
  int unsigned sb_valid;
  int unsigned sb_retire;
  int unsigned own_pass;
  int unsigned own_fail;

  assign n_pass_o = sb_pass + own_pass;
  assign n_fail_o = sb_fail + own_fail;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ------------------------------------------------------------------------------------------
  // Design under test and models
  // ------------------------------------------------------------------------------------------
  elb_txn_sched #(
      .CFG        (CFG),
      .req_t      (elb_req_t),
      .sched_req_t(elb_sched_req_t),
      .cand_t     (elb_cand_t),
      .gnt_t      (elb_gnt_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .fwd_req_t  (elb_fwd_req_t),
      .dram_addr_t(elb_dram_addr_t),
      .rd_fill_t  (elb_rd_fill_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .ins_rd_valid_i    (ins_rd_valid),
      .ins_rd_i          (ins_rd),
      .ins_rd_ready_o    (ins_rd_ready),
      .ins_wr_valid_i    (ins_wr_valid),
      .ins_wr_i          (ins_wr),
      .ins_wr_ready_o    (ins_wr_ready),
      .rd_free_o         (rd_free),
      .cand_valid_o      (cand_valid),
      .cand_o            (cand),
      .cand_next_valid_o (cand_next_valid),
      .cand_next_o       (cand_next),
      .bank_hit_o        (bank_hit),
      .row_rd_i          (row_gnt),
      .row_rd_o          (row_rd),
      .col_rd_i          (col_gnt),
      .col_rd_o          (col_rd),
      .row_issue_i       (row_issue),
      .col_issue_i       (col_issue),
      .fwd_valid_o       (fwd_valid),
      .fwd_o             (fwd),
      .fwd_ready_i       (fwd_ready),
      .snoop_valid_o     (snoop_valid),
      .snoop_addr_o      (snoop_addr),
      .drain_req_i       (drain_req),
      .drain_o           (drain),
      .rank_pend_o       (rank_pend),
      .empty_o           (empty),
      .cap_hit_o         (cap_hit),
      .sts_o             (sts),
      .flt_wr_timeout_o  (flt_wr_timeout),
      // Internal requests idle: no scrub read, no decoded granule, no write-back
      .cnt_clr_i         (1'b0),
      .scrub_rd_valid_i  (1'b0),
      .scrub_rd_addr_i   ('0),
      .scrub_rd_ready_o  (),
      .scrub_done_valid_o(),
      .scrub_done_ce_o   (),
      .scrub_done_ue_o   (),
      .fill_valid_i      (1'b0),
      .fill_i            ('0),
      .rmw_arm_valid_o   (),
      .rmw_arm_slot_o    (),
      .rmw_done_valid_i  (1'b0),
      .rmw_done_slot_i   ('0),
      .rmw_done_ue_i     (1'b0),
      .rmw_retry_valid_i (1'b0),
      .rmw_retry_slot_i  ('0),
      .wb_valid_i        (1'b0),
      .wb_addr_i         ('0),
      .wb_port_i         ('0),
      .wb_slot_i         ('0),
      .wb_stale_i        (1'b0),
      .wb_ready_o        (),
      .wb_drop_valid_o   (),
      .wb_drop_slot_o    (),
      .wb_lost_i         (1'b0),
      .wb_pend_i         (1'b0),
      .rmw_sts_o         ()
  );

  tb_txn_sched_arb_model #(
      .CFG        (CFG),
      .req_t      (elb_req_t),
      .col_issue_t(elb_col_issue_t),
      .fwd_req_t  (elb_fwd_req_t)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .knobs_i          (knobs),
      .en_i             (ins_en),
      .reserve_i        (csr.port.rd_hp_reserve),
      .rd_free_i        (8'(rd_free)),
      .ins_rd_valid_o   (ins_rd_valid),
      .ins_rd_o         (ins_rd),
      .ins_rd_ready_i   (ins_rd_ready),
      .ins_wr_valid_o   (ins_wr_valid),
      .ins_wr_o         (ins_wr),
      .ins_wr_ready_i   (ins_wr_ready),
      .col_issue_i      (col_issue),
      .fwd_valid_i      (fwd_valid),
      .fwd_i            (fwd),
      .fwd_ready_i      (fwd_ready),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .n_ins_o          (n_ins)
  );

  tb_txn_sched_bank_model #(
      .CFG        (CFG),
      .cand_t     (elb_cand_t),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .row_issue_t(elb_row_issue_t),
      .col_issue_t(elb_col_issue_t)
  ) u_banks (
      .clk              (clk),
      .rst_n            (rst_n),
      .knobs_i          (knobs),
      .en_i             (cmd_en),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_next_valid_i(cand_next_valid),
      .cand_next_i      (cand_next),
      .row_gnt_o        (row_gnt),
      .col_gnt_o        (col_gnt),
      .row_rd_i         (row_rd),
      .col_rd_i         (col_rd),
      .row_issue_o      (row_issue),
      .col_issue_o      (col_issue)
  );

  tb_txn_sched_dbuf_model #(
      .CFG        (CFG),
      .col_issue_t(elb_col_issue_t),
      .fwd_req_t  (elb_fwd_req_t)
  ) u_dbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .knobs_i          (knobs),
      .col_issue_i      (col_issue),
      .fwd_valid_i      (fwd_valid),
      .fwd_i            (fwd),
      .fwd_ready_o      (fwd_ready),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free)
  );

  tb_txn_sched_sb #(
      .CFG        (CFG),
      .NAME       (NAME),
      .req_t      (elb_req_t),
      .sched_req_t(elb_sched_req_t),
      .cand_t     (elb_cand_t),
      .gnt_t      (elb_gnt_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .fwd_req_t  (elb_fwd_req_t),
      .dram_addr_t(elb_dram_addr_t)
  ) u_sb (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_i            (csr),
      .ins_rd_valid_i   (ins_rd_valid),
      .ins_rd_i         (ins_rd),
      .ins_rd_ready_i   (ins_rd_ready),
      .ins_wr_valid_i   (ins_wr_valid),
      .ins_wr_i         (ins_wr),
      .ins_wr_ready_i   (ins_wr_ready),
      .rd_free_i        (rd_free),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_next_valid_i(cand_next_valid),
      .cand_next_i      (cand_next),
      .bank_hit_i       (bank_hit),
      .row_rd_i         (row_gnt),
      .row_rd_o         (row_rd),
      .col_rd_i         (col_gnt),
      .col_rd_o         (col_rd),
      .row_issue_i      (row_issue),
      .col_issue_i      (col_issue),
      .fwd_valid_i      (fwd_valid),
      .fwd_i            (fwd),
      .fwd_ready_i      (fwd_ready),
      .snoop_valid_i    (snoop_valid),
      .snoop_addr_i     (snoop_addr),
      .drain_req_i      (drain_req),
      .drain_i          (drain),
      .rank_pend_i      (rank_pend),
      .cap_hit_i        (cap_hit),
      .sts_i            (sts),
      .empty_i          (empty),
      .flt_wr_timeout_i (flt_wr_timeout),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .n_pass_o         (sb_pass),
      .n_fail_o         (sb_fail),
      .n_valid_o        (sb_valid),
      .n_retire_o       (sb_retire)
  );

  // ------------------------------------------------------------------------------------------
  // Drain request: random level changes (refresh, quiesce) when the phase asks for them.
  // ------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_req <= 1'b0;
    else if (chance_pm(knobs.drain_pct)) drain_req <= !drain_req;
  end

  // ------------------------------------------------------------------------------------------
  // Column supply rate: per bank, the distance between consecutive column commands while the
  // rate phase runs with greedy command grants (RATE_GAP, timing rule 2).
  // ------------------------------------------------------------------------------------------
  bit rate_on;
  int last_col[NB];
  int unsigned rate_cols;
  int unsigned rate_gaps_bad;
  int rate_first;
  int rate_last;
  localparam int RATE_NB = 2;
  localparam int RATE_GAP = 2;
  int rate_b[RATE_NB];
  int rate_b_first[RATE_NB];

  always @(posedge clk) begin
    if (rst_n && rate_on && row_issue.valid && $test$plusargs("TXN_DEBUG")) begin
      $display("[%s] rate: cycle %0d row command %0d of bank %0d", NAME, cycle, row_issue.cmd,
               row_issue.bank);
    end
  end

  always @(posedge clk) begin
    if (rst_n && rate_on && col_issue.valid) begin
      int b;
      b = (int'(col_issue.req.addr.rank) * CFG.num_bg + int'(col_issue.req.addr.bg)) * BPG +
          int'(col_issue.req.addr.ba);
      if (last_col[b] < 0) begin
        for (int i = 0; i < RATE_NB; i++) if (b == rate_b[i]) rate_b_first[i] = cycle;
      end
      if (last_col[b] >= 0 && (cycle - last_col[b]) != RATE_GAP) begin
        rate_gaps_bad++;
        $display("[%s] ERROR cycle %0d: rate: bank %0d column %0d cycles after its previous one",
                 NAME, cycle, b, cycle - last_col[b]);
      end
      if ($test$plusargs("TXN_DEBUG"))
        $display("[%s] rate: cycle %0d column of bank %0d", NAME, cycle, b);
      last_col[b] = cycle;
      if (rate_first < 0) rate_first = cycle;
      rate_last = cycle;
      rate_cols++;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  function automatic knobs_t base_knobs();
    knobs_t k;
    k = '0;
    k.rd_pct = 50;
    k.wr_pct = 35;
    // Every write is full: a partial write becomes a read-modify-write whose internal read and
    // merge this bench does not model (the top-level partial_write test covers them).
    k.full_pct = 100;
    k.hp_pct = 10;
    k.cls3_pct = 3;
    k.nrows = 3;
    k.ncols = 4;
    k.max_ins = 0;
    k.cmd_pct = 70;
    k.ap_pct = 10;
    k.idle_pre_pct = 5;
    k.prea_pct = 3;
    k.stall_pct = 10;
    k.fwd_rdy_pct = 60;
    k.drain_pct = 0;
    k.rcd = 3;
    k.rp = 3;
    k.hold_cycles = 0;
    k.greedy = 0;
    k.nids = 0;
    k.bank_mask = '0;
    for (int b = 0; b < NB; b++) k.bank_mask[b] = 1'b1;
    return k;
  endfunction

  function automatic elb_csr_t base_csr();
    elb_csr_t c;
    c = '0;
    c.sched.pick_mode = ELB_PICK_FRFCFS;
    c.sched.wr_hi_wm = '0;
    c.sched.wr_lo_wm = '0;
    c.sched.promote_cycles = '0;
    c.sched.fwd_en = 1'b1;
    c.sched.group_cap = 8'd8;
    c.sched.drain_max_wr = '0;
    c.sched.drain_rd_wait = '0;
    c.port.wr_timeout = '0;
    return c;
  endfunction

  // A few banks, chosen at random.
  function automatic logic [63:0] few_banks(input int n);
    logic [63:0] m;
    m = '0;
    for (int i = 0; i < n; i++) m[$urandom%NB] = 1'b1;
    return m;
  endfunction

  task automatic do_reset();
    #(urange(1, 2 * HALF_PERIOD - 1));
    rst_n = 1'b0;
    repeat (int'(urange(2, 4))) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Runs traffic for n cycles (optionally with a reset at a random point), then serves every
  // queued request with insertions off.
  task automatic run_phase(input string pname, input int n, input bit reset_mid);
    int idle;
    int last_ret;
    int rst_at;
    bit hang;
    int unsigned fail0;
    fail0 = n_fail_o;
    $display("[%s] phase %s: promote %0d wm %0d/%0d fwd_en %0d wr_timeout %0d pick_mode %0d \
cap %0d max_wr %0d rd_wait %0d",
             NAME, pname, csr.sched.promote_cycles, csr.sched.wr_hi_wm, csr.sched.wr_lo_wm,
             csr.sched.fwd_en, csr.port.wr_timeout, csr.sched.pick_mode, csr.sched.group_cap,
             csr.sched.drain_max_wr, csr.sched.drain_rd_wait);
    do_reset();
    ins_en = 1'b1;
    cmd_en = (knobs.hold_cycles == 0);
    rst_at = reset_mid ? int'(urange(n / 4, 3 * n / 4)) : -1;
    idle = 0;
    last_ret = -1;
    hang = 1'b0;
    for (int i = 0; i < n + DRAIN_CYCLES && !hang; i++) begin
      @(posedge clk);
      if (i == knobs.hold_cycles) cmd_en = 1'b1;
      if (i == rst_at) begin
        do_reset();
        $display("[%s] phase %s: reset in traffic at cycle %0d", NAME, pname, i);
      end
      if (i == n) begin
        ins_en = 1'b0;
        knobs.col_hold = 0;
      end
      if (i > n && sb_valid == 0 && !ins_rd_valid && !ins_wr_valid) break;
      if (sb_valid == 0 || int'(sb_retire) != last_ret || !cmd_en) idle = 0;
      else idle++;
      last_ret = int'(sb_retire);
      if (idle > int'(HANG_CYCLES) + int'(csr.sched.promote_cycles)) begin
        hang = 1'b1;
        own_fail++;
        $display("[%s] ERROR cycle %0d: watchdog: %0d queued requests, none retired for %0d \
cycles",
                 NAME, cycle, sb_valid, idle);
      end
    end
    if (!hang) begin
      if (sb_valid != 0) begin
        own_fail++;
        $display("[%s] ERROR: phase %s ends with %0d requests still queued", NAME, pname, sb_valid);
      end else begin
        own_pass++;
      end
    end
    repeat (8) @(posedge clk);
    $display("[%s] phase %s done: %0d insertions, %0d retirements, %0d new failures", NAME, pname,
             n_ins, sb_retire, n_fail_o - fail0);
  endtask

  task automatic rate_phase();
    int unsigned n;
    bit ok;
    knobs = base_knobs();
    csr = base_csr();
    // Two banks in bank groups 0 and 1.
    rate_b[0] = int'($urandom % BPG);
    rate_b[1] = BPG + int'($urandom % BPG);
    knobs.bank_mask = '0;
    for (int i = 0; i < RATE_NB; i++) knobs.bank_mask[rate_b[i]] = 1'b1;
    knobs.wr_pct = 0;
    knobs.rd_pct = 100;
    knobs.hp_pct = 0;
    knobs.cls3_pct = 0;
    knobs.nrows = 1;
    knobs.ncols = 16;
    n = (RN > 48) ? 48 : RN;
    knobs.max_ins = n;
    knobs.hold_cycles = 80;
    knobs.greedy = 1;
    knobs.rr_banks = 1;
    knobs.stall_pct = 0;
    knobs.ap_pct = 0;
    knobs.idle_pre_pct = 0;
    knobs.prea_pct = 0;
    for (int b = 0; b < NB; b++) last_col[b] = -1;
    for (int i = 0; i < RATE_NB; i++) rate_b_first[i] = -1;
    rate_cols = 0;
    rate_gaps_bad = 0;
    rate_first = -1;
    rate_last = -1;
    rate_on = 1'b1;
    run_phase("column rate", 120, 1'b0);
    rate_on = 1'b0;
    // The banks start within two cycles of each other (their ACTs take consecutive row slots)
    // and then each gets a column every RATE_GAP cycles, so together one column per cycle.
    ok = (rate_cols == n) && (rate_gaps_bad == 0);
    for (int i = 0; i < RATE_NB; i++)
      ok &= (rate_b_first[i] >= 0) && (rate_b_first[i] <= rate_first + RATE_NB - 1);
    if (ok) own_pass++;
    else own_fail++;
    $display("[%s] rate: %0d columns of %0d banks in %0d cycles (expected %0d), first columns \
in %0d and %0d, %0d gaps other than %0d cycles",
             NAME, rate_cols, RATE_NB, rate_last - rate_first + 1, n, rate_b_first[0],
             rate_b_first[1], rate_gaps_bad, RATE_GAP);
  endtask

  initial begin
    rst_n = 1'b1;
    done_o = 1'b0;
    own_pass = 0;
    own_fail = 0;
    ins_en = 1'b0;
    cmd_en = 1'b0;
    rate_on = 1'b0;
    knobs = base_knobs();
    csr = base_csr();
    #1;
    rst_n = 1'b0;
    #(4 * HALF_PERIOD);

    // Mixed random traffic.
    knobs = base_knobs();
    csr   = base_csr();
    run_phase("mixed", PHASE_CYCLES, 1'b0);

    // Pool capacity and the read reserve: offers every cycle, slow command side, so both pools
    // fill; normal and low reads stop at the reserve, high-priority reads take the last entries.
    knobs = base_knobs();
    knobs.rd_pct = 100;
    knobs.wr_pct = 100;
    knobs.hp_pct = 25;
    knobs.cmd_pct = 15;
    knobs.hold_cycles = 300;
    csr = base_csr();
    csr.port.rd_hp_reserve = 7'(urange(2, RN / 4));
    run_phase("pool capacity and read reserve", PHASE_CYCLES, 1'b0);

    // Same-address ordering: few banks, one row, two columns; forwarding on.
    knobs = base_knobs();
    knobs.bank_mask = few_banks(3);
    knobs.nrows = 1;
    knobs.ncols = 2;
    knobs.rd_pct = 60;
    knobs.wr_pct = 50;
    knobs.full_pct = 100;
    csr = base_csr();
    run_phase("ordering, forwarding", PHASE_CYCLES, 1'b1);

    // Same-address ordering with forwarding off, slow forwarding side.
    knobs.fwd_rdy_pct = 20;
    knobs.nrows = 2;
    csr.sched.fwd_en = 1'b0;
    run_phase("ordering, no forwarding", PHASE_CYCLES, 1'b0);

    // Watermark drain.
    knobs = base_knobs();
    knobs.wr_pct = 70;
    knobs.rd_pct = 45;
    knobs.cmd_pct = 45;
    knobs.bank_mask = few_banks(6);
    csr = base_csr();
    csr.sched.wr_hi_wm = 6'((WN * 3) / 4);
    csr.sched.wr_lo_wm = 6'(WN / 4);
    run_phase("watermark drain", PHASE_CYCLES, 1'b0);

    // Watermark boundaries: exactly wr_hi_wm writes are queued with the commands held (drain
    // on although reads are eligible), then writes issue down to exactly wr_lo_wm while reads
    // are held (drain off). Reads and writes use different addresses, so nothing orders them.
    knobs = base_knobs();
    knobs.rd_pct = 100;
    knobs.wr_pct = 100;
    knobs.hp_pct = 0;
    knobs.cls3_pct = 0;
    knobs.max_wr = WN / 2;
    knobs.split_cols = 1;
    knobs.ncols = 8;
    knobs.nrows = 2;
    knobs.bank_mask = few_banks(4);
    knobs.hold_cycles = 150;
    knobs.col_hold = 1;
    knobs.wr_col_budget = WN / 2 - WN / 8;
    knobs.stall_pct = 0;
    knobs.idle_pre_pct = 0;
    knobs.prea_pct = 0;
    knobs.ap_pct = 0;
    csr = base_csr();
    csr.sched.wr_hi_wm = 6'(WN / 2);
    csr.sched.wr_lo_wm = 6'(WN / 8);
    run_phase("watermark boundaries", 600, 1'b0);

    // Drain runs limited by MAX_WRITES, then by RD_WAIT, writes offered above the low watermark
    // while reads keep arriving.
    knobs = base_knobs();
    knobs.wr_pct = 80;
    knobs.rd_pct = 50;
    knobs.cmd_pct = 60;
    knobs.bank_mask = few_banks(6);
    csr = base_csr();
    csr.sched.wr_hi_wm = 6'(WN / 2);
    csr.sched.wr_lo_wm = 6'(WN / 8);
    csr.sched.drain_max_wr = 8'(urange(2, 6));
    run_phase("drain runs, MAX_WRITES", PHASE_CYCLES, 1'b0);
    csr.sched.drain_max_wr  = '0;
    csr.sched.drain_rd_wait = 16'(urange(8, 40));
    run_phase("drain runs, RD_WAIT", PHASE_CYCLES, 1'b0);
    csr.sched.drain_max_wr = 8'(urange(3, 8));
    knobs.drain_pct = 4;
    run_phase("drain runs, both limits and drain requests", PHASE_CYCLES, 1'b0);

    // Source grouping: few banks and rows, few sources (ports and two IDs), small caps.
    for (int c = 1; c <= 3; c++) begin
      knobs = base_knobs();
      knobs.bank_mask = few_banks(3);
      knobs.nrows = 1 + c % 2;
      knobs.ncols = 8;
      knobs.nids = 2;
      knobs.rd_pct = 80;
      knobs.wr_pct = 30;
      knobs.hp_pct = 3;
      knobs.cmd_pct = 50;
      csr = base_csr();
      csr.sched.pick_mode = ELB_PICK_GROUPING;
      csr.sched.group_cap = 8'(c);
      csr.sched.wr_hi_wm = 6'(WN / 2);
      csr.sched.wr_lo_wm = 6'(WN / 8);
      run_phase($sformatf("source grouping, cap %0d", c), PHASE_CYCLES, 1'b0);
    end

    // Promotion, write aging and write timeout; a reset in traffic.
    knobs = base_knobs();
    knobs.rd_pct = 80;
    knobs.wr_pct = 30;
    knobs.hp_pct = 20;
    knobs.cmd_pct = 35;
    knobs.bank_mask = few_banks(4);
    csr = base_csr();
    csr.sched.promote_cycles = 12'(urange(30, 120));
    csr.port.wr_timeout = 16'(urange(60, 200));
    run_phase("promotion and timeout", PHASE_CYCLES, 1'b1);

    // Top level and its guard: many high-priority reads in two banks beside promoted reads and
    // aged writes (short promotion threshold), so that runs of top grants pass eligible level-1
    // entries and reach the guard's limit.
    knobs = base_knobs();
    knobs.rd_pct = 90;
    knobs.wr_pct = 30;
    knobs.hp_pct = 60;
    knobs.cmd_pct = 40;
    knobs.bank_mask = few_banks(2);
    csr = base_csr();
    csr.sched.promote_cycles = 12'(urange(20, 60));
    run_phase("top level and its guard", PHASE_CYCLES, 1'b0);
    // The same in one bank with most reads high priority and a short promotion threshold, so
    // that the small pools of dashcam_lite also hold runs of more than ELB_TOP_RUN_BANK top
    // reads beside a promoted read or an aged write.
    knobs = base_knobs();
    knobs.rd_pct = 95;
    knobs.wr_pct = 20;
    knobs.hp_pct = 80;
    knobs.cmd_pct = 40;
    knobs.bank_mask = few_banks(1);
    csr = base_csr();
    csr.sched.promote_cycles = 12'(urange(10, 25));
    run_phase("top level and its guard, one bank", PHASE_CYCLES, 1'b0);

    // Drain requests, grouping mode.
    knobs = base_knobs();
    knobs.drain_pct = 15;
    knobs.bank_mask = few_banks(8);
    csr = base_csr();
    csr.sched.pick_mode = ELB_PICK_GROUPING;
    csr.sched.promote_cycles = 12'(urange(200, 400));
    run_phase("drain request, grouping mode", PHASE_CYCLES, 1'b0);

    // Light load over all banks: mostly empty-bank insertions.
    knobs = base_knobs();
    knobs.rd_pct = 12;
    knobs.wr_pct = 8;
    knobs.cmd_pct = 90;
    knobs.drain_pct = 3;
    csr = base_csr();
    run_phase("light load", PHASE_CYCLES, 1'b0);

    rate_phase();

    $display("[%s] %0d passed, %0d failed", NAME, n_pass_o, n_fail_o);
    u_sb.report();
    for (int k = 0; k <= 29; k++) begin
      if (u_sb.n_kind(k) == 0) begin
        own_fail++;
        $display("[%s] ERROR: no checked events of kind %0d", NAME, k);
      end
    end
    done_o = 1'b1;
  end
endmodule : tb_txn_sched_env
