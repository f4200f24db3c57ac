// elb_fifo_async: asynchronous FIFO, Gray-coded pointers, flop storage, first-word fall-through.
// Function: wr_data_i is written on wr_valid_i & wr_ready_o (wr_clk); the oldest entry is shown
//   on rd_data_o while rd_valid_o, and leaves on rd_valid_o & rd_ready_i (rd_clk). Pointers cross
//   as Gray code through SYNC_STAGES-flop synchronizers; storage is read only at entries the Gray
//   pointer has declared written. rd_arrived_o counts the entries that became visible to the
//   read side at the last rd_clk edge.
// Latency: a written entry shows on rd_valid_o after SYNC_STAGES to SYNC_STAGES+1 rd_clk edges;
//   a read frees its entry for the writer after as many wr_clk edges. Full throughput needs
//   DEPTH >= 2 * (SYNC_STAGES + 2) at equal clock rates.
// Handshakes: valid/ready on both sides; wr_ready_o and rd_valid_o come from flops and a pointer
//   compare only.
// Parity: PARITY_W > 0 stores even parity over interleaved bit groups (computed in wr_clk);
//   rd_perr_o is high while rd_valid_o shows an entry whose parity is wrong. Injection:
//   wr_par_inv_i inverts bit 0 of a written entry's parity, rd_par_inv_i bit 0 of the check of
//   the shown entry.
// Reset: either side's reset resets both sides (AND of both, released through elb_rst_sync in
//   each domain); entries in the FIFO are lost, and transfers accepted after both releases are
//   delivered complete and in order. test_mode_i = 1 (scan) bypasses the reset synchronizers.
module elb_fifo_async #(
    parameter type         T           = logic [7:0],
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned PARITY_W    = 0
) (
    // Write domain
    input  logic                   wr_clk,
    input  logic                   wr_rst_n,
    input  logic                   wr_valid_i,
    output logic                   wr_ready_o,
    input  T                       wr_data_i,
    // Read domain
    input  logic                   rd_clk,
    input  logic                   rd_rst_n,
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output T                       rd_data_o,
    // Entries that became visible to the read side at the last rd_clk edge (for statistics)
    output logic [$clog2(DEPTH):0] rd_arrived_o,
    // Scan: bypass of the reset synchronizers (static in functional operation)
    input  logic                   test_mode_i,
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

  // Write side state
  logic wr_side_rst_n;
  logic wr_run_q;
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t wr_bin_next;
  ptr_t wr_rd_gray_sync;
  logic wr_full;
  logic wr_push;

  // Read side state
  logic rd_side_rst_n;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;
  ptr_t rd_bin_next;
  ptr_t rd_wr_gray_sync;
  logic rd_empty;
  logic rd_pop;

  // ---------------------------------------------------------------------------------------------
  // Resets: either side's reset clears both sides. The AND asserts asynchronously in both
  // domains at once; each domain releases it through its own reset synchronizer, so the release
  // reaches each side's flops on that side's clock whatever the timing of the two inputs.
  // ---------------------------------------------------------------------------------------------
  logic both_rst_n;

  assign both_rst_n = wr_rst_n & rd_rst_n;

  elb_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_rst_sync (
      .clk        (wr_clk),
      .arst_n_i   (both_rst_n),
      .test_mode_i(test_mode_i),
      .rst_n_o    (wr_side_rst_n)
  );

  elb_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rd_rst_sync (
      .clk        (rd_clk),
      .arst_n_i   (both_rst_n),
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
  // Full: the read pointer is one lap behind, the top two Gray bits inverted, the rest equal.
  assign wr_full     = (wr_gray_q == (wr_rd_gray_sync ^ {2'b11, {(PTR_W - 2) {1'b0}}}));
  assign wr_ready_o  = !wr_full && wr_run_q;
  assign wr_push     = wr_valid_i && wr_ready_o;
  assign wr_bin_next = wr_bin_q + ptr_t'(1);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= bin_to_gray(wr_bin_next);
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
  assign rd_empty    = (rd_gray_q == rd_wr_gray_sync);
  assign rd_valid_o  = !rd_empty;
  assign rd_pop      = rd_valid_o && rd_ready_i;
  assign rd_bin_next = rd_bin_q + ptr_t'(1);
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
  logic wr_stall;
  logic rd_stall;
  logic wr_stall_q;
  logic rd_stall_q;
  T     wr_data_q;
  T     rd_data_q;

  assign wr_level = wr_bin_q - gray_to_bin(wr_rd_gray_sync);
  assign rd_level = gray_to_bin(rd_wr_gray_sync) - rd_bin_q;
  assign wr_stall = wr_valid_i && !wr_ready_o;
  assign rd_stall = rd_valid_o && !rd_ready_i;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_gray_d  <= '0;
      wr_stall_q <= 1'b0;
    end else begin
      wr_gray_d  <= wr_gray_q;
      wr_stall_q <= wr_stall;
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
  // the read pointer <= the write pointer's synchronized stages (oldest last) <= the write
  // pointer, and likewise the read pointer's stages toward the write side.
  ptr_t [SYNC_STAGES-1:0] wr_chain;  // write pointer's stages in rd_clk, stage 0 first
  ptr_t [SYNC_STAGES-1:0] rd_chain;  // read pointer's stages in wr_clk
  ptr_t                   occupancy;
  logic                   chain_ok;

  for (genvar b = 0; b < PTR_W; b++) begin : g_chain_bit
    for (genvar k = 0; k < SYNC_STAGES; k++) begin : g_stage
      assign wr_chain[k][b] = g_ptr_sync[b].u_sync_wr_ptr.sync_q[k];
      assign rd_chain[k][b] = g_ptr_sync[b].u_sync_rd_ptr.sync_q[k];
    end
  end

  assign occupancy = wr_bin_q - rd_bin_q;

  always_comb begin
    chain_ok = (occupancy <= ptr_t'(DEPTH));
    chain_ok &= (wr_gray_q == bin_to_gray(wr_bin_q)) && (rd_gray_q == bin_to_gray(rd_bin_q));
    chain_ok &= (gray_to_bin(wr_chain[0]) - rd_bin_q) <= occupancy;
    chain_ok &= occupancy <= (wr_bin_q - gray_to_bin(rd_chain[0]));
    chain_ok &= (wr_bin_q - gray_to_bin(rd_chain[SYNC_STAGES-1])) <= ptr_t'(DEPTH);
    for (int unsigned k = 1; k < SYNC_STAGES; k++) begin
      chain_ok &= (gray_to_bin(wr_chain[k]) - rd_bin_q) <= (gray_to_bin(wr_chain[k-1]) - rd_bin_q);
      chain_ok &= (wr_bin_q - gray_to_bin(rd_chain[k-1])) <= (wr_bin_q - gray_to_bin(rd_chain[k]));
    end
    // Between edges, the registered copies are the pointers' values before their last edge.
    chain_ok &= (gray_to_bin(wr_gray_q) - gray_to_bin(wr_gray_d)) <= ptr_t'(1);
    chain_ok &= (gray_to_bin(rd_gray_q) - gray_to_bin(rd_gray_d)) <= ptr_t'(1);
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
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !rd_pop || (occupancy != '0))
  else $error("elb_fifo_async: read from an empty FIFO");

  // Gray pointers change by at most one bit per edge (what makes the crossing safe).
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
    ((wr_gray_q ^ wr_gray_d) & ((wr_gray_q ^ wr_gray_d) - ptr_t'(1))) == '0)
  else $error("elb_fifo_async: write Gray pointer changed in more than one bit");

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
    ((rd_gray_q ^ rd_gray_d) & ((rd_gray_q ^ rd_gray_d) - ptr_t'(1))) == '0)
  else $error("elb_fifo_async: read Gray pointer changed in more than one bit");

  // Write handshake: valid held until ready, payload stable meanwhile.
  a_wr_valid_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n) !wr_stall_q || wr_valid_i)
  else $error("elb_fifo_async: wr_valid_i dropped before wr_ready_o");

  a_wr_data_stable :
  assert property (@(posedge wr_clk) disable iff (!wr_side_rst_n)
    !wr_stall_q || (wr_data_i == wr_data_q))
  else $error("elb_fifo_async: wr_data_i changed while waiting for wr_ready_o");

  // Read handshake: the FIFO holds valid and data until taken.
  a_rd_valid_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n) !rd_stall_q || rd_valid_o)
  else $error("elb_fifo_async: rd_valid_o dropped before rd_ready_i");

  a_rd_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_side_rst_n)
    !rd_stall_q || (rd_data_o == rd_data_q))
  else $error("elb_fifo_async: rd_data_o changed while waiting for rd_ready_i");
`endif

endmodule
