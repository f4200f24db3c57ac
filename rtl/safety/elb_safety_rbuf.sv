// elb_safety_rbuf: replay buffer of the safety monitor (doc/units/safety.rst, "Replay buffer").
// Function: flop ring of DEPTH entries in issue order. Up to two commands enter per cycle (the
//   row-slot command before the column command of the same cycle). The head leaves the window
//   when its age is at least win_i and, for a write, once a write-data fetch has been counted for
//   it (fetch_i), for a read once a read burst has been counted (done_i, taken DONE_LAT cycles
//   late so that the release comes no earlier than the burst's fill into its return buffer);
//   fetches and bursts come in issue order, so a count suffices. count_en_i = 0 (alert
//   handling) stops leaving and counting; flush_i makes every entry leave, one per cycle from the
//   head, without those
//   conditions (flush_err_i marks the reads lost). Counts restart at zero when the buffer is
//   empty in a flush. Entry idx_i positions after the head is shown on entry_o for the replay.
//   Parity: PARITY_W even-parity bits over interleaved groups of each entry, stored on entry
//   (par_inv_i inverts bit 0 of the first entry of the cycle: error injection) and checked when
//   the entry leaves and when the replay reads it (rd_chk_i); perr_o pulses the next cycle.
//   Write-CRC retry: the column command's held flag (hold_push_i) is stored with it and shown
//   with the leaving entry; block_i keeps the head for a cycle (the owner's single release
//   port or a full retention FIFO); cmp_hit_o: some write of the buffer has the granule of
//   cmp_e_i (combinational from registered state).
// Latency: a command entering in t can leave from t + 1; rel_valid_o is combinational from
//   registered state; the leaving entry is gone in t + 1. A read can leave in the cycle of its
//   fill (done_i in t, release in t + DONE_LAT), so that an idle return buffer passes the fill
//   straight on.
// Handshakes: none; the owner keeps the occupancy below DEPTH - 1 before every push
//   (assertion a_no_overflow).
module elb_safety_rbuf #(
    parameter int unsigned DEPTH = 16,
    parameter type entry_t = logic,
    parameter int unsigned DONE_LAT = 2,  // completed burst -> its fill into the return buffer
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic               clk,
    input  logic               rst_n,
    // Alert window (core cycles)
    input  logic   [      7:0] win_i,
    // Commands entering (row-slot first)
    input  logic               push_row_i,
    input  entry_t             push_row_e_i,
    input  logic               push_col_i,
    input  entry_t             push_col_e_i,
    input  logic               hold_push_i,
    // Write-data fetches and completed read bursts, in issue order
    input  logic               fetch_i,
    input  logic               done_i,
    // Mode: normal leaving and counting; flush (with reads lost)
    input  logic               count_en_i,
    input  logic               flush_i,
    input  logic               flush_err_i,
    input  logic               block_i,
    // Parity: injection into this cycle's first entry, check of the replay read, error pulse
    input  logic               par_inv_i,
    input  logic               rd_chk_i,
    output logic               perr_o,
    // Leaving entry
    output logic               rel_valid_o,
    output entry_t             rel_o,
    output logic               rel_err_o,
    output logic               rel_hold_o,
    output logic   [      7:0] rel_ts_o,
    output logic   [      7:0] now_o,
    // Granule compare of a recorded read against the writes of the buffer
    input  entry_t             cmp_e_i,
    output logic               cmp_hit_o,
    // Occupancy and reads whose burst has not come yet
    output logic   [CNT_W-1:0] count_o,
    output logic   [CNT_W-1:0] rd_pending_o,
    // Random read for the replay: entry idx_i after the head
    input  logic   [PTR_W-1:0] idx_i,
    output entry_t             entry_o
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [7:0] ts_t;

  localparam int unsigned PARITY_W = 4;
  localparam int unsigned E_W = $bits(entry_t);

  typedef logic [PARITY_W-1:0] par_t;


  if (DONE_LAT < 2) begin : g_chk_lat
    $error("elb_safety_rbuf: DONE_LAT must be at least 2");
  end
  if (DEPTH < 4 || (1 << PTR_W) != DEPTH) begin : g_chk_depth
    $error("elb_safety_rbuf: DEPTH must be a power of two of at least 4, got %0d", DEPTH);
  end

  function automatic logic is_rd(input elb_pkg::elb_cmd_e cmd);
    return (cmd == elb_pkg::ELB_CMD_RD) || (cmd == elb_pkg::ELB_CMD_RDA);
  endfunction

  function automatic logic is_wr(input elb_pkg::elb_cmd_e cmd);
    return (cmd == elb_pkg::ELB_CMD_WR) || (cmd == elb_pkg::ELB_CMD_WRA);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Storage and pointers
  // ------------------------------------------------------------------------------------------
  entry_t [DEPTH-1:0] mem_q;
  par_t [DEPTH-1:0] par_q;
  ts_t [DEPTH-1:0] ts_q;
  logic [DEPTH-1:0] hold_q;  // held read (write-CRC retry)
  logic [DEPTH-1:0] wr_vld_q;  // entry in the buffer and a write (granule compare)
  ptr_t head_q;
  ptr_t tail_q;
  cnt_t count_q;
  ts_t now_q;

  entry_t head_e;
  par_t row_par;
  par_t col_par;
  par_t head_par;
  par_t read_par;
  logic head_rd;
  logic head_wr;
  logic [1:0] n_push;
  logic pop;

  assign head_e = mem_q[head_q];

  elb_parity #(
      .W (E_W),
      .PW(PARITY_W)
  ) u_row_par (
      .d_i     (E_W'(push_row_e_i)),
      .parity_o(row_par)
  );

  elb_parity #(
      .W (E_W),
      .PW(PARITY_W)
  ) u_col_par (
      .d_i     (E_W'(push_col_e_i)),
      .parity_o(col_par)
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
  assign head_rd = is_rd(head_e.cmd);
  assign head_wr = is_wr(head_e.cmd);
  assign n_push  = 2'(push_row_i) + 2'(push_col_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Datapath: written at entry, no reset needed (count_q qualifies every read).
  always_ff @(posedge clk) begin
    if (push_row_i) begin
      mem_q[tail_q] <= push_row_e_i;
      par_q[tail_q] <= row_par ^ par_t'(par_inv_i);
      ts_q[tail_q]  <= now_q;
    end
    if (push_col_i) begin
      mem_q[tail_q+ptr_t'(push_row_i)]  <= push_col_e_i;
      par_q[tail_q+ptr_t'(push_row_i)]  <= col_par ^ par_t'(par_inv_i && !push_row_i);
      ts_q[tail_q+ptr_t'(push_row_i)]   <= now_q;
      hold_q[tail_q+ptr_t'(push_row_i)] <= hold_push_i;
    end
    if (push_row_i) begin
      hold_q[tail_q] <= 1'b0;
    end
  end

  // Writes in the buffer, for the granule compare of the read hold (control state: reset).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_vld_q <= '0;
    end else begin
      if (pop) wr_vld_q[head_q] <= 1'b0;
      if (push_col_i) wr_vld_q[tail_q+ptr_t'(push_row_i)] <= is_wr(push_col_e_i.cmd);
      if (push_row_i) wr_vld_q[tail_q] <= 1'b0;
    end
  end

  always_comb begin
    cmp_hit_o = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      cmp_hit_o |= wr_vld_q[i] && (mem_q[i].cs == cmp_e_i.cs) && (mem_q[i].bg == cmp_e_i.bg) &&
          (mem_q[i].ba == cmp_e_i.ba) && (mem_q[i].a == cmp_e_i.a) &&
          (mem_q[i].col == cmp_e_i.col);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + ptr_t'(pop);
      tail_q  <= tail_q + ptr_t'(n_push);
      count_q <= count_q + cnt_t'(n_push) - cnt_t'(pop);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Leaving the window
  // ------------------------------------------------------------------------------------------
  cnt_t fetch_q;  // fetches of writes still in the buffer
  cnt_t done_q;  // completed bursts of reads still in the buffer
  cnt_t filled_q;  // the same, counted DONE_LAT cycles late (their fills are done)
  logic [DONE_LAT-1:0] done_dly_q;
  logic filled;
  cnt_t rd_q;  // reads in the buffer
  logic due;
  logic normal_pop;
  logic normal_due;
  ts_t age;

  assign age = now_q - ts_q[head_q];
  assign due = (age >= win_i);
  assign normal_due = count_en_i && (count_q != '0) && due && (!head_wr || (fetch_q != '0))
                   && (!head_rd || (filled_q != '0) || filled);
  assign normal_pop = normal_due && !block_i;
  assign filled = done_dly_q[DONE_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_dly_q <= '0;
    end else if (!count_en_i) begin
      done_dly_q <= '0;
    end else begin
      done_dly_q <= {done_dly_q[DONE_LAT-2:0], done_i};
    end
  end
  assign pop = normal_pop || (flush_i && (count_q != '0) && !block_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q  <= '0;
      done_q   <= '0;
      filled_q <= '0;
    end else if (flush_i && (count_q == '0)) begin
      fetch_q  <= '0;
      done_q   <= '0;
      filled_q <= '0;
    end else if (count_en_i) begin
      fetch_q  <= fetch_q + cnt_t'(fetch_i) - cnt_t'(normal_pop && head_wr);
      done_q   <= done_q + cnt_t'(done_i) - cnt_t'(normal_pop && head_rd);
      filled_q <= filled_q + cnt_t'(filled) - cnt_t'(normal_pop && head_rd);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= '0;
    end else begin
      rd_q <= rd_q + cnt_t'(push_row_i && is_rd(push_row_e_i.cmd)) +
          cnt_t'(push_col_i && is_rd(push_col_e_i.cmd)) - cnt_t'(pop && head_rd);
    end
  end

  assign rel_valid_o = pop;
  assign rel_o = head_e;
  assign rel_err_o = flush_i && flush_err_i;
  assign rel_hold_o = hold_q[head_q];
  assign rel_ts_o = ts_q[head_q];
  assign now_o = now_q;
  assign count_o = count_q;
  assign rd_pending_o = rd_q - done_q;
  assign entry_o = mem_q[head_q+idx_i];

  // Parity check of the leaving entry and of the replay read (registered).
  logic perr_q;
  logic head_bad;
  logic read_bad;

  assign head_bad = (head_par != par_q[head_q]);
  assign read_bad = (read_par != par_q[head_q+idx_i]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= (pop && head_bad) || (rd_chk_i && read_bad);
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
      (32'(count_q) + 32'(n_push) - 32'(pop)) <= DEPTH)
  else $error("elb_safety_rbuf: replay buffer overflow");
  // A write leaves only after its fetch and a read only after its burst (fetch and burst
  // counts never exceed the writes and reads in the buffer).
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_en_i |-> (done_q <= rd_q))
  else $error("elb_safety_rbuf: more read bursts counted than reads in the buffer");
  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_en_i |-> (fetch_q <= count_q))
  else $error("elb_safety_rbuf: more fetches counted than writes in the buffer");
`endif

endmodule : elb_safety_rbuf
