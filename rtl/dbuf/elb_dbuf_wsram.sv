// elb_dbuf_wsram: write data SRAM with its write arbiter and shared read port
// (doc/units/dbuf.rst).
//
// Function: one slot per write entry holds {poison, strobes, data} with 8 parity bits
//   (elb_ram_1r1w). Write: a round-robin arbiter takes one port's granule per cycle (wd_ready_o
//   combinational from wd_valid_i); the granule is registered and written in the next cycle.
//   Read: the DFI write path has priority, then the read-modify-write merge read; a forwarding
//   read is taken when neither reads, or the write path reads the same slot (one RAM read serves
//   both). The merge's merged word takes the write register ahead of every port granule.
// Latency: wd transfer in t -> readable from t + 2. wrd_req in t -> wrd_valid_o in t + 2
//   (ELB_WRD_LAT: RAM read, parity check and output register). Forwarding read in t ->
//   fwd_data_valid_o with data and err in t + 1 (RAM output, not registered here). Merge read in
//   t -> mrd_data_valid_o in t + 1 (RAM output); mwr in t -> RAM write in t + 1.
// Handshakes: wd valid/ready; wrd_req fixed latency, never refused; fwd_rd_ready_o is
//   combinational from wrd_req_valid_i and the two slot numbers.
module elb_dbuf_wsram #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type wd_t = logic,
    parameter type wrd_req_t = logic,
    parameter type wrd_t = logic,
    // Writers of granules: the ports and the internal write requester (write-back)
    parameter int unsigned NWR = CFG.num_ports
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Granule writes from the ports
    input  logic     [                     NWR-1:0] wd_valid_i,
    input  wd_t      [                     NWR-1:0] wd_i,
    output logic     [                     NWR-1:0] wd_ready_o,
    // DFI write path read
    input  logic                                    wrd_req_valid_i,
    input  wrd_req_t                                wrd_req_i,
    output logic                                    wrd_valid_o,
    output wrd_t                                    wrd_o,
    // Forwarding read
    input  logic                                    fwd_rd_valid_i,
    input  logic     [   elb_pkg::wslot_w(CFG)-1:0] fwd_rd_slot_i,
    output logic                                    fwd_rd_ready_o,
    output logic                                    fwd_data_valid_o,
    output logic     [ elb_pkg::gran_bits(CFG)-1:0] fwd_data_o,
    output logic                                    fwd_err_o,
    // Read-modify-write merge: slot read and merged word write
    input  logic                                    mrd_valid_i,
    input  logic     [   elb_pkg::wslot_w(CFG)-1:0] mrd_slot_i,
    output logic                                    mrd_ready_o,
    output logic                                    mrd_data_valid_o,
    output logic                                    mrd_poison_o,
    output logic     [elb_pkg::gran_bytes(CFG)-1:0] mrd_strb_o,
    output logic     [ elb_pkg::gran_bits(CFG)-1:0] mrd_data_o,
    output logic                                    mrd_perr_o,
    input  logic                                    mwr_valid_i,
    input  logic     [   elb_pkg::wslot_w(CFG)-1:0] mwr_slot_i,
    input  logic                                    mwr_poison_i,
    input  logic     [elb_pkg::gran_bytes(CFG)-1:0] mwr_strb_i,
    input  logic     [ elb_pkg::gran_bits(CFG)-1:0] mwr_data_i,
    // Parity error on a read (one cycle after the read)
    output logic                                    perr_o,
    // Parity injection (safety monitor): armed, made on this cycle's RAM write
    input  logic                                    par_inv_arm_i,
    output logic                                    par_inv_done_o
);

  localparam int unsigned NP = NWR;
  localparam int unsigned NS = CFG.wr_pool;
  localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG);
  localparam int unsigned PORT_W = elb_pkg::idx_w(NWR);
  localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG);
  localparam int unsigned GRAN_BYTES = elb_pkg::gran_bytes(CFG);
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned GCOL_W = elb_pkg::gcol_w(CFG);
  localparam int unsigned ADDR_W = RANK_W + BG_W + BA_W + CFG.row_w + GCOL_W;
  localparam int unsigned WORD_W = 1 + GRAN_BYTES + GRAN_BITS;
  localparam int unsigned PARITY_W = 8;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // RAM word layout.
  typedef struct packed {
    logic poison;
    logic [GRAN_BYTES-1:0] strb;
    logic [GRAN_BITS-1:0] data;
  } word_t;

  if ($bits(word_t) != int'(WORD_W)) begin : g_chk_word
    $error("elb_dbuf_wsram: RAM word layout mismatch");
  end
  if ($bits(wd_t) != int'(SLOT_W + WORD_W)) begin : g_chk_wd_t
    $error("elb_dbuf_wsram: wd_t width does not match the configuration");
  end
  if ($bits(wrd_req_t) != int'(SLOT_W + 1 + ADDR_W)) begin : g_chk_wrd_req_t
    $error("elb_dbuf_wsram: wrd_req_t width does not match the configuration");
  end
  if ($bits(wrd_t) != int'(2 + ADDR_W + GRAN_BYTES + GRAN_BITS)) begin : g_chk_wrd_t
    $error("elb_dbuf_wsram: wrd_t width does not match the configuration");
  end

  // ------------------------------------------------------------------------------------------
  // Write port: arbiter, registered granule, RAM write in the next cycle
  // ------------------------------------------------------------------------------------------
  logic [NP-1:0] wd_gnt;
  port_t wd_gnt_idx;
  logic wd_fire;
  logic wr_valid_q;
  slot_t wr_slot_q;
  word_t wr_word_q;
  word_t wd_word;

  elb_arb_rr #(
      .N(NP)
  ) u_wd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (wd_valid_i),
      .advance_i(wd_fire),
      .gnt_o    (wd_gnt),
      .gnt_idx_o(wd_gnt_idx)
  );

  // A merged word takes the write register: no port granule in that cycle.
  assign wd_fire = (|wd_gnt) && !mwr_valid_i;
  assign wd_ready_o = mwr_valid_i ? '0 : wd_gnt;

  always_comb begin
    wd_word.poison = wd_i[wd_gnt_idx].poison;
    wd_word.strb   = wd_i[wd_gnt_idx].strb;
    wd_word.data   = wd_i[wd_gnt_idx].data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wd_fire || mwr_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (mwr_valid_i) begin
      wr_slot_q <= mwr_slot_i;
      wr_word_q.poison <= mwr_poison_i;
      wr_word_q.strb <= mwr_strb_i;
      wr_word_q.data <= mwr_data_i;
    end else if (wd_fire) begin
      wr_slot_q <= wd_i[wd_gnt_idx].slot;
      wr_word_q <= wd_word;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read port: write path first; forwarding when free or reading the same slot
  // ------------------------------------------------------------------------------------------
  logic  fwd_rd_fire;
  logic  rd_en;
  slot_t rd_slot;
  word_t rd_word;
  logic  rd_perr;
  logic  rd_wrd_q;
  logic  rd_fwd_q;
  logic  rd_mrd_q;
  logic  mrd_fire;
  addr_t rd_addr_q;

  // The free flag of a write-path read is handled by the slot allocator.
  logic  unused_wrd_free;
  assign unused_wrd_free = wrd_req_i.free;

  assign mrd_ready_o = !wrd_req_valid_i;
  assign mrd_fire = mrd_valid_i && mrd_ready_o;
  assign fwd_rd_ready_o = wrd_req_valid_i ? (wrd_req_i.slot == fwd_rd_slot_i) : !mrd_valid_i;
  assign fwd_rd_fire = fwd_rd_valid_i && fwd_rd_ready_o;
  assign rd_en = wrd_req_valid_i || mrd_fire || fwd_rd_fire;

  always_comb begin
    if (wrd_req_valid_i) begin
      rd_slot = wrd_req_i.slot;
    end else if (mrd_valid_i) begin
      rd_slot = mrd_slot_i;
    end else begin
      rd_slot = fwd_rd_slot_i;
    end
  end

  elb_ram_1r1w #(
      .DEPTH   (NS),
      .WIDTH   (WORD_W),
      .PARITY_W(PARITY_W)
  ) u_ram (
      .clk      (clk),
      .we_i     (wr_valid_q),
      .waddr_i  (wr_slot_q),
      .wdata_i  (wr_word_q),
      .par_inv_i(par_inv_done_o),
      .re_i     (rd_en),
      .raddr_i  (rd_slot),
      .rdata_o  (rd_word),
      .perr_o   (rd_perr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wrd_q <= 1'b0;
      rd_fwd_q <= 1'b0;
      rd_mrd_q <= 1'b0;
    end else begin
      rd_wrd_q <= wrd_req_valid_i;
      rd_fwd_q <= fwd_rd_fire;
      rd_mrd_q <= mrd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (wrd_req_valid_i) begin
      rd_addr_q <= wrd_req_i.addr;
    end
  end

  // Write path output register (second cycle of ELB_WRD_LAT).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrd_valid_o <= 1'b0;
    end else begin
      wrd_valid_o <= rd_wrd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_wrd_q) begin
      wrd_o.perr   <= rd_perr;
      wrd_o.poison <= rd_word.poison;
      wrd_o.addr   <= rd_addr_q;
      wrd_o.strb   <= rd_word.strb;
      wrd_o.data   <= rd_word.data;
    end
  end

  // Forwarding data straight from the RAM output.
  assign fwd_data_valid_o = rd_fwd_q;
  assign fwd_data_o = rd_word.data;
  assign fwd_err_o = rd_word.poison || rd_perr;

  // Merge read data straight from the RAM output.
  assign mrd_data_valid_o = rd_mrd_q;
  assign mrd_poison_o = rd_word.poison;
  assign mrd_strb_o = rd_word.strb;
  assign mrd_data_o = rd_word.data;
  assign mrd_perr_o = rd_perr;

  assign perr_o = (rd_wrd_q || rd_fwd_q || rd_mrd_q) && rd_perr;
  assign par_inv_done_o = par_inv_arm_i && wr_valid_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wd_gnt))
  else $error("elb_dbuf_wsram: write grant not one-hot");

  a_wrd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wrd_req_valid_i |-> ##2 wrd_valid_o)
  else $error("elb_dbuf_wsram: wrd_valid_o not ELB_WRD_LAT cycles after the request");

  a_wrd_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !wrd_req_valid_i |-> ##2 !wrd_valid_o)
  else $error("elb_dbuf_wsram: wrd_valid_o without a request");

  a_wrd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrd_req_valid_i |-> (32'(wrd_req_i.slot) < NS))
  else $error("elb_dbuf_wsram: write path reads a slot out of range");

  a_mrd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_fire |-> (32'(mrd_slot_i) < NS))
  else $error("elb_dbuf_wsram: merge reads a slot out of range");

  a_mwr_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) mwr_valid_i |-> (32'(mwr_slot_i) < NS))
  else $error("elb_dbuf_wsram: merge writes a slot out of range");

  a_fwd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_rd_fire |-> (32'(fwd_rd_slot_i) < NS))
  else $error("elb_dbuf_wsram: forwarding reads a slot out of range");

  // Port granules waiting for their ready.
  logic [NP-1:0] wd_stall;
  assign wd_stall = wd_valid_i & ~wd_ready_o;

  for (genvar p = 0; p < NP; p++) begin : g_chk_port
    a_wd_valid_hold :
    assert property (@(posedge clk) disable iff (!rst_n) wd_stall[p] |=> wd_valid_i[p])
    else $error("elb_dbuf_wsram: wd_valid_i[%0d] dropped before wd_ready_o", p);

    a_wd_stable :
    assert property (@(posedge clk) disable iff (!rst_n) wd_stall[p] |=> $stable(wd_i[p]))
    else $error("elb_dbuf_wsram: wd_i[%0d] changed while waiting", p);

    a_wd_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n) wd_valid_i[p] |-> (32'(wd_i[p].slot) < NS))
    else $error("elb_dbuf_wsram: port %0d writes a slot out of range", p);
  end
`endif

endmodule : elb_dbuf_wsram
