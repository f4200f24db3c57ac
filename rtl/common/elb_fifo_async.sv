// elb_fifo_async: asynchronous FIFO, Gray-coded pointers, flop storage, first-word fall-through.
// Function: wr_data_i is written on wr_valid_i & wr_ready_o (wr_clk); the oldest entry is shown
//   on rd_data_o while rd_valid_o, and leaves on rd_valid_o & rd_ready_i (rd_clk). Pointers cross
//   as Gray code through SYNC_STAGES-flop synchronizers; storage is read only at entries the Gray
//   pointer has declared written. rd_arrived_o counts the entries that became visible to the
//   read side at the last rd_clk edge; wr_empty_o / rd_empty_o: nothing left as each side sees it.
// Latency: a written entry shows on rd_valid_o after SYNC_STAGES to SYNC_STAGES+1 rd_clk edges
//   (one wr_clk edge more with WR_STOP_ASYNC); a read frees its entry for the writer after as
//   many wr_clk edges. Full throughput needs DEPTH >= 2 * (SYNC_STAGES + 2) at equal clock rates.
// Handshakes: valid/ready on both sides; wr_ready_o and rd_valid_o come from flops and a pointer
//   compare only (and the side's stop).
// Stops: wr_stop_i holds wr_ready_o low; rd_stop_i holds rd_valid_o low and discards every entry
//   the read side sees. Neither clears a pointer, so one side stops without touching the other
//   domain. A stop falls at its own clock's edge only and lasts two edges at least; it may rise
//   asynchronously on the read side, and on the write side with WR_STOP_ASYNC = 1.
// Parity: PARITY_W > 0 stores even parity over interleaved bit groups (computed in wr_clk);
//   rd_perr_o is high while rd_valid_o shows an entry whose parity is wrong. Injection:
//   wr_par_inv_i inverts bit 0 of a written entry's parity, rd_par_inv_i bit 0 of the check.
// Reset: rst_n resets both sides together (released through elb_rst_sync in each domain).
module elb_fifo_async #(
    parameter type         T             = logic [7:0],
    parameter int unsigned DEPTH         = 8,
    parameter int unsigned SYNC_STAGES   = 2,
    parameter int unsigned PARITY_W      = 0,
    parameter bit          WR_STOP_ASYNC = 1'b0
) (
    // Reset of both sides (one source), scan bypass of the reset synchronizers (static)
    input  logic                   rst_n,
    input  logic                   test_mode_i,
    // Write domain
    input  logic                   wr_clk,
    input  logic                   wr_stop_i,
    input  logic                   wr_valid_i,
    output logic                   wr_ready_o,
    input  T                       wr_data_i,
    output logic                   wr_empty_o,
    // Read domain
    input  logic                   rd_clk,
    input  logic                   rd_stop_i,
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output T                       rd_data_o,
    output logic                   rd_empty_o,
    // Entries that became visible to the read side at the last rd_clk edge (for statistics)
    output logic [$clog2(DEPTH):0] rd_arrived_o,
    // Parity error of the entry shown on the read side; error injection on each side
    output logic                   rd_perr_o,
    input  logic                   wr_par_inv_i,
    input  logic                   rd_par_inv_i
);

  // Parameter checks
  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_chk_depth
    $error("elb_fifo_async: DEPTH must be a power of 2 and >= 4, got %0d", DEPTH);
  end
  if (SYNC_STAGES < 2) begin : g_chk_stages
    $error("elb_fifo_async: SYNC_STAGES must be >= 2, got %0d", SYNC_STAGES);
  end

  // Pointer width: one bit more than the address, to tell full from empty.
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Storage (written in wr_clk, read in rd_clk)
  T     mem_q           [DEPTH];

  // Write side state. wr_bin_q is the next entry to write; wr_gray_q is the write pointer the
  // read side sees (the only write-side pointer that crosses).
  logic wr_side_rst_n;
  logic wr_run_q;
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t wr_head_gray;
  ptr_t wr_bin_next;
  ptr_t wr_rd_gray_sync;
  logic wr_full;
  logic wr_push;

  // Read side state
  logic rd_side_rst_n;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;
  ptr_t rd_bin_base;
  ptr_t rd_bin_next;
  ptr_t rd_wr_gray_sync;
  logic rd_empty;
  logic rd_pop;

  // ---------------------------------------------------------------------------------------------
  // Reset: one reset for both sides, asserted in both domains at once and released through a
  // reset synchronizer in each domain, so each side leaves reset on its own clock. A stop of one
  // side (below) never reaches the other side's flops.
  // ---------------------------------------------------------------------------------------------
  elb_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_rst_sync (
      .clk        (wr_clk),
      .arst_n_i   (rst_n),
      .test_mode_i(test_mode_i),
      .rst_n_o    (wr_side_rst_n)
  );

  elb_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rd_rst_sync (
      .clk        (rd_clk),
      .arst_n_i   (rst_n),
      .test_mode_i(test_mode_i),
      .rst_n_o    (rd_side_rst_n)
  );

  // Run flag: in reset both pointers read zero, which looks "not full"; wr_ready_o is held low
  // until one edge after release, so no write is accepted while the side is held in reset. The
  // read side needs no flag: in reset its synchronized write pointer is zero, so it is empty.
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_run_q <= 1'b0;
    end else begin
      wr_run_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------------
  // Full: the read pointer is one lap behind the next entry to write, the top two Gray bits
  // inverted, the rest equal.
  assign wr_head_gray = bin_to_gray(wr_bin_q);
  assign wr_full      = (wr_head_gray == (wr_rd_gray_sync ^ {2'b11, {(PTR_W - 2) {1'b0}}}));
  assign wr_ready_o   = !wr_full && wr_run_q && !wr_stop_i;
  assign wr_push      = wr_valid_i && wr_ready_o;
  assign wr_bin_next  = wr_bin_q + ptr_t'(1);
  assign wr_empty_o   = (wr_head_gray == wr_rd_gray_sync);

  if (WR_STOP_ASYNC) begin : g_wr_lag
    // The stop may rise at any time (a reset of the writer's domain), and the writer's valid may
    // fall with it, so the write at that edge can leave a torn entry and a torn binary pointer.
    // The crossing pointer therefore follows wr_bin_q one edge later and holds while stopped:
    // its input and its value differ in at most one bit, so the edge at which the stop rises
    // leaves it at its old or its new value, and the entry written at that edge is never shown.
    // While stopped, wr_bin_q returns to the shown pointer (entries not shown are withdrawn).
    always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
      if (!wr_side_rst_n) begin
        wr_bin_q  <= '0;
        wr_gray_q <= '0;
      end else if (wr_stop_i) begin
        wr_bin_q <= gray_to_bin(wr_gray_q);
      end else begin
        wr_gray_q <= wr_head_gray;
        if (wr_push) begin
          wr_bin_q <= wr_bin_next;
        end
      end
    end
  end else begin : g_wr_direct
    // The stop changes only at wr_clk edges: the pointer crosses as it is written.
    always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
      if (!wr_side_rst_n) begin
        wr_bin_q  <= '0;
        wr_gray_q <= '0;
      end else if (wr_push) begin
        wr_bin_q  <= wr_bin_next;
        wr_gray_q <= bin_to_gray(wr_bin_next);
      end
    end
  end

  // The entry is written in the same edge as the pointer update; the reader sees the pointer
  // SYNC_STAGES edges later, by which time the entry has settled.
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      mem_q[wr_bin_q[ADDR_W-1:0]] <= wr_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------------
  // While stopped the read side shows nothing and takes one entry per edge. The stop may rise
  // at any time, together with a fall of rd_ready_i, so the pop at that edge may leave a torn
  // binary pointer; the Gray pointer changes in one bit and stays whole. While stopped the next
  // pointer is therefore computed from the Gray pointer, which repairs the binary one.
  assign rd_empty    = (rd_gray_q == rd_wr_gray_sync);
  assign rd_empty_o  = rd_empty;
  assign rd_valid_o  = !rd_empty && !rd_stop_i;
  assign rd_pop      = !rd_empty && (rd_ready_i || rd_stop_i);
  assign rd_bin_base = rd_stop_i ? gray_to_bin(rd_gray_q) : rd_bin_q;
  assign rd_bin_next = rd_bin_base + ptr_t'(1);
  assign rd_data_o   = mem_q[rd_bin_q[ADDR_W-1:0]];

  // ---------------------------------------------------------------------------------------------
  // Parity: stored beside each entry with it, checked on the shown entry
  // ---------------------------------------------------------------------------------------------
  if (PARITY_W > 0) begin : g_parity
    localparam int unsigned TW = $bits(T);

    logic [PARITY_W-1:0] par_q  [DEPTH];
    logic [PARITY_W-1:0] wr_par;
    logic [PARITY_W-1:0] rd_par;

    elb_parity #(
        .W (TW),
        .PW(PARITY_W)
    ) u_wr_par (
        .d_i     (TW'(wr_data_i)),
        .parity_o(wr_par)
    );

    elb_parity #(
        .W (TW),
        .PW(PARITY_W)
    ) u_rd_par (
        .d_i     (TW'(rd_data_o)),
        .parity_o(rd_par)
    );

    always_ff @(posedge wr_clk) begin
      if (wr_push) begin
        par_q[wr_bin_q[ADDR_W-1:0]] <= wr_par ^ PARITY_W'(wr_par_inv_i);
      end
    end

    assign rd_perr_o = rd_valid_o &&
        ((rd_par ^ PARITY_W'(rd_par_inv_i)) != par_q[rd_bin_q[ADDR_W-1:0]]);
  end else begin : g_no_parity
    logic unused_par_inv;
    assign unused_par_inv = wr_par_inv_i ^ rd_par_inv_i;
    assign rd_perr_o = 1'b0;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin_to_gray(rd_bin_next);
    end else if (rd_stop_i) begin
      rd_bin_q <= rd_bin_base;
    end
  end

  // Arrivals: the synchronized write pointer moves on by the entries written since its last value
  // (several per rd_clk cycle when wr_clk is faster); it is always a valid pointer value.
  ptr_t rd_wr_gray_seen_q;

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_wr_gray_seen_q <= '0;
    end else begin
      rd_wr_gray_seen_q <= rd_wr_gray_sync;
    end
  end

  assign rd_arrived_o = gray_to_bin(rd_wr_gray_sync) - gray_to_bin(rd_wr_gray_seen_q);

  // ---------------------------------------------------------------------------------------------
  // Pointer synchronizers: one bit of a registered Gray pointer changes per source edge.
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < PTR_W; b++) begin : g_ptr_sync
    elb_sync_bit #(
        .STAGES   (SYNC_STAGES),
        .RESET_VAL(1'b0)
    ) u_sync_wr_ptr (
        .clk  (rd_clk),
        .rst_n(rd_side_rst_n),
        .d_i  (wr_gray_q[b]),
        .q_o  (rd_wr_gray_sync[b])
    );

    elb_sync_bit #(
        .STAGES   (SYNC_STAGES),
        .RESET_VAL(1'b0)
    ) u_sync_rd_ptr (
        .clk  (wr_clk),
        .rst_n(wr_side_rst_n),
        .d_i  (rd_gray_q[b]),
        .q_o  (wr_rd_gray_sync[b])
    );
  end

`ifndef SYNTHESIS
  // Each property is one clocked expression, so that the formal harness (dv/formal/fifo_async)
  // proves it as written; "held" checks compare with registered copies of the last edge.
  // Pointer distances are modulo 2^PTR_W; all are at most DEPTH, so none is ambiguous.
  ptr_t wr_level;
  ptr_t rd_level;
  ptr_t wr_gray_d;
  ptr_t rd_gray_d;
  ptr_t wr_shown_bin;  // binary of the write pointer the read side sees
  logic wr_stall;
  logic rd_stall;
  logic wr_stall_q;
  logic rd_stall_q;
  logic wr_stop_q;
  T     wr_data_q;
  T     rd_data_q;

  assign wr_shown_bin = gray_to_bin(wr_gray_q);
  assign wr_level = wr_bin_q - gray_to_bin(wr_rd_gray_sync);
  assign rd_level = gray_to_bin(rd_wr_gray_sync) - rd_bin_q;
  assign wr_stall = wr_valid_i && !wr_ready_o;
  assign rd_stall = rd_valid_o && !rd_ready_i;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_gray_d  <= '0;
      wr_stall_q <= 1'b0;
      wr_stop_q  <= 1'b0;
    end else begin
      wr_gray_d  <= wr_gray_q;
      wr_stall_q <= wr_stall;
      wr_stop_q  <= wr_stop_i;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_gray_d  <= '0;
      rd_stall_q <= 1'b0;
    end else begin
      rd_gray_d  <= rd_gray_q;
      rd_stall_q <= rd_stall;
    end
  end

  always_ff @(posedge wr_clk) begin
    wr_data_q <= wr_data_i;
  end

  always_ff @(posedge rd_clk) begin
    rd_data_q <= rd_data_o;
  end

  // Pointer chains: each synchronizer stage holds an earlier value of its source pointer, so
  // the read pointer <= the write pointer's synchronized stages (oldest last) <= the shown write
  // pointer <= the next entry to write, and likewise the read pointer's stages toward the write
  // side. The shown write pointer is the next entry to write, or (WR_STOP_ASYNC) one behind it.
  ptr_t [SYNC_STAGES-1:0] wr_chain;  // write pointer's stages in rd_clk, stage 0 first
  ptr_t [SYNC_STAGES-1:0] rd_chain;  // read pointer's stages in wr_clk
  ptr_t                   occupancy;  // written, not read
  ptr_t                   shown;  // shown to the read side, not read
  logic                   chain_ok;

  for (genvar b = 0; b < PTR_W; b++) begin : g_chain_bit
    for (genvar k = 0; k < SYNC_STAGES; k++) begin : g_stage
      assign wr_chain[k][b] = g_ptr_sync[b].u_sync_wr_ptr.sync_q[k];
      assign rd_chain[k][b] = g_ptr_sync[b].u_sync_rd_ptr.sync_q[k];
    end
  end

  assign occupancy = wr_bin_q - rd_bin_q;
  assign shown     = wr_shown_bin - rd_bin_q;

  always_comb begin
    chain_ok = (occupancy <= ptr_t'(DEPTH)) && (shown <= occupancy);
    chain_ok &= (occupancy - shown) <= ptr_t'(WR_STOP_ASYNC ? 1 : 0);
    chain_ok &= (rd_gray_q == bin_to_gray(rd_bin_q));
    chain_ok &= (gray_to_bin(wr_chain[0]) - rd_bin_q) <= shown;
    chain_ok &= occupancy <= (wr_bin_q - gray_to_bin(rd_chain[0]));
    chain_ok &= (wr_bin_q - gray_to_bin(rd_chain[SYNC_STAGES-1])) <= ptr_t'(DEPTH);
    for (int unsigned k = 1; k < SYNC_STAGES; k++) begin
      chain_ok &= (gray_to_bin(wr_chain[k]) - rd_bin_q) <= (gray_to_bin(wr_chain[k-1]) - rd_bin_q);
      chain_ok &= (wr_bin_q - gray_to_bin(rd_chain[k-1])) <= (wr_bin_q - gray_to_bin(rd_chain[k]));
    end
    // Between edges, the registered copies are the pointers' values before their last edge.
    chain_ok &= (gray_to_bin(wr_gray_q) - gray_to_bin(wr_gray_d)) <= ptr_t'(1);
    chain_ok &= (gray_to_bin(rd_gray_q) - gray_to_bin(rd_gray_d)) <= ptr_t'(1);
    // After a stopped write edge, nothing written is hidden from the read side.
    chain_ok &= !wr_stop_q || (occupancy == shown);
  end

  a_wr_chain :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) chain_ok)
  else $error("elb_fifo_async: pointers and their synchronized copies out of order");

  a_rd_chain :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) chain_ok)
  else $error("elb_fifo_async: pointers and their synchronized copies out of order");

  // Occupancy as each side sees it never exceeds DEPTH; no write when full, no read when empty.
  a_wr_level :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) wr_level <= ptr_t'(DEPTH))
  else $error("elb_fifo_async: write side occupancy above DEPTH");

  a_rd_level :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) rd_level <= ptr_t'(DEPTH))
  else $error("elb_fifo_async: read side occupancy above DEPTH");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
    !wr_push || (occupancy < ptr_t'(DEPTH)))
  else $error("elb_fifo_async: write into a full FIFO");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !rd_pop || (shown != '0))
  else $error("elb_fifo_async: read of an entry not shown to the read side");

  // Stops: no write accepted, nothing shown, while stopped.
  a_wr_stop :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) !wr_stop_i || !wr_ready_o)
  else $error("elb_fifo_async: write accepted while the write side is stopped");

  a_rd_stop :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !rd_stop_i || !rd_valid_o)
  else $error("elb_fifo_async: entry shown while the read side is stopped");

  // Gray pointers change by at most one bit per edge (what makes the crossing safe).
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
    ((wr_gray_q ^ wr_gray_d) & ((wr_gray_q ^ wr_gray_d) - ptr_t'(1))) == '0)
  else $error("elb_fifo_async: write Gray pointer changed in more than one bit");

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
    ((rd_gray_q ^ rd_gray_d) & ((rd_gray_q ^ rd_gray_d) - ptr_t'(1))) == '0)
  else $error("elb_fifo_async: read Gray pointer changed in more than one bit");

  // Write handshake: valid held until ready, payload stable meanwhile (not across a stop, which
  // comes with a reset of the writer).
  a_wr_valid_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n || wr_stop_i)
    !wr_stall_q || wr_valid_i)
  else $error("elb_fifo_async: wr_valid_i dropped before wr_ready_o");

  a_wr_data_stable :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n || wr_stop_i)
    !wr_stall_q || (wr_data_i == wr_data_q))
  else $error("elb_fifo_async: wr_data_i changed while waiting for wr_ready_o");

  // Read handshake: the FIFO holds valid and data until taken (or until a stop).
  a_rd_valid_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || rd_stop_i)
    !rd_stall_q || rd_valid_o)
  else $error("elb_fifo_async: rd_valid_o dropped before rd_ready_i");

  a_rd_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n || rd_stop_i)
    !rd_stall_q || (rd_data_o == rd_data_q))
  else $error("elb_fifo_async: rd_data_o changed while waiting for rd_ready_i");
`endif

endmodule
