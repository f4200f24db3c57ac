// elb_safety_wret: retention FIFO of the write-CRC retry (doc/units/safety.rst, "Write-CRC
//   retry", "Retention").
// Function: flop FIFO of DEPTH entries in issue order behind the replay buffer: writes and held
//   reads that left the replay buffer, each with its issue time. The head leaves when its age is
//   above win_i (CRC window; 0 with retention off) while rel_en_i, or at once in a flush; an
//   entry pushed into an empty FIFO that is already due leaves in the same cycle (bypass), so
//   with a zero window the FIFO adds no cycle. Entry idx_i positions after the head is shown on
//   entry_o for the replay. cmp_hit_o: some retained write has the granule of cmp_e_i.
//   Parity: PARITY_W interleaved bits per entry, computed on entry, checked when a stored entry
//   leaves and when the replay reads it (rd_chk_i); perr_o pulses the next cycle.
// Latency: a pushed entry that is not due can leave from the next cycle; rel_valid_o and
//   head_rd_rel_o are combinational (head_rd_rel_o from registered state only).
// Handshakes: the owner pushes only when full_o is low or the head leaves in that cycle
//   (assertion a_no_overflow).
module elb_safety_wret #(
    parameter int unsigned DEPTH = 16,
    parameter type entry_t = logic,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic               clk,
    input  logic               rst_n,
    // CRC window (core cycles) and the replay buffer's time base
    input  logic   [      7:0] win_i,
    input  logic   [      7:0] now_i,
    // Entry moving in from the replay buffer: entry, issue time, a held read (else a write)
    input  logic               push_i,
    input  entry_t             push_e_i,
    input  logic   [      7:0] push_ts_i,
    input  logic               push_rd_i,
    // Mode: normal leaving; flush (with reads lost)
    input  logic               rel_en_i,
    input  logic               flush_i,
    input  logic               flush_err_i,
    // Leaving entry: a held read (else a write), reads lost; a stored read leaves this cycle
    output logic               rel_valid_o,
    output entry_t             rel_o,
    output logic               rel_rd_o,
    output logic               rel_err_o,
    output logic               head_rd_rel_o,
    // Occupancy
    output logic               full_o,
    output logic   [CNT_W-1:0] count_o,
    // Random read for the replay, with its parity check, and the parity error pulse
    input  logic   [PTR_W-1:0] idx_i,
    output entry_t             entry_o,
    input  logic               rd_chk_i,
    output logic               perr_o,
    // Granule compare of a recorded read against the retained writes
    input  entry_t             cmp_e_i,
    output logic               cmp_hit_o
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [7:0] ts_t;

  localparam int unsigned PARITY_W = 4;
  localparam int unsigned E_W = $bits(entry_t);

  typedef logic [PARITY_W-1:0] par_t;

  if (DEPTH < 4 || (1 << PTR_W) != DEPTH) begin : g_chk_depth
    $error("elb_safety_wret: DEPTH must be a power of two of at least 4, got %0d", DEPTH);
  end

  // ------------------------------------------------------------------------------------------
  // Storage and pointers
  // ------------------------------------------------------------------------------------------
  entry_t [DEPTH-1:0] mem_q;
  par_t [DEPTH-1:0] par_q;
  ts_t [DEPTH-1:0] ts_q;
  logic [DEPTH-1:0] rd_q;  // a held read (else a write)
  logic [DEPTH-1:0] vld_q;  // entry stored (granule compare)
  ptr_t head_q;
  ptr_t tail_q;
  cnt_t count_q;

  entry_t head_e;
  par_t push_par;
  par_t head_par;
  par_t read_par;
  ts_t head_age;
  ts_t push_age;
  logic empty;
  logic head_pop;
  logic bypass;
  logic store;

  assign head_e = mem_q[head_q];
  assign empty = (count_q == '0);
  assign head_age = now_i - ts_q[head_q];
  assign push_age = now_i - push_ts_i;

  // The stored head leaves when due; a push into an empty FIFO that is due passes straight on.
  // Due means above the window: releases may still run in the first cycle an alert is in the
  // input register (the sequencer stops them from the next), so a write whose alert comes
  // exactly Wc cycles after its issue is still retained then. An entry from the replay buffer is
  // at least 1 cycle old, so a zero window passes every entry on at once.
  assign head_pop = !empty && (flush_i || (rel_en_i && (head_age > win_i)));
  assign bypass = empty && push_i && (flush_i || (rel_en_i && (push_age > win_i)));
  assign store = push_i && !bypass;

  elb_parity #(
      .W (E_W),
      .PW(PARITY_W)
  ) u_push_par (
      .d_i     (E_W'(push_e_i)),
      .parity_o(push_par)
  );

  elb_parity #(
      .W (E_W),
      .PW(PARITY_W)
  ) u_head_par (
      .d_i     (E_W'(head_e)),
      .parity_o(head_par)
  );

  elb_parity #(
      .W (E_W),
      .PW(PARITY_W)
  ) u_read_par (
      .d_i     (E_W'(entry_o)),
      .parity_o(read_par)
  );

  // Datapath: written at entry, no reset needed (vld_q and count_q qualify every read).
  always_ff @(posedge clk) begin
    if (store) begin
      mem_q[tail_q] <= push_e_i;
      par_q[tail_q] <= push_par;
      ts_q[tail_q]  <= push_ts_i;
      rd_q[tail_q]  <= push_rd_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      vld_q   <= '0;
    end else begin
      head_q  <= head_q + ptr_t'(head_pop);
      tail_q  <= tail_q + ptr_t'(store);
      count_q <= count_q + cnt_t'(store) - cnt_t'(head_pop);
      if (head_pop) vld_q[head_q] <= 1'b0;
      if (store) vld_q[tail_q] <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign rel_valid_o = head_pop || bypass;
  assign rel_o = bypass ? push_e_i : head_e;
  assign rel_rd_o = bypass ? push_rd_i : rd_q[head_q];
  assign rel_err_o = flush_i && flush_err_i;
  assign head_rd_rel_o = head_pop && rd_q[head_q];
  assign full_o = (32'(count_q) == DEPTH);
  assign count_o = count_q;
  assign entry_o = mem_q[head_q+idx_i];

  always_comb begin
    cmp_hit_o = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      cmp_hit_o |= vld_q[i] && !rd_q[i] && (mem_q[i].cs == cmp_e_i.cs) &&
          (mem_q[i].bg == cmp_e_i.bg) && (mem_q[i].ba == cmp_e_i.ba) &&
          (mem_q[i].a == cmp_e_i.a) && (mem_q[i].col == cmp_e_i.col);
    end
  end

  // Parity check of a stored entry leaving and of the replay read (registered).
  logic perr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= (head_pop && (head_par != par_q[head_q])) ||
          (rd_chk_i && (read_par != par_q[head_q+idx_i]));
    end
  end

  assign perr_o = perr_q;

  // The compare reads the granule fields only.
  logic unused_cmp;
  assign unused_cmp = ^cmp_e_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(count_q) + 32'(store) - 32'(head_pop)) <= DEPTH)
  else $error("elb_safety_wret: retention FIFO overflow");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("elb_safety_wret: retained count above the depth");
  a_vld_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(vld_q) == 32'(count_q))
  else $error("elb_safety_wret: stored-entry flags differ from the count");
  // Issue order: the head is never younger than the entry behind it (ages within 8 bits).
  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(count_q) >= 2 && rel_en_i) |->
      ((now_i - ts_q[head_q]) >= (now_i - ts_q[head_q+ptr_t'(1)])))
  else $error("elb_safety_wret: entries out of issue order");
`endif

endmodule : elb_safety_wret
