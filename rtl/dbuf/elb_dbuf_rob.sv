// elb_dbuf_rob: read return buffer of one port (doc/units/dbuf.rst, "Read return buffers").
//
// Function: entries are reserved per granule (lowest free index) and chained per AXI ID; data
//   (a fill from the ECC decoder or forwarded write data) is bypassed to the output when its
//   entry is the head of its ID, the output is idle and no parity injection is armed, else
//   stored in the RAM (elb_ram_1r1w, 8 parity bits). Heads with stored data, and heads that
//   timed out, are picked round-robin, read and put into a 2-entry output FIFO; a pick hands the
//   head to the next entry of the ID.
//   Data of a DFI read is held until the safety monitor releases the read (rel_valid_i: its
//   command has left the CA parity alert window, after its last fill); a second fill before the
//   release replaces the first (a replayed read); a release with rel_err_i marks the data lost
//   (delivered as an error). Forwarded data comes released (wr_rel_i). An entry is freed by its
//   output transfer once released, or for a timed-out entry that left before its release, by
//   the release.
// Latency: data in t for an idle head -> out_valid_o in t (bypass through the empty output
//   FIFO); stored data in t -> picked from t + 1 -> out_valid_o from t + 2. Reservation, data
//   and output 1 per cycle each.
// Handshakes: alloc valid/ready (ready and index from registered state); data writes without
//   backpressure; out valid/ready with valid held and payload stable until the transfer.
module elb_dbuf_rob #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type rob_out_t = logic,
    parameter int unsigned TM_W = 16  // width of the time base and the timeout
) (
    // Clock and reset
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Time base and programmed timeout (core cycles, 0 = off)
    input  logic     [                   TM_W-1:0] now_i,
    input  logic     [                   TM_W-1:0] timeout_i,
    // Reservation
    input  logic                                   alloc_valid_i,
    input  logic     [           CFG.axi_id_w-1:0] alloc_id_i,
    output logic                                   alloc_ready_o,
    output logic     [elb_pkg::rob_idx_w(CFG)-1:0] alloc_idx_o,
    // Data into an entry (fill or forwarded data), one per cycle
    input  logic                                   wr_valid_i,
    input  logic     [elb_pkg::rob_idx_w(CFG)-1:0] wr_idx_i,
    input  logic                                   wr_err_i,
    input  logic     [elb_pkg::gran_bits(CFG)-1:0] wr_data_i,
    input  logic                                   wr_rel_i,
    // Release of a DFI read (safety monitor), with the data-lost flag
    input  logic                                   rel_valid_i,
    input  logic     [elb_pkg::rob_idx_w(CFG)-1:0] rel_idx_i,
    input  logic                                   rel_err_i,
    // Granules to the port
    output logic                                   out_valid_o,
    output rob_out_t                               out_o,
    input  logic                                   out_ready_i,
    // Events and faults (one-cycle pulses)
    output logic                                   gran_o,
    output logic                                   timeout_o,
    output logic                                   perr_o,
    // Parity injection (safety monitor): armed, made on this cycle's RAM write
    input  logic                                   par_inv_arm_i,
    output logic                                   par_inv_done_o
);

  localparam int unsigned N = CFG.rob_depth;
  localparam int unsigned IDX_W = elb_pkg::rob_idx_w(CFG);
  localparam int unsigned ID_W = CFG.axi_id_w;
  localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG);
  localparam int unsigned WORD_W = GRAN_BITS + 1;
  localparam int unsigned PARITY_W = 8;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [TM_W-1:0] tm_t;

  // RAM word layout.
  typedef struct packed {
    logic err;
    logic [GRAN_BITS-1:0] data;
  } word_t;

  if (N < 2) begin : g_chk_depth
    $error("elb_dbuf_rob: rob_depth must be >= 2, got %0d", N);
  end
  if ($bits(rob_out_t) != int'(IDX_W + 1 + GRAN_BITS)) begin : g_chk_rob_out_t
    $error("elb_dbuf_rob: rob_out_t width does not match the configuration");
  end

  // ------------------------------------------------------------------------------------------
  // Entry state
  // ------------------------------------------------------------------------------------------
  logic [N-1:0] valid_q;  // reserved, not yet freed
  logic [N-1:0] arrived_q;  // data came (stored, bypassed or dropped)
  logic [N-1:0] expired_q;  // timed out before its data came
  logic [N-1:0] issued_q;  // taken into the output pipeline
  logic [N-1:0] sent_q;  // left before its release (waits for it to be freed)
  logic [N-1:0] rel_q;  // released: its command left the alert window, or forwarded data
  logic [N-1:0] lost_q;  // released with its data lost
  logic [N-1:0] head_q;  // oldest entry of its ID not yet issued
  logic [N-1:0] tail_q;  // youngest entry of its ID not yet issued
  logic [N-1:0] has_next_q;  // next_q names the entry of the same ID reserved after it
  logic [N-1:0] armed_q;  // the timeout runs for this entry
  idx_t [N-1:0] next_q;
  id_t  [N-1:0] id_q;
  tm_t  [N-1:0] deadline_q;

  // ------------------------------------------------------------------------------------------
  // Reservation and per-ID chaining
  // ------------------------------------------------------------------------------------------
  logic         alloc;
  idx_t         alloc_idx;
  logic [N-1:0] alloc_mask;
  logic [N-1:0] tail_match;
  logic         link;
  logic         alloc_head;
  logic [N-1:0] issue_mask;

  // Lowest-numbered free entry (searched from the top so the lowest wins).
  always_comb begin
    alloc_idx = '0;
    for (int e = N - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        alloc_idx = idx_t'(e);
      end
    end
  end

  assign alloc_ready_o = !(&valid_q);
  assign alloc_idx_o = alloc_idx;
  assign alloc = alloc_valid_i && alloc_ready_o;

  always_comb begin
    alloc_mask = '0;
    if (alloc) begin
      alloc_mask[alloc_idx] = 1'b1;
    end
  end

  // The entry of the same ID that is still the tail (at most one).
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == alloc_id_i);
    end
  end

  assign link = alloc && (|tail_match);
  // Head at once without a predecessor, or when the predecessor is issued in this cycle (its
  // hand-over below sees no successor yet).
  assign alloc_head = !(|tail_match) || (|(tail_match & issue_mask));

  // ------------------------------------------------------------------------------------------
  // Data arrival: dropped (expired), bypass (idle released head) or store
  // ------------------------------------------------------------------------------------------
  logic [OUT_CNT_W-1:0] out_count;
  logic out_full;
  logic pick_valid_q;
  idx_t pick_idx_q;
  logic pick_tmo_q;
  logic bypass;
  logic store;
  logic [N-1:0] wr_mask;

  logic [N-1:0] rel_mask;
  logic [N-1:0] lost_mask;
  logic [N-1:0] rel_now;

  assign out_full = (32'(out_count) >= OUT_DEPTH);
  // An armed parity injection takes the RAM path, so that it is made on this fill even when the
  // buffer is idle (a bypassed fill writes no RAM word).
  assign bypass = wr_valid_i && !expired_q[wr_idx_i] && head_q[wr_idx_i] &&
      !issued_q[wr_idx_i] && !pick_valid_q && !out_full && (rel_now[wr_idx_i] || wr_rel_i) &&
      !par_inv_arm_i;
  assign store = wr_valid_i && !expired_q[wr_idx_i] && !bypass;

  always_comb begin
    wr_mask   = '0;
    rel_mask  = '0;
    lost_mask = '0;
    if (wr_valid_i) begin
      wr_mask[wr_idx_i] = 1'b1;
    end
    if (wr_valid_i && wr_rel_i) begin
      rel_mask[wr_idx_i] = 1'b1;
    end
    if (rel_valid_i) begin
      rel_mask[rel_idx_i]  = 1'b1;
      lost_mask[rel_idx_i] = rel_err_i;
    end
  end

  assign rel_now = rel_q | rel_mask;

  // A replayed read fills its entry a second time: the granule counts once.
  assign gran_o  = (store || bypass) && !arrived_q[wr_idx_i];

  // ------------------------------------------------------------------------------------------
  // Timeout: the deadline is compared for equality with the time base
  // ------------------------------------------------------------------------------------------
  logic [N-1:0] expire;
  tm_t alloc_deadline;

  assign alloc_deadline = now_i + timeout_i;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      expire[e] = valid_q[e] && armed_q[e] && !arrived_q[e] && !expired_q[e] && !lost_q[e] &&
          (deadline_q[e] == now_i) && !wr_mask[e];
    end
  end

  assign timeout_o = |expire;

  // ------------------------------------------------------------------------------------------
  // Pick of a ready head into the output pipeline
  // ------------------------------------------------------------------------------------------
  logic [N-1:0] ready;
  logic [N-1:0] pick_gnt;
  idx_t pick_idx;
  logic room;
  logic pick;
  logic out_fire;
  logic pick_tmo;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      ready[e] = valid_q[e] && head_q[e] && !issued_q[e] &&
          ((arrived_q[e] && rel_q[e]) || expired_q[e] || lost_q[e]);
    end
  end

  elb_arb_rr #(
      .N(N)
  ) u_pick_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (ready),
      .advance_i(pick),
      .gnt_o    (pick_gnt),
      .gnt_idx_o(pick_idx)
  );

  // The picked word enters the FIFO next cycle: at most one place may be taken after this
  // cycle's transfer and this cycle's entering word.
  assign out_fire = out_valid_o && out_ready_i;
  assign room = (32'(out_count) + 32'(pick_valid_q || bypass)) <= (32'(out_fire) + 1);
  assign pick = (|pick_gnt) && room;
  assign pick_tmo = expired_q[pick_idx] || lost_q[pick_idx];

  always_comb begin
    issue_mask = '0;
    if (pick) begin
      issue_mask[pick_idx] = 1'b1;
    end
    if (bypass) begin
      issue_mask[wr_idx_i] = 1'b1;
    end
  end

  // Head hand-over to the successor of an issued entry (the pick and the bypass each).
  logic [N-1:0] head_set;

  always_comb begin
    head_set = '0;
    if (pick && has_next_q[pick_idx]) begin
      head_set[next_q[pick_idx]] = 1'b1;
    end
    if (bypass && has_next_q[wr_idx_i]) begin
      head_set[next_q[wr_idx_i]] = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Freeing: at the output transfer once released, else (timed out) at the release
  // ------------------------------------------------------------------------------------------
  logic [N-1:0] out_mask;
  logic [N-1:0] free_mask;
  logic [N-1:0] sent_set;

  always_comb begin
    out_mask = '0;
    if (out_fire) begin
      out_mask[out_o.idx] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      free_mask[e] = (out_mask[e] && rel_now[e]) || (sent_q[e] && rel_mask[e]);
      sent_set[e]  = out_mask[e] && !rel_now[e];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entry registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~free_mask) | alloc_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
      expired_q <= '0;
      issued_q <= '0;
      sent_q <= '0;
      rel_q <= '0;
      lost_q <= '0;
    end else begin
      arrived_q <= (arrived_q | wr_mask) & ~alloc_mask;
      expired_q <= (expired_q | expire) & ~alloc_mask;
      issued_q <= (issued_q | issue_mask) & ~alloc_mask;
      sent_q <= (sent_q | sent_set) & ~alloc_mask;
      rel_q <= (rel_q | rel_mask) & ~alloc_mask;
      lost_q <= (lost_q | lost_mask) & ~alloc_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      has_next_q <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_mask[e]) begin
          head_q[e] <= alloc_head;
          tail_q[e] <= 1'b1;
          has_next_q[e] <= 1'b0;
        end else begin
          head_q[e] <= head_q[e] || head_set[e];
          tail_q[e] <= tail_q[e] && !issue_mask[e] && !(link && tail_match[e]);
          has_next_q[e] <= has_next_q[e] || (link && tail_match[e]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else if (alloc) begin
      armed_q[alloc_idx] <= (timeout_i != '0);
    end
  end

  // Datapath fields of an entry: written at its reservation or link, no reset needed.
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_mask[e]) begin
        id_q[e] <= alloc_id_i;
        deadline_q[e] <= alloc_deadline;
      end
      if (link && tail_match[e]) begin
        next_q[e] <= alloc_idx;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // RAM and output pipeline
  // ------------------------------------------------------------------------------------------
  word_t ram_wdata;
  word_t ram_rdata;
  logic ram_perr;
  logic pick_err;
  logic [GRAN_BITS-1:0] pick_data;
  logic fifo_in_valid;
  logic fifo_in_ready;
  rob_out_t fifo_in;

  assign ram_wdata.err  = wr_err_i;
  assign ram_wdata.data = wr_data_i;

  elb_ram_1r1w #(
      .DEPTH   (N),
      .WIDTH   (WORD_W),
      .PARITY_W(PARITY_W)
  ) u_ram (
      .clk      (clk),
      .we_i     (store),
      .waddr_i  (wr_idx_i),
      .wdata_i  (ram_wdata),
      .par_inv_i(par_inv_done_o),
      .re_i     (pick && !pick_tmo),
      .raddr_i  (pick_idx),
      .rdata_o  (ram_rdata),
      .perr_o   (ram_perr)
  );

  // Pick stage (RAM output): the word picked in the previous cycle, or the error word of a
  // timed-out entry (no RAM read).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_idx_q <= pick_idx;
      pick_tmo_q <= pick_tmo;
    end
  end

  assign pick_err = pick_tmo_q || ram_rdata.err || ram_perr;
  assign pick_data = pick_tmo_q ? '0 : ram_rdata.data;
  assign perr_o = pick_valid_q && !pick_tmo_q && ram_perr;
  assign par_inv_done_o = par_inv_arm_i && store;

  // One word enters the FIFO per cycle: a bypass is only taken without a word in the pick stage.
  assign fifo_in_valid = pick_valid_q || bypass;

  always_comb begin
    fifo_in = '0;
    if (pick_valid_q) begin
      fifo_in.idx  = pick_idx_q;
      fifo_in.err  = pick_err;
      fifo_in.data = pick_data;
    end else begin
      fifo_in.idx  = wr_idx_i;
      fifo_in.err  = wr_err_i;
      fifo_in.data = wr_data_i;
    end
  end

  // Fall-through: a word entering an empty FIFO is shown at once and stored only if it is not
  // taken; a word not taken is shown from the storage next cycle with the same payload.
  elb_fifo_sync #(
      .T           (rob_out_t),
      .DEPTH       (OUT_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic alloc_stall;
  logic out_stall;
  assign alloc_stall = alloc_valid_i && !alloc_ready_o;
  assign out_stall   = out_valid_o && !out_ready_i;

  a_alloc_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_stall |=> alloc_valid_i)
  else $error("elb_dbuf_rob: alloc_valid_i dropped before alloc_ready_o");

  a_alloc_id_stable :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_stall |=> $stable(alloc_id_i))
  else $error("elb_dbuf_rob: alloc_id_i changed while waiting");

  a_tail_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> $onehot0(tail_match))
  else $error("elb_dbuf_rob: more than one tail of one ID");

  a_wr_to_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid_i |-> (valid_q[wr_idx_i] && !rel_q[wr_idx_i]))
  else $error("elb_dbuf_rob: data for an entry that is free or already released");

  a_rel_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_i |-> (valid_q[rel_idx_i] && !rel_q[rel_idx_i]
                     && !(wr_valid_i && wr_rel_i && (wr_idx_i == rel_idx_i))))
  else $error("elb_dbuf_rob: release of an entry that is free or already released");

  a_wr_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> (32'(wr_idx_i) < N))
  else $error("elb_dbuf_rob: data for an entry out of range");

  a_one_word_in :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid_q && bypass))
  else $error("elb_dbuf_rob: two words enter the output FIFO");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready)
  else $error("elb_dbuf_rob: output FIFO overflow");

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_gnt))
  else $error("elb_dbuf_rob: pick not one-hot");

  a_pick_not_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n) (pick && bypass) |-> (pick_idx != wr_idx_i))
  else $error("elb_dbuf_rob: one entry picked and bypassed");

  // A word may leave in the cycle it is issued (fall-through of the output FIFO).
  a_out_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire |-> (valid_q[out_o.idx] && (issued_q[out_o.idx] || issue_mask[out_o.idx])
    && !sent_q[out_o.idx]))
  else $error("elb_dbuf_rob: output of an entry that is not in the output pipeline");

  a_head_set_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|head_set) |-> ((head_set & ~valid_q) == '0))
  else $error("elb_dbuf_rob: head handed to a free entry");

  a_out_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid_o)
  else $error("elb_dbuf_rob: out_valid_o dropped before out_ready_i");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_o))
  else $error("elb_dbuf_rob: out_o changed while waiting");
`endif

  // Reservation credit properties, each one clocked expression: proved by the formal harness
  // (dv/formal/dbuf_rob reads this file with FORMAL and SYNTHESIS defined) and simulated.
  // resv_cnt_q counts reservations minus freed entries, as a credit counter of the port would;
  // it stays within 0..N and equals the reserved entries: an entry is reserved only while free
  // and freed only while reserved, so each credit is returned exactly once.
`ifdef FORMAL
  `define ELB_ROB_CREDIT_CHK
`elsif SYNTHESIS
`else
  `define ELB_ROB_CREDIT_CHK
`endif
`ifdef ELB_ROB_CREDIT_CHK
  localparam int unsigned RESV_W = $clog2(N + 1);

  logic [RESV_W-1:0] resv_cnt_q;
  logic [RESV_W-1:0] resv_valid;
  logic [RESV_W-1:0] resv_freed;

  always_comb begin
    resv_valid = '0;
    resv_freed = '0;
    for (int unsigned e = 0; e < N; e++) begin
      resv_valid += RESV_W'(valid_q[e]);
      resv_freed += RESV_W'(free_mask[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_cnt_q <= '0;
    end else begin
      resv_cnt_q <= resv_cnt_q + RESV_W'(alloc) - resv_freed;
    end
  end

  // Entries in the output pipeline (pick stage, stored words of the output FIFO) are reserved,
  // issued, not yet sent and pairwise distinct, so an output transfer frees a reserved entry
  // once; a release frees only a sent entry that is reserved and not yet released. A reserved
  // entry is sent only after its issue, is in the pipeline from its issue until it is sent or
  // freed, and is marked lost only with its release.
  localparam int unsigned PIPE_N = OUT_DEPTH + 1;

  logic        [PIPE_N-1:0] pipe_busy;
  idx_t        [PIPE_N-1:0] pipe_idx;
  logic                     pipe_ok;
  logic        [     N-1:0] in_pipe;

  int unsigned              fifo_rd;
  int unsigned              fifo_cnt;
  int unsigned              fifo_wr;

  assign fifo_rd = 32'(u_out_fifo.rd_ptr_q);
  assign fifo_cnt = 32'(u_out_fifo.count_q);
  assign fifo_wr  = (fifo_rd + fifo_cnt >= OUT_DEPTH) ? fifo_rd + fifo_cnt - OUT_DEPTH
                                                       : fifo_rd + fifo_cnt;

  always_comb begin
    pipe_busy[0] = pick_valid_q;
    pipe_idx[0]  = pick_idx_q;
    for (int unsigned j = 0; j < OUT_DEPTH; j++) begin
      pipe_busy[j+1] = ((j >= fifo_rd) ? j - fifo_rd : j + OUT_DEPTH - fifo_rd) < fifo_cnt;
      pipe_idx[j+1]  = u_out_fifo.mem_q[j].idx;
    end
    in_pipe = '0;
    for (int unsigned a = 0; a < PIPE_N; a++) begin
      if (pipe_busy[a]) begin
        in_pipe[pipe_idx[a]] = 1'b1;
      end
    end
    pipe_ok = ((valid_q & sent_q & ~issued_q) == '0) && ((valid_q & lost_q & ~rel_q) == '0)
        && ((valid_q & issued_q & ~sent_q & ~in_pipe) == '0) && (fifo_cnt <= OUT_DEPTH)
        && (fifo_rd < OUT_DEPTH) && (32'(u_out_fifo.wr_ptr_q) == fifo_wr);
    for (int unsigned a = 0; a < PIPE_N; a++) begin
      pipe_ok &= !pipe_busy[a] || (valid_q[pipe_idx[a]] && issued_q[pipe_idx[a]]
          && !sent_q[pipe_idx[a]]);
      for (int unsigned b = a + 1; b < PIPE_N; b++) begin
        pipe_ok &= !(pipe_busy[a] && pipe_busy[b]) || (pipe_idx[a] != pipe_idx[b]);
      end
    end
  end

  a_resv_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok)
  else $error("elb_dbuf_rob: output pipeline holds an entry twice or one not reserved");

  a_resv_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(resv_cnt_q) <= N) && (resv_freed <= resv_cnt_q) && (resv_cnt_q == resv_valid))
  else $error("elb_dbuf_rob: reservation count out of range or not the reserved entries");

  a_resv_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready_o == (32'(resv_cnt_q) < N))
  else $error("elb_dbuf_rob: reservation ready disagrees with the free entries");

  a_resv_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & valid_q) == '0)
  else $error("elb_dbuf_rob: reservation of an entry that is reserved");

  a_resv_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & ~valid_q) == '0)
  else $error("elb_dbuf_rob: free of an entry that is not reserved");
  `undef ELB_ROB_CREDIT_CHK
`endif

endmodule : elb_dbuf_rob
