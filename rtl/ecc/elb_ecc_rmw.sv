// elb_ecc_rmw: read-modify-write merge pipeline (doc/units/ecc.rst, "Read-modify-write merge").
// Function: a decoded granule of an RMW read (fill src ELB_SRC_RMW, buf_idx = its write's slot)
//   whose slot is armed enters a FIFO (slot, ue, line); the head's slot is read through the data
//   buffers' merge port; per byte the slot's strobed bytes are kept and the others taken from the
//   decoded line; every strobe is set; poison = slot poison | parity error | ue. The merged word
//   is written back into the slot and done_valid_o reports it to the transaction scheduler.
//   A slot is armed by its RMW read's insertion and disarmed by the first fill taken for it, so a
//   second delivery of the read (CA parity replay) or a fill for a freed slot is dropped. A read
//   lost with its slot still armed (lost_valid_i: it left the replay buffer with its data lost)
//   disarms the slot and retry_valid_o tells the scheduler to request the read again.
// Latency: fill in t -> FIFO t + 1 -> slot read r >= t + 1 -> merged word mwr_valid_o r + 2 ->
//   done_valid_o r + 3 (the cycle the data buffers write the RAM). One merge per 2 cycles.
//   lost_valid_i in t -> slot disarmed and retry_valid_o in t + 1.
// Handshakes: mrd valid/ready (ready from the data buffers: no write-path read this cycle);
//   mrd_data_valid_i fixed one cycle after the read; mwr and done are never refused. The FIFO
//   cannot overflow: at most ELB_RMW_MAX RMW reads wait for their merge (transaction scheduler).
module elb_ecc_rmw #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type rd_fill_t = logic,
    localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG),
    localparam int unsigned GRAN_BYTES = elb_pkg::gran_bytes(CFG)
) (
    // Clock and reset
    input  logic                      clk,
    input  logic                      rst_n,
    // Arming: an RMW read for the slot entered the read pool
    input  logic                      arm_valid_i,
    input  logic     [    SLOT_W-1:0] arm_slot_i,
    // Loss of the RMW read of a slot (safety monitor) and the retry of that read (scheduler)
    input  logic                      lost_valid_i,
    input  logic     [    SLOT_W-1:0] lost_slot_i,
    output logic                      retry_valid_o,
    output logic     [    SLOT_W-1:0] retry_slot_o,
    // Decoded granules of the ECC decoder
    input  logic                      fill_valid_i,
    input  rd_fill_t                  fill_i,
    // Slot read through the data buffers' merge port
    output logic                      mrd_valid_o,
    output logic     [    SLOT_W-1:0] mrd_slot_o,
    input  logic                      mrd_ready_i,
    input  logic                      mrd_data_valid_i,
    input  logic                      mrd_poison_i,
    input  logic     [GRAN_BYTES-1:0] mrd_strb_i,
    input  logic     [ GRAN_BITS-1:0] mrd_data_i,
    input  logic                      mrd_perr_i,
    // Merged word into the slot
    output logic                      mwr_valid_o,
    output logic     [    SLOT_W-1:0] mwr_slot_o,
    output logic                      mwr_poison_o,
    output logic     [GRAN_BYTES-1:0] mwr_strb_o,
    output logic     [ GRAN_BITS-1:0] mwr_data_o,
    // Merge done (the merged word is written in this cycle)
    output logic                      done_valid_o,
    output logic     [    SLOT_W-1:0] done_slot_o,
    output logic                      done_ue_o
);

  localparam int unsigned NS = CFG.wr_pool;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic ue;
    logic [GRAN_BITS-1:0] data;
  } line_t;

  if (GRAN_BITS != GRAN_BYTES * 8) begin : g_chk_gran
    $error("elb_ecc_rmw: granule bits and bytes disagree");
  end

  // ------------------------------------------------------------------------------------------
  // Arming and FIFO of decoded lines
  // ------------------------------------------------------------------------------------------
  logic [NS-1:0] armed_q;
  logic [SLOT_W-1:0] fill_slot;
  logic take;
  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  line_t fifo_in;
  line_t head;
  logic [$clog2(elb_pkg::ELB_RMW_MAX+1)-1:0] fifo_count;

  logic retry;
  logic retry_q;
  logic [SLOT_W-1:0] retry_slot_q;

  assign fill_slot = SLOT_W'(fill_i.buf_idx);
  assign take = fill_valid_i && (fill_i.src == elb_pkg::ELB_SRC_RMW) && armed_q[fill_slot];

  // A lost read whose slot is still armed never delivers: its fill was neither taken nor is
  // one still to come (the safety monitor releases a read as lost only once the DFI interface
  // is idle, and its loss reaches this unit no earlier than the decoder's last fill of that
  // read; a fill taken in the same cycle wins). A slot already disarmed has its merge taken or
  // done: the write stays as it is.
  assign retry = lost_valid_i && armed_q[lost_slot_i] && !(take && (fill_slot == lost_slot_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NS; s++) begin
        if (arm_valid_i && (arm_slot_i == SLOT_W'(s))) begin
          armed_q[s] <= 1'b1;
        end else if ((take && (fill_slot == SLOT_W'(s))) || (retry && (lost_slot_i == SLOT_W'(s))))
        begin
          armed_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= 1'b0;
    end else begin
      retry_q <= retry;
    end
  end

  always_ff @(posedge clk) begin
    if (retry) begin
      retry_slot_q <= lost_slot_i;
    end
  end

  assign retry_valid_o = retry_q;
  assign retry_slot_o  = retry_slot_q;

  always_comb begin
    fifo_in.slot = fill_slot;
    fifo_in.ue   = fill_i.ue;
    fifo_in.data = fill_i.data;
  end

  elb_fifo_sync #(
      .T           (line_t),
      .DEPTH       (elb_pkg::ELB_RMW_MAX),
      .FALL_THROUGH(1'b0)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (take),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // ------------------------------------------------------------------------------------------
  // Slot read, then the merge from the RAM output one cycle later (head popped then)
  // ------------------------------------------------------------------------------------------
  logic rd_busy_q;
  logic mrd_fire;

  assign mrd_valid_o = fifo_valid && !rd_busy_q;
  assign mrd_slot_o = head.slot;
  assign mrd_fire = mrd_valid_o && mrd_ready_i;
  assign fifo_pop = rd_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
    end else begin
      rd_busy_q <= mrd_fire;
    end
  end

  // Per byte: the write's byte where its strobe is set, else the decoded DRAM byte.
  logic [GRAN_BITS-1:0] merged;

  always_comb begin
    for (int unsigned k = 0; k < GRAN_BYTES; k++) begin
      merged[k*8+:8] = mrd_strb_i[k] ? mrd_data_i[k*8+:8] : head.data[k*8+:8];
    end
  end

  logic mwr_valid_q;
  logic [SLOT_W-1:0] mwr_slot_q;
  logic mwr_poison_q;
  logic [GRAN_BITS-1:0] mwr_data_q;
  logic done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  logic done_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mwr_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      mwr_valid_q  <= rd_busy_q;
      done_valid_q <= mwr_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_busy_q) begin
      mwr_slot_q   <= head.slot;
      mwr_poison_q <= mrd_poison_i || mrd_perr_i || head.ue;
      mwr_data_q   <= merged;
    end
    if (mwr_valid_q) begin
      done_slot_q <= mwr_slot_q;
      done_ue_q   <= mwr_poison_q;
    end
  end

  assign mwr_valid_o = mwr_valid_q;
  assign mwr_slot_o = mwr_slot_q;
  assign mwr_poison_o = mwr_poison_q;
  assign mwr_strb_o = '1;
  assign mwr_data_o = mwr_data_q;
  assign done_valid_o = done_valid_q;
  assign done_slot_o = done_slot_q;
  assign done_ue_o = done_ue_q;

  // Fill fields used by the return buffers only; FIFO fill level (checked below).
  logic unused;
  assign unused = ^{fill_i, fifo_count};

`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fifo_in_ready)
  else $error("elb_ecc_rmw: merge FIFO overflow (more than ELB_RMW_MAX reads waiting)");

  a_data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_data_valid_i == rd_busy_q)
  else $error("elb_ecc_rmw: merge read data without a read, or missing");

  a_merge_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_busy_q |-> fifo_valid)
  else $error("elb_ecc_rmw: merge without a FIFO head");

  a_mrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mrd_valid_o && !mrd_ready_i) |=> (mrd_valid_o && $stable(
      mrd_slot_o
  )))
  else $error("elb_ecc_rmw: merge read request dropped or changed before ready");

  a_arm_free :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid_i |-> !armed_q[arm_slot_i])
  else $error("elb_ecc_rmw: slot armed twice");

  // A lost read is never armed again in its loss cycle: its write was still waiting for it.
  a_lost_no_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    lost_valid_i |-> !(arm_valid_i && (arm_slot_i == lost_slot_i)))
  else $error("elb_ecc_rmw: RMW read lost in the cycle its slot is armed");

  // A slot retried after a lost read takes no RMW fill until its next arming: no fill of the
  // lost read comes after its loss (it would otherwise merge into the retried read's slot).
  logic [NS-1:0] retried_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NS; s++) begin
        if (arm_valid_i && (arm_slot_i == SLOT_W'(s))) begin
          retried_q[s] <= 1'b0;
        end else if (retry && (lost_slot_i == SLOT_W'(s))) begin
          retried_q[s] <= 1'b1;
        end
      end
    end
  end

  a_no_fill_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fill_valid_i && (fill_i.src == elb_pkg::ELB_SRC_RMW)) |-> !retried_q[fill_slot])
  else $error("elb_ecc_rmw: fill of an RMW read after its loss");
`endif

endmodule : elb_ecc_rmw
