// elb_fifo_sync: synchronous FIFO of any DEPTH >= 1, flop storage, with flush and fill level.
//
// Function: in_data_i is stored on in_valid_i & in_ready_o; the oldest entry is shown on
//   out_data_o while out_valid_o (no read request needed) and leaves on out_valid_o &
//   out_ready_i. count_o is the number of stored entries.
//   FALL_THROUGH = 0: an entry shows on the output the cycle after it is written.
//   FALL_THROUGH = 1: when the FIFO is empty, in_valid_i/in_data_i pass combinationally to
//   out_valid_o/out_data_o; if out_ready_i takes the word it is never stored.
// Latency: 1 cycle (FALL_THROUGH = 0) or 0 cycles when empty (FALL_THROUGH = 1).
// Handshakes: valid/ready on both sides. in_ready_o = count_o < DEPTH, from flops only; a full
//   FIFO does not accept a write in the cycle it is read (no ready-to-ready path).
// Flush: flush_i empties the FIFO at the next edge. Entries stored, and a word accepted in the
//   flush cycle, are discarded; in FALL_THROUGH = 1 a word passing through an empty FIFO is
//   still delivered if out_ready_i is high in that cycle.
// Reset: rst_n empties the FIFO; the storage itself is not reset.
module elb_fifo_sync #(
    parameter type         T            = logic [7:0],
    parameter int unsigned DEPTH        = 4,
    parameter bit          FALL_THROUGH = 1'b0
) (
    // Clock and reset
    input  logic                       clk,
    input  logic                       rst_n,
    // Control
    input  logic                       flush_i,
    // Input side
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    // Output side
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    // Fill level
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  // Parameter checks
  if (DEPTH < 1) begin : g_chk_depth
    $error("elb_fifo_sync: DEPTH must be >= 1, got %0d", DEPTH);
  end

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  localparam ptr_t LAST_PTR = ptr_t'(DEPTH - 1);
  localparam cnt_t FULL_CNT = cnt_t'(DEPTH);

  T     mem_q    [DEPTH];
  ptr_t wr_ptr_q;
  ptr_t rd_ptr_q;
  cnt_t count_q;
  logic empty;
  logic full;
  logic push;
  logic pop;
  logic store;
  logic unstore;

  assign empty      = (count_q == '0);
  assign full       = (count_q == FULL_CNT);
  assign in_ready_o = !full;
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  // Output selection and which handshakes touch the storage.
  if (FALL_THROUGH) begin : g_fall_through
    assign out_valid_o = !empty || in_valid_i;
    assign out_data_o  = empty ? in_data_i : mem_q[rd_ptr_q];
    // A word that passes straight through an empty FIFO is not stored.
    assign store       = push && !(empty && out_ready_i);
    assign unstore     = pop && !empty;
  end else begin : g_registered
    assign out_valid_o = !empty;
    assign out_data_o  = mem_q[rd_ptr_q];
    assign store       = push;
    assign unstore     = pop;
  end

  // Pointers wrap at DEPTH - 1 (DEPTH need not be a power of two).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
    end else if (store) begin
      wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + ptr_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
    end else if (unstore) begin
      rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + ptr_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (store && !unstore) begin
      count_q <= count_q + cnt_t'(1);
    end else if (unstore && !store) begin
      count_q <= count_q - cnt_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/fifo_sync)
  // proves it as written; "held" checks compare with registered copies of the last cycle.
  logic in_stall;
  logic out_stall;
  logic in_stall_q;
  logic out_stall_q;
  T     in_data_q;
  T     out_data_q;

  assign in_stall  = in_valid_i && !in_ready_o && !flush_i;
  assign out_stall = out_valid_o && !out_ready_i && !flush_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stall_q  <= 1'b0;
      out_stall_q <= 1'b0;
    end else begin
      in_stall_q  <= in_stall;
      out_stall_q <= out_stall;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q  <= in_data_i;
    out_data_q <= out_data_o;
  end

  // Data order: the first word stored while none is tracked is followed through the FIFO. The
  // words ahead of it leave first; then it is shown with its payload unchanged until it leaves.
  // A flush ends the tracking.
  logic        trk_q;
  T            trk_data_q;
  ptr_t        trk_slot_q;
  cnt_t        trk_ahead_q;
  logic        trk_start;
  logic        trk_leave;
  T            trk_stored;
  int unsigned trk_pos;
  int unsigned wr_pos;

  assign trk_start = store && !trk_q && !flush_i;
  assign trk_leave = trk_q && unstore && (trk_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
    end else if (flush_i || trk_leave) begin
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
    end else if (trk_start) begin
      trk_q       <= 1'b1;
      trk_ahead_q <= count_q - cnt_t'(unstore);
    end else if (trk_q && unstore) begin
      trk_ahead_q <= trk_ahead_q - cnt_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (trk_start) begin
      trk_data_q <= in_data_i;
      trk_slot_q <= wr_ptr_q;
    end
  end

  assign trk_stored = mem_q[trk_slot_q];

  // Slot of the tracked word from the read pointer, and the write pointer from the read pointer
  // and the count (both modulo DEPTH).
  assign trk_pos = (32'(rd_ptr_q) + 32'(trk_ahead_q) >= DEPTH) ?
      32'(rd_ptr_q) + 32'(trk_ahead_q) - DEPTH : 32'(rd_ptr_q) + 32'(trk_ahead_q);
  assign wr_pos = (32'(rd_ptr_q) + 32'(count_q) >= DEPTH) ?
      32'(rd_ptr_q) + 32'(count_q) - DEPTH : 32'(rd_ptr_q) + 32'(count_q);

  // No overflow and no underflow; pointers and count agree.
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("elb_fifo_sync: count above DEPTH");

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(wr_ptr_q) < DEPTH) && (32'(rd_ptr_q) < DEPTH) && (wr_pos == 32'(wr_ptr_q)))
  else $error("elb_fifo_sync: pointers disagree with the count");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !store || !full)
  else $error("elb_fifo_sync: write into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !unstore || !empty)
  else $error("elb_fifo_sync: read from an empty FIFO");

  // Input handshake: valid held until ready, payload stable meanwhile (flush may withdraw it).
  a_in_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_stall_q || in_valid_i)
  else $error("elb_fifo_sync: in_valid_i dropped before in_ready_o");

  a_in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !in_stall_q || (in_data_i == in_data_q))
  else $error("elb_fifo_sync: in_data_i changed while waiting for in_ready_o");

  // Output handshake: valid held until ready, payload stable meanwhile (unless flushed).
  a_out_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !out_stall_q || out_valid_o)
  else $error("elb_fifo_sync: out_valid_o dropped before out_ready_i");

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !out_stall_q || (out_data_o == out_data_q))
  else $error("elb_fifo_sync: out_data_o changed while waiting for out_ready_i");

  // Data order of the tracked word.
  a_trk_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
    !trk_q || ((trk_ahead_q < count_q) && (trk_pos == 32'(trk_slot_q))))
  else $error("elb_fifo_sync: tracked word not where the count places it");

  a_trk_stored :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_q || (trk_stored == trk_data_q))
  else $error("elb_fifo_sync: tracked word changed in the storage");

  a_trk_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    !trk_q || (trk_ahead_q != '0) || (out_valid_o && (out_data_o == trk_data_q)))
  else $error("elb_fifo_sync: word out of order or changed at the output");
`endif

endmodule
