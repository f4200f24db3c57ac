// elb_txn_drain: write-drain runs and the per-bank read/write choice of the transaction pick.
//
// Function: a run starts when the valid write count reaches csr.sched.wr_hi_wm (!= 0) or while
//   drain_req_i is high; it ends when the count falls to wr_lo_wm, or earlier when the run's
//   write column grants reach max_wr_i or the cycles with a normal read eligible reach
//   rd_wait_i (both 0 = no limit; not while drain_req_i is high). After a run ended by a limit,
//   the reads valid at its end are held in a snapshot and no run starts until all of them have
//   retired (a drain request ends the hold). Per bank it chooses which pool the bank shows
//   (rules in doc/units/txn.rst, "Read/write choice and drain runs"):
//     read / hold: top read; else urgent write; else read; else write when no read is eligible
//       anywhere;
//     drain: top read; else urgent write; else prio read; else write; else read when no write
//       is eligible.
// Latency: the choice is registered with stage 1 of the pick (used by stage 2 in the next
//   cycle). drain_o and the eligible-anywhere flags are registers.
// Timing: a few gates per bank after the stage-1 ORs; 8- and 16-bit counters with compares.
module elb_txn_drain #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WCNT_W = $clog2(CFG.wr_pool + 1)
) (
    // Clock and reset
    input  logic              clk,
    input  logic              rst_n,
    // Registers and drain request
    input  logic [       5:0] hi_wm_i,
    input  logic [       5:0] lo_wm_i,
    input  logic [       7:0] max_wr_i,
    input  logic [      15:0] rd_wait_i,
    input  logic              drain_req_i,
    // Write pool occupancy and write column grants
    input  logic [WCNT_W-1:0] wr_cnt_i,
    input  logic              wr_gnt_i,
    // Read pool: entries for the hold snapshot, retirements
    input  logic [    RN-1:0] rd_snap_i,
    input  logic [    RN-1:0] rd_retire_i,
    // Stage-1 summaries of the two pools
    input  logic [    NB-1:0] rd_any_elig_i,
    input  logic [    NB-1:0] rd_any_top_i,
    input  logic [    NB-1:0] rd_any_prio_i,
    input  logic              rd_elig_any_i,
    input  logic              rd_norm_any_i,
    input  logic [    NB-1:0] wr_any_elig_i,
    input  logic [    NB-1:0] wr_any_prio_i,
    input  logic              wr_elig_any_i,
    // Per-bank choice for stage 2 (registered)
    output logic [    NB-1:0] choose_rd_o,
    output logic [    NB-1:0] choose_wr_o,
    // State for the fast path and the outputs (registered)
    output logic              drain_o,
    output logic              rd_elig_any_o,
    output logic              wr_elig_any_o
);

  localparam int unsigned CMP_W = (WCNT_W > 6) ? WCNT_W : 6;

  // ------------------------------------------------------------------------------------------
  // Watermark hysteresis; wr_hi_wm = 0 disables it
  // ------------------------------------------------------------------------------------------
  logic wm_q;
  logic wm_next;
  logic [CMP_W-1:0] cnt;
  logic [CMP_W-1:0] hi;
  logic [CMP_W-1:0] lo;

  assign cnt = CMP_W'(wr_cnt_i);
  assign hi  = CMP_W'(hi_wm_i);
  assign lo  = CMP_W'(lo_wm_i);

  always_comb begin
    if (hi == '0) begin
      wm_next = 1'b0;
    end else if (wm_q) begin
      wm_next = (cnt > lo);
    end else begin
      wm_next = (cnt >= hi);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Run state: drain_q (run in progress), run counters, hold snapshot
  // ------------------------------------------------------------------------------------------
  logic drain_q;
  logic drain_next;
  logic [7:0] run_wr_q;
  logic [7:0] run_wr_next;
  logic [15:0] rd_wait_q;
  logic [15:0] rd_wait_next;
  logic rd_norm_q;
  logic [RN-1:0] snap_q;
  logic [RN-1:0] snap_next;
  logic hold;
  logic lim_wr;
  logic lim_rd;

  assign hold = |snap_q;

  // Counters of the current run (saturating); 0 outside a run.
  always_comb begin
    run_wr_next  = run_wr_q;
    rd_wait_next = rd_wait_q;
    if (wr_gnt_i && (run_wr_q != '1)) begin
      run_wr_next = run_wr_q + 8'd1;
    end
    if (rd_norm_q && (rd_wait_q != '1)) begin
      rd_wait_next = rd_wait_q + 16'd1;
    end
  end

  assign lim_wr = (max_wr_i != '0) && (run_wr_next >= max_wr_i);
  assign lim_rd = (rd_wait_i != '0) && (rd_wait_next >= rd_wait_i);

  always_comb begin
    snap_next = snap_q & ~rd_retire_i;
    if (drain_req_i) begin
      // A forced run (refresh, self-refresh, quiesce) ends the hold.
      drain_next = 1'b1;
      snap_next  = '0;
    end else if (drain_q) begin
      drain_next = wm_next && !lim_wr && !lim_rd;
      // A run cut by a limit while writes stay above the low watermark: hold the reads.
      if (wm_next && (lim_wr || lim_rd)) begin
        snap_next = rd_snap_i & ~rd_retire_i;
      end
    end else begin
      drain_next = wm_next && !hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_q <= 1'b0;
      drain_q <= 1'b0;
      run_wr_q <= '0;
      rd_wait_q <= '0;
      rd_norm_q <= 1'b0;
      snap_q <= '0;
    end else begin
      wm_q <= wm_next;
      drain_q <= drain_next;
      run_wr_q <= (drain_q && drain_next) ? run_wr_next : '0;
      rd_wait_q <= (drain_q && drain_next) ? rd_wait_next : '0;
      rd_norm_q <= rd_norm_any_i;
      snap_q <= snap_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-bank choice from this cycle's summaries and the current run state. A bank with an
  // eligible top read (pick level 0: class HIGH or REG, the bank's top level on) shows reads in
  // every phase, ahead of its urgent writes; a write such a read waits for (RAW) leaves it not
  // eligible, so that write goes first.
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] cw;
  logic [NB-1:0] cr;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (drain_q) begin
        cw[b] = !rd_any_top_i[b] && (wr_any_prio_i[b] || (wr_any_elig_i[b] && !rd_any_prio_i[b]));
        cr[b] = !cw[b] && (rd_any_prio_i[b] || (rd_any_elig_i[b] && !wr_elig_any_i));
      end else begin
        cw[b] = !rd_any_top_i[b] && (wr_any_prio_i[b] || (wr_any_elig_i[b] && !rd_elig_any_i));
        cr[b] = !cw[b] && rd_any_elig_i[b];
      end
    end
  end

  logic [NB-1:0] choose_rd_q;
  logic [NB-1:0] choose_wr_q;
  logic rd_elig_any_q;
  logic wr_elig_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choose_rd_q   <= '0;
      choose_wr_q   <= '0;
      rd_elig_any_q <= 1'b0;
      wr_elig_any_q <= 1'b0;
    end else begin
      choose_rd_q   <= cr;
      choose_wr_q   <= cw;
      rd_elig_any_q <= rd_elig_any_i;
      wr_elig_any_q <= wr_elig_any_i;
    end
  end

  assign choose_rd_o = choose_rd_q;
  assign choose_wr_o = choose_wr_q;
  assign drain_o = drain_q;
  assign rd_elig_any_o = rd_elig_any_q;
  assign wr_elig_any_o = wr_elig_any_q;

`ifndef SYNTHESIS
  a_choose_excl :
  assert property (@(posedge clk) disable iff (!rst_n) (choose_rd_q & choose_wr_q) == '0)
  else $error("elb_txn_drain: a bank chooses both pools");

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_q && hold))
  else $error("elb_txn_drain: a run and the read hold at once");

  a_counters_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !drain_q |-> ((run_wr_q == '0) && (rd_wait_q == '0)))
  else $error("elb_txn_drain: run counters not cleared outside a run");
`endif

endmodule : elb_txn_drain
