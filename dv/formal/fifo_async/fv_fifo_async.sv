// fv_fifo_async: formal harness of the asynchronous FIFO elb_fifo_async (DEPTH = 4,
// SYNC_STAGES = 2, WR_STOP_ASYNC = LAG) for SymbiYosys in multiclock mode (elb_fifo_async.sby).
// The write and read clocks are free inputs sampled on the solver's global time step, so every
// ratio and phase of the two clocks occurs, and so does the reset at any time; each side's stop
// rises at any step and falls at an edge of its clock. The FIFO's own assertions are the
// properties (Gray pointers change one bit per edge, occupancy within DEPTH on each side, no
// write when full, no read of an entry not shown, nothing accepted or shown while stopped,
// handshakes held), with those of its synchronizers. The harness assumes the reset in the first
// step, scan mode off and the write-side input rule (valid held, payload stable until ready,
// outside a stop); it asserts the pointer-chain and synchronizer invariants at every time step,
// not only at clock edges, so that induction may use them.
module fv_fifo_async #(
    parameter bit LAG = 1'b1  // WR_STOP_ASYNC of the FIFO
) (
    // Reset of both sides
    input logic       rst_n,
    // Write domain
    input logic       wr_clk,
    input logic       wr_stop_i,
    input logic       wr_valid_i,
    input logic [3:0] wr_data_i,
    // Read domain
    input logic       rd_clk,
    input logic       rd_stop_i,
    input logic       rd_ready_i
);
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 3;

  typedef logic [3:0] word_t;

  logic wr_ready;
  logic wr_empty;
  logic rd_valid;
  logic rd_empty;
  word_t rd_data;
  logic [2:0] rd_arrived;
  logic rd_perr;
  logic first_q = 1'b1;  // formal only: the first step of the trace
  logic wr_clk_q = 1'b0;
  logic rd_clk_q = 1'b0;
  logic wr_valid_q = 1'b0;
  word_t wr_data_q;
  logic rd_ready_q = 1'b0;
  logic wr_stop_q = 1'b0;
  logic rd_stop_q = 1'b0;
  logic wr_edge;
  logic rd_edge;

  // Each domain's inputs come from flops of that domain: they change only in a step with a
  // rising edge of their clock.
  (* gclk *) logic gclk;

  always_ff @(posedge gclk) begin
    first_q    <= 1'b0;
    wr_clk_q   <= wr_clk;
    rd_clk_q   <= rd_clk;
    wr_valid_q <= wr_valid_i;
    wr_data_q  <= wr_data_i;
    rd_ready_q <= rd_ready_i;
    wr_stop_q  <= wr_stop_i;
    rd_stop_q  <= rd_stop_i;
  end

  assign wr_edge = wr_clk && !wr_clk_q;
  assign rd_edge = rd_clk && !rd_clk_q;

  always_comb begin
    if (first_q) assume (!rst_n && !wr_clk && !rd_clk);
    if (!first_q && !wr_edge) assume ((wr_valid_i == wr_valid_q) && (wr_data_i == wr_data_q));
    if (!first_q && !rd_edge) assume (rd_ready_i == rd_ready_q);
    // A stop rises at any step (asynchronously) and falls only at an edge of its own clock.
    if (!first_q && !wr_edge && wr_stop_q) assume (wr_stop_i);
    if (!first_q && !rd_edge && rd_stop_q) assume (rd_stop_i);
    // Write-side rule of the FIFO: valid held and payload stable after a stalled edge, outside
    // a stop.
    if (u_fifo.wr_stall_q && !wr_stop_i) assume (wr_valid_i && (wr_data_i == u_fifo.wr_data_q));
  end

  // Invariants of the proof, checked at every step (the design checks them at its edges).
  always_comb begin
    if (!first_q) begin
      assert (u_fifo.chain_ok);
    end
    // A stall registered at the last read edge (outside a stop) keeps its entry until the next
    // edge, stopped or not; shown and stable while not stopped.
    if (!first_q && u_fifo.rd_side_rst_n && u_fifo.rd_stall_q) begin
      assert (!rd_empty && (rd_data == u_fifo.rd_data_q));
    end
    if (!first_q) begin
      assert (u_fifo.u_wr_rst_sync.state_ok);
      assert (u_fifo.u_rd_rst_sync.state_ok);
    end
  end

  for (genvar b = 0; b < PTR_W; b++) begin : g_sync_inv
    always_comb begin
      if (!first_q) begin
        assert (u_fifo.g_ptr_sync[b].u_sync_wr_ptr.hist_ok);
        assert (u_fifo.g_ptr_sync[b].u_sync_rd_ptr.hist_ok);
      end
    end
  end

  elb_fifo_async #(
      .T            (word_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (0),
      .WR_STOP_ASYNC(LAG)
  ) u_fifo (
      .rst_n       (rst_n),
      .test_mode_i (1'b0),
      .wr_clk      (wr_clk),
      .wr_stop_i   (wr_stop_i),
      .wr_valid_i  (wr_valid_i),
      .wr_ready_o  (wr_ready),
      .wr_data_i   (wr_data_i),
      .wr_empty_o  (wr_empty),
      .rd_clk      (rd_clk),
      .rd_stop_i   (rd_stop_i),
      .rd_valid_o  (rd_valid),
      .rd_ready_i  (rd_ready_i),
      .rd_data_o   (rd_data),
      .rd_empty_o  (rd_empty),
      .rd_arrived_o(rd_arrived),
      .rd_perr_o   (rd_perr),
      .wr_par_inv_i(1'b0),
      .rd_par_inv_i(1'b0)
  );

  logic unused_out;
  assign unused_out = ^{rd_valid, rd_data, rd_arrived, rd_perr, wr_empty, rd_empty};
endmodule : fv_fifo_async
