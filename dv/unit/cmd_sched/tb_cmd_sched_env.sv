// tb_cmd_sched_env: one configuration of the command scheduler unit test. Instantiates
// elb_cmd_sched with the bank-machine and pool-read model, the maintenance-source models and the
// independent checker, and runs the phases: register reset timing with traffic, column
// throughput to alternating bank groups (directed: every core cycle at ccd_s = 1 for a long run,
// the count asserted), random timing with maintenance and act_block_i, auto-precharge inside the
// tRAS lockout followed by maintenance, insertion stamps across the wrap, and stamps over the
// whole range. Each phase starts from a reset. A watchdog fails a phase whose queued requests or
// maintenance requests stop being served. The bank requests are registers with order keys one
// cycle ahead (doc/units/cmd.rst, "Priority"); there is no idle-bank ACT bypass.
`include "elb_typedefs.svh"

module tb_cmd_sched_env #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "vision_main",
    parameter bit DASHCAM = 1'b0,
    parameter int unsigned HALF_PERIOD = 1250,
    parameter int unsigned RANDOM_PHASES = 8,
    parameter int unsigned PHASE_CYCLES = 12000
) (
    output logic        done_o,
    output int unsigned n_pass_o,
    output int unsigned n_fail_o
);
  import elb_pkg::*;
  import tb_cmd_sched_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned HANG_CYCLES = 3000;
  localparam int unsigned MAINT_HANG = 4000;

  logic clk;
  logic rst_n;
  int cycle;
  elb_csr_t csr;
  knobs_t knobs;
  logic pick_en;

  logic [NB-1:0] bank_req_valid;
  elb_bank_req_t [NB-1:0] bank_req;
  logic [NB-1:0] key_real;
  logic [NB-1:0] key_hp;
  logic [NB-1:0] key_top;
  logic [NB-1:0][CFG.ts_w-1:0] key_ts;
  logic [NR-1:0] act_block;
  elb_gnt_t row_gnt;
  elb_gnt_t col_gnt;
  elb_sched_req_t row_rd;
  elb_sched_req_t col_rd;
  logic [NM-1:0] maint_valid;
  elb_maint_req_t [NM-1:0] maint_req;
  logic [NM-1:0] maint_ready;
  logic [NM-1:0][NR-1:0] maint_stop;
  logic [NR-1:0] drain;
  elb_row_issue_t row_issue;
  elb_col_issue_t col_issue;
  int unsigned queued;
  int unsigned maint_wait_max;
  int unsigned maint_granted;
  int unsigned chk_pass;
  int unsigned chk_fail;
  int unsigned n_col;
  int unsigned n_row;
  int unsigned n_maint;
  int unsigned n_drop;
  int unsigned n_topcol;
  int unsigned n_topoff;
  int unsigned own_pass;
  int unsigned own_fail;

  assign n_pass_o = chk_pass + own_pass;
  assign n_fail_o = chk_fail + own_fail;

  function automatic int unsigned errs();
    return chk_fail + own_fail;
  endfunction

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ------------------------------------------------------------------------------------------
  // Design under test and models
  // ------------------------------------------------------------------------------------------
  elb_cmd_sched #(
      .CFG        (CFG),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .maint_req_t(elb_maint_req_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .bank_req_valid_i(bank_req_valid),
      .bank_req_i      (bank_req),
      .key_real_i      (key_real),
      .key_vic_i       ('0),
      .key_hp_i        (key_hp),
      .key_top_i       (key_top),
      .key_ts_i        (key_ts),
      .act_block_i     (act_block),
      .row_gnt_o       (row_gnt),
      .col_gnt_o       (col_gnt),
      .row_rd_i        (row_rd),
      .col_rd_i        (col_rd),
      .vic_row_i       ('0),
      .maint_valid_i   (maint_valid),
      .maint_i         (maint_req),
      .maint_ready_o   (maint_ready),
      .maint_stop_i    (maint_stop),
      .row_issue_o     (row_issue),
      .col_issue_o     (col_issue)
  );

  tb_cmd_sched_bank_model #(
      .CFG        (CFG),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .row_issue_t(elb_row_issue_t)
  ) u_banks (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .knobs_i         (knobs),
      .cycle_i         (cycle),
      .drain_i         (drain),
      .bank_req_valid_o(bank_req_valid),
      .bank_req_o      (bank_req),
      .key_real_o      (key_real),
      .key_hp_o        (key_hp),
      .key_top_o       (key_top),
      .key_ts_o        (key_ts),
      .row_gnt_i       (row_gnt),
      .col_gnt_i       (col_gnt),
      .row_rd_o        (row_rd),
      .col_rd_o        (col_rd),
      .row_issue_i     (row_issue),
      .queued_o        (queued)
  );

  tb_cmd_sched_maint_model #(
      .CFG        (CFG),
      .maint_req_t(elb_maint_req_t)
  ) u_maint (
      .clk          (clk),
      .rst_n        (rst_n),
      .knobs_i      (knobs),
      .maint_valid_o(maint_valid),
      .maint_o      (maint_req),
      .maint_ready_i(maint_ready),
      .maint_stop_o (maint_stop),
      .drain_o      (drain),
      .wait_max_o   (maint_wait_max),
      .n_granted_o  (maint_granted)
  );

  tb_cmd_sched_chk #(
      .CFG        (CFG),
      .NAME       (NAME),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .maint_req_t(elb_maint_req_t),
      .row_issue_t(elb_row_issue_t),
      .col_issue_t(elb_col_issue_t)
  ) u_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .cycle_i         (cycle),
      .pick_en_i       (pick_en),
      .bank_req_valid_i(bank_req_valid),
      .bank_req_i      (bank_req),
      .key_real_i      (key_real),
      .key_hp_i        (key_hp),
      .key_top_i       (key_top),
      .key_ts_i        (key_ts),
      .act_block_i     (act_block),
      .row_gnt_i       (row_gnt),
      .col_gnt_i       (col_gnt),
      .row_rd_i        (row_rd),
      .col_rd_i        (col_rd),
      .maint_valid_i   (maint_valid),
      .maint_i         (maint_req),
      .maint_ready_i   (maint_ready),
      .maint_stop_i    (maint_stop),
      .row_issue_i     (row_issue),
      .col_issue_i     (col_issue),
      .n_pass_o        (chk_pass),
      .n_fail_o        (chk_fail),
      .n_col_o         (n_col),
      .n_row_o         (n_row),
      .n_maint_o       (n_maint),
      .n_drop_o        (n_drop),
      .n_topcol_o      (n_topcol),
      .n_topoff_o      (n_topoff)
  );

  // act_block_i: a pending refresh of a rank, toggled at random when the phase asks for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_block <= '0;
    else
      for (int r = 0; r < NR; r++)
      if (($urandom % 1000) < knobs.act_block_pm) act_block[r] <= !act_block[r];
  end

  // ------------------------------------------------------------------------------------------
  // Watchdog: queued requests or a maintenance request must keep being served.
  // ------------------------------------------------------------------------------------------
  int unsigned idle_cnt;
  bit hang;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cnt <= 0;
    end else begin
      if (row_issue.valid || col_issue.valid || (queued == 0)) idle_cnt <= 0;
      else idle_cnt <= idle_cnt + 1;
      if (!hang && ((idle_cnt > HANG_CYCLES) || (maint_wait_max > MAINT_HANG))) begin
        hang = 1'b1;
        $display("[%s] ERROR cycle %0d: watchdog: no command for %0d cycles with %0d queued, \
longest maintenance wait %0d",
                 NAME, cycle, idle_cnt, queued, maint_wait_max);
        u_chk.dump_maint();
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  function automatic knobs_t base_knobs();
    knobs_t k;
    k = '0;
    k.bank_mask = '1;
    k.arr_pct = 8'd20;
    k.wr_pct = 8'd35;
    k.hp_pct = 8'd10;
    k.top_pct = 8'd50;
    k.ap_pct = 8'd15;
    k.drop_pct = 8'd10;
    k.swap_pct = 8'd10;
    k.idle_pre_pct = 8'd3;
    k.nrows = 8'd2;
    k.maint_gap = 16'd3000;
    k.maint_en = 1'b0;
    k.wild_ts = 1'b0;
    return k;
  endfunction

  function automatic knobs_t rand_knobs();
    knobs_t k;
    k = base_knobs();
    k.bank_mask = (($urandom % 3) == 0) ? 32'($urandom) : '1;
    k.arr_pct = 8'(urange(2, 80));
    k.wr_pct = 8'(urange(0, 100));
    k.hp_pct = 8'(urange(0, 40));
    k.top_pct = 8'(urange(0, 100));
    k.ap_pct = 8'(urange(0, 50));
    k.drop_pct = 8'(urange(0, 30));
    k.swap_pct = 8'(urange(0, 30));
    k.idle_pre_pct = 8'(urange(0, 10));
    k.nrows = 8'(urange(0, 4));
    k.maint_gap = 16'(urange(200, 3000));
    k.maint_en = 1'b1;
    k.act_block_pm = (($urandom % 2) == 0) ? 8'(urange(1, 20)) : 8'd0;
    return k;
  endfunction

  task automatic start_phase(input elb_timing_t tm, input knobs_t k);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    csr = '0;
    csr.tm = tm;
    knobs = k;
    pick_en = 1'b1;
    hang = 1'b0;
    if ($test$plusargs("SHOW_TM")) $display("[%s] tm %s", NAME, tm_str(tm));
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic end_phase(input string what, input int unsigned cycles, input int unsigned f0);
    automatic int unsigned c0 = n_col;
    automatic int unsigned r0 = n_row;
    automatic int unsigned m0 = n_maint;
    automatic int unsigned g0 = maint_granted;
    repeat (cycles) @(posedge clk);
    if (hang) own_fail++;
    else own_pass++;
    $display("[%s] phase %-34s %6d cycles: %6d column, %6d row, %5d maintenance commands \
(%0d maintenance grants), %0d errors", NAME,
             what, cycles, n_col - c0, n_row - r0, n_maint - m0, maint_granted - g0, errs() - f0);
  endtask

  // Column stream to banks of one rank, alternating bank groups: one column per ccd_s cycles.
  // With ccd_s = 1 (vision_main) a column command is granted in every cycle of the window.
  task automatic throughput_phase(input string what, input int unsigned nbg, input bit writes);
    automatic knobs_t k = base_knobs();
    automatic elb_timing_t tm = reset_timing(DASHCAM);
    automatic int unsigned f0 = errs();
    automatic int unsigned window = 8000;
    automatic int unsigned c0;
    automatic int unsigned got;
    automatic int unsigned want;
    k.bank_mask = '0;
    for (int unsigned bg = 0; bg < nbg; bg++) k.bank_mask[bg*BPG] = 1'b1;
    k.arr_pct = 8'd100;
    k.wr_pct = writes ? 8'd100 : 8'd0;
    k.hp_pct = 8'd0;
    k.ap_pct = 8'd0;
    k.drop_pct = 8'd0;
    k.swap_pct = 8'd0;
    k.idle_pre_pct = 8'd0;
    k.nrows = 8'd0;
    start_phase(tm, k);
    repeat (200) @(posedge clk);
    c0 = n_col;
    repeat (window) @(posedge clk);
    got  = n_col - c0;
    want = window / tdist(tm.ccd_s);
    if ((tdist(tm.ccd_s) == 1) ? (got != want) : (got + 1 < want)) begin
      own_fail++;
      $display("[%s] ERROR throughput %s: %0d column commands in %0d cycles, expected %0d \
(ccd_s %0d)", NAME,
               what, got, window, want, tdist(tm.ccd_s));
    end else begin
      own_pass++;
    end
    $display("[%s] phase %-34s %0d column commands in %0d cycles (ccd_s %0d: %0d expected%s), \
%0d errors",
             NAME, what, got, window, tdist(tm.ccd_s), want, (tdist(tm.ccd_s
             ) == 1) ? ", one per cycle" : "", errs() - f0);
  endtask

  initial begin
    automatic knobs_t k;
    automatic elb_timing_t tm;
    done_o = 1'b0;
    own_pass = 0;
    own_fail = 0;
    rst_n = 1'b0;
    csr = '0;
    knobs = '0;
    pick_en = 1'b0;
    hang = 1'b0;

    // Register reset timing, bank traffic only, then with maintenance.
    k = base_knobs();
    start_phase(reset_timing(DASHCAM), k);
    end_phase("reset timing, bank traffic", PHASE_CYCLES, errs());
    k = base_knobs();
    k.maint_en = 1'b1;
    start_phase(reset_timing(DASHCAM), k);
    end_phase("reset timing, with maintenance", PHASE_CYCLES, errs());

    // Column throughput to alternating bank groups.
    throughput_phase("throughput RD, 2 bank groups", 2, 1'b0);
    throughput_phase("throughput WR, 2 bank groups", 2, 1'b1);
    throughput_phase($sformatf("throughput RD, %0d bank groups", CFG.num_bg), CFG.num_bg, 1'b0);

    // Random timing, random traffic, maintenance.
    for (int unsigned p = 0; p < RANDOM_PHASES; p++) begin
      k = rand_knobs();
      start_phase(rand_timing(), k);
      end_phase($sformatf("random %0d", p), PHASE_CYCLES, errs());
    end

    // Auto-precharge inside the tRAS lockout (RDA / WRA soon after the ACT, long ras), then
    // maintenance commands that need idle banks: the idle bound is the internal precharge plus
    // rp, later than RDA / WRA to ACT.
    for (int unsigned p = 0; p < 2; p++) begin
      k = rand_knobs();
      k.ap_pct = 8'd90;
      k.arr_pct = 8'd40;
      k.maint_gap = 16'd150;
      tm = rand_timing();
      tm.rcd = 8'(urange(1, 3));
      tm.rtp = 8'(urange(1, 3));
      tm.wtp = 8'(urange(1, 4));
      tm.rp = 8'(urange(2, 8));
      tm.ras = 8'(urange(12, 24));
      tm.rc = 8'(tdist(tm.ras) + tdist(tm.rp));
      tm.rda_act = 8'(tdist(tm.rtp) + tdist(tm.rp));
      tm.wra_act = 8'(tdist(tm.wtp) + tdist(tm.rp));
      start_phase(tm, k);
      end_phase($sformatf("auto-precharge in tRAS lockout %0d", p), PHASE_CYCLES / 2, errs());
    end

    // Insertion stamps across the stamp wrap (a phase longer than the range), and stamps over
    // the whole range (ages of any value).
    k = rand_knobs();
    k.arr_pct = 8'd60;
    start_phase(rand_timing(), k);
    end_phase("time stamps across the wrap", PHASE_CYCLES / 2, errs());
    k = rand_knobs();
    k.wild_ts = 1'b1;
    start_phase(rand_timing(), k);
    end_phase("time stamps over the whole range", PHASE_CYCLES / 2, errs());

    // Top run guard (doc/units/cmd.rst, "Priority"): every request high priority and most reads
    // top, so that runs of top column grants pass eligible requests that are not top and reach
    // ELB_TOP_RUN_CMD.
    for (int unsigned p = 0; p < 3; p++) begin
      k = base_knobs();
      k.arr_pct = 8'(urange(60, 100));
      k.wr_pct = 8'(urange(3, 10));
      k.hp_pct = 8'd100;
      k.top_pct = 8'(urange(80, 95));
      k.nrows = 8'd0;
      k.maint_en = (p == 2);
      start_phase((p < 2) ? reset_timing(DASHCAM) : rand_timing(), k);
      end_phase($sformatf("top run guard %0d", p), PHASE_CYCLES / 2, errs());
    end

    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    $display("[%s] %0d column winners dropped by a maintenance grant of their rank", NAME, n_drop);
    $display("[%s] %0d column grants of top requests, %0d orders with the top run guard off", NAME,
             n_topcol, n_topoff);
    if (n_topoff == 0) begin
      own_fail++;
      $display("[%s] ERROR: the top run guard never reached its limit (rule 1b off unchecked)",
               NAME);
    end
    done_o = 1'b1;
  end

endmodule : tb_cmd_sched_env
