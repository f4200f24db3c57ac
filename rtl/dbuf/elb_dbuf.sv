// elb_dbuf: data buffers of Elbe-DDRC (doc/units/dbuf.rst): the write data SRAM with its slot
// allocator and per-port quotas, forwarding from it, and one read return buffer per port.
//
// Function: slots are granted to ports (elb_dbuf_wslot) and written one granule per cycle
//   (elb_dbuf_wsram); the DFI write path reads a slot with priority; the slot is freed by the
//   safety monitor's release once its write has left the CA parity alert window (wslot_rel),
//   since a replay reads it again; forwarding copies a slot into a return-buffer entry
//   (elb_dbuf_fwd). Fills from the ECC decoder and forwarded data go to the return buffer of
//   their port (elb_dbuf_rob; fills first), which releases granules in per-ID order; a fill is
//   delivered only once the safety monitor has released its read (rd_rel), forwarded data at
//   once. A free-running 16-bit core-cycle counter is the time base
//   of the read timeouts.
// Latency: wrd_req -> wrd_o ELB_WRD_LAT = 2 cycles; fill -> rob_out in the same cycle by the
//   bypass; see the unit specification for every path.
// Handshakes: valid/ready on wd, fwd, rob_alloc and rob_out; wslot_gnt_o a one-cycle grant;
//   wrd_req and fill are fixed-latency inputs without backpressure.
module elb_dbuf #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type wd_t = logic,
    parameter type wrd_req_t = logic,
    parameter type wrd_t = logic,
    parameter type rd_fill_t = logic,
    parameter type rob_out_t = logic,
    parameter type fwd_req_t = logic,
    localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG),
    localparam int unsigned ROB_W = elb_pkg::rob_idx_w(CFG),
    localparam int unsigned GRAN_BITS = elb_pkg::gran_bits(CFG),
    localparam int unsigned GRAN_BYTES = elb_pkg::gran_bytes(CFG)
) (
    // Clock and reset
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Registers
    input  elb_pkg::elb_csr_t                                       csr_i,
    // Write slot allocation and release, per port
    input  logic              [CFG.num_ports-1:0]                   wslot_req_i,
    output logic              [CFG.num_ports-1:0]                   wslot_gnt_o,
    output logic              [CFG.num_ports-1:0][      SLOT_W-1:0] wslot_idx_o,
    input  logic              [CFG.num_ports-1:0]                   wslot_free_valid_i,
    input  logic              [CFG.num_ports-1:0][      SLOT_W-1:0] wslot_free_idx_i,
    // Safety monitor: write slot free, read release (err: data lost, answer SLVERR)
    input  logic                                                    wslot_rel_valid_i,
    input  logic              [       SLOT_W-1:0]                   wslot_rel_idx_i,
    input  logic                                                    rd_rel_valid_i,
    input  logic              [       PORT_W-1:0]                   rd_rel_port_i,
    input  logic              [        ROB_W-1:0]                   rd_rel_idx_i,
    input  logic                                                    rd_rel_err_i,
    // Write data granules, per port
    input  logic              [CFG.num_ports-1:0]                   wd_valid_i,
    input  wd_t               [CFG.num_ports-1:0]                   wd_i,
    output logic              [CFG.num_ports-1:0]                   wd_ready_o,
    // DFI write path: slot read -> write data to the ECC encoder (wrd_req_i.free is not used)
    input  logic                                                    wrd_req_valid_i,
    input  wrd_req_t                                                wrd_req_i,
    output logic                                                    wrd_valid_o,
    output wrd_t                                                    wrd_o,
    // Read forwarding from the write data SRAM
    input  logic                                                    fwd_valid_i,
    input  fwd_req_t                                                fwd_i,
    output logic                                                    fwd_ready_o,
    // Read fills from the ECC decoder
    input  logic                                                    fill_valid_i,
    input  rd_fill_t                                                fill_i,
    // Return-buffer reservation, per port
    input  logic              [CFG.num_ports-1:0]                   rob_alloc_valid_i,
    input  logic              [CFG.num_ports-1:0][CFG.axi_id_w-1:0] rob_alloc_id_i,
    output logic              [CFG.num_ports-1:0]                   rob_alloc_ready_o,
    output logic              [CFG.num_ports-1:0][       ROB_W-1:0] rob_alloc_idx_o,
    // Return-buffer output, per port
    output logic              [CFG.num_ports-1:0]                   rob_out_valid_o,
    output rob_out_t          [CFG.num_ports-1:0]                   rob_out_o,
    input  logic              [CFG.num_ports-1:0]                   rob_out_ready_i,
    // Events and faults (one-cycle pulses)
    output logic              [CFG.num_ports-1:0]                   evt_rd_gran_o,
    output logic              [CFG.num_ports-1:0]                   flt_rd_timeout_o,
    output logic                                                    flt_perr_o,
    // Parity errors by RAM kind {return buffers, write data SRAM}, registered like flt_perr_o
    output logic              [              1:0]                   perr_src_o,
    // Parity injection (safety monitor): armed per RAM kind, made (one pulse per RAM write)
    input  logic              [              1:0]                   par_inv_arm_i,
    output logic                                                    par_inv_done_o,
    // Read-modify-write merge port (ECC merge pipeline): slot read, merged word write
    input  logic                                                    mrd_valid_i,
    input  logic              [       SLOT_W-1:0]                   mrd_slot_i,
    output logic                                                    mrd_ready_o,
    output logic                                                    mrd_data_valid_o,
    output logic                                                    mrd_poison_o,
    output logic              [   GRAN_BYTES-1:0]                   mrd_strb_o,
    output logic              [    GRAN_BITS-1:0]                   mrd_data_o,
    output logic                                                    mrd_perr_o,
    input  logic                                                    mwr_valid_i,
    input  logic              [       SLOT_W-1:0]                   mwr_slot_i,
    input  logic                                                    mwr_poison_i,
    input  logic              [   GRAN_BYTES-1:0]                   mwr_strb_i,
    input  logic              [    GRAN_BITS-1:0]                   mwr_data_i,
    // Internal write requester (write-back): slot, granule write, free of a dropped write-back
    input  logic                                                    wb_slot_req_i,
    output logic                                                    wb_slot_gnt_o,
    output logic              [       SLOT_W-1:0]                   wb_slot_idx_o,
    input  logic                                                    wb_wd_valid_i,
    input  wd_t                                                     wb_wd_i,
    output logic                                                    wb_wd_ready_o,
    input  logic                                                    wb_free_valid_i,
    input  logic              [       SLOT_W-1:0]                   wb_free_idx_i
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NS = CFG.wr_pool;
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned QUOTA_W = $bits(csr_i.port.wr_quota[0]);
  localparam int unsigned TM_W = $bits(csr_i.port.rd_timeout);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [ROB_W-1:0] idx_t;
  typedef logic [TM_W-1:0] tm_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_dbuf: configuration outside the supported bounds");
  end
  if (NP > elb_pkg::ELB_MAX_PORTS) begin : g_chk_ports
    $error("elb_dbuf: more ports than the register layout holds");
  end
  if ((NS < 2) || (CFG.rob_depth < 2)) begin : g_chk_depths
    $error("elb_dbuf: wr_pool and rob_depth must be >= 2");
  end
  if ($bits(
          rd_fill_t
      ) != int'($bits(
          elb_pkg::elb_src_e
      ) + PORT_W + BUF_W + 2 + GRAN_BITS)) begin : g_chk_rd_fill_t
    $error("elb_dbuf: rd_fill_t width does not match the configuration");
  end
  if (elb_pkg::ELB_WRD_LAT != 2) begin : g_chk_wrd_lat
    $error("elb_dbuf: the write data read is built for ELB_WRD_LAT = 2");
  end

  // Only the quota and timeout fields of the register outputs are used here; the CE flag of a
  // fill is for the write-back of corrected data, which this unit does not perform.
  logic unused_inputs;
  assign unused_inputs = ^{csr_i, fill_i.ce};

  // ------------------------------------------------------------------------------------------
  // Time base of the read timeouts
  // ------------------------------------------------------------------------------------------
  tm_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + tm_t'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write slot allocation
  // ------------------------------------------------------------------------------------------
  // Hazard: a forwarding request may still wait when the safety monitor frees the slot it names
  // (its write has issued). Unless the request is taken in that cycle (one RAM read then serves
  // both), the free is deferred until the request's transfer, so the slot cannot be granted and
  // overwritten before the forwarding read has its data.
  logic  wr_free_req;
  logic  wr_free_defer;
  logic  wr_free_now;
  logic  fwd_fire;
  logic  late_free_valid_q;
  slot_t late_free_idx_q;
  logic  late_free;

  assign fwd_fire = fwd_valid_i && fwd_ready_o;
  assign wr_free_req = wslot_rel_valid_i;
  assign wr_free_defer = wr_free_req && fwd_valid_i && !fwd_ready_o &&
      (fwd_i.slot == wslot_rel_idx_i);
  assign wr_free_now = wr_free_req && !wr_free_defer;
  assign late_free = late_free_valid_q && fwd_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_free_valid_q <= 1'b0;
    end else if (wr_free_defer) begin
      late_free_valid_q <= 1'b1;
    end else if (fwd_fire) begin
      late_free_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_free_defer) begin
      late_free_idx_q <= wslot_rel_idx_i;
    end
  end

  // Slot requesters: the ports 0 .. NP-1 and the internal write requester NP (write-back).
  localparam int unsigned NQ = NP + 1;
  localparam int unsigned OWNER_W = elb_pkg::idx_w(NQ);

  typedef logic [OWNER_W-1:0] owner_t;

  slot_t wslot_idx;
  logic [NS-1:0] slot_busy;
  owner_t [NS-1:0] slot_owner;
  logic [NQ-1:0][QUOTA_W-1:0] slot_quota;
  logic [NQ-1:0] slot_req;
  logic [NQ-1:0] slot_gnt;
  logic [NQ-1:0] slot_free_valid;
  slot_t [NQ-1:0] slot_free_idx;
  logic [NQ-1:0] wd_valid_all;
  wd_t [NQ-1:0] wd_all;
  logic [NQ-1:0] wd_ready_all;

  assign slot_quota = {csr_i.rmw.wb_quota, csr_i.port.wr_quota[NP-1:0]};
  assign slot_req = {wb_slot_req_i, wslot_req_i};
  assign wslot_gnt_o = slot_gnt[NP-1:0];
  assign wb_slot_gnt_o = slot_gnt[NP];
  assign wb_slot_idx_o = wslot_idx;
  assign slot_free_valid = {wb_free_valid_i, wslot_free_valid_i};
  assign slot_free_idx = {wb_free_idx_i, wslot_free_idx_i};
  assign wd_valid_all = {wb_wd_valid_i, wd_valid_i};
  assign wd_all = {wb_wd_i, wd_i};
  assign wd_ready_o = wd_ready_all[NP-1:0];
  assign wb_wd_ready_o = wd_ready_all[NP];

  elb_dbuf_wslot #(
      .NP     (NQ),
      .NS     (NS),
      .QUOTA_W(QUOTA_W)
  ) u_wslot (
      .clk              (clk),
      .rst_n            (rst_n),
      .quota_i          (slot_quota),
      .req_i            (slot_req),
      .gnt_o            (slot_gnt),
      .idx_o            (wslot_idx),
      .port_free_valid_i(slot_free_valid),
      .port_free_idx_i  (slot_free_idx),
      .wr_free_valid_i  (wr_free_now),
      .wr_free_idx_i    (wslot_rel_idx_i),
      .late_free_valid_i(late_free),
      .late_free_idx_i  (late_free_idx_q),
      .busy_o           (slot_busy),
      .owner_o          (slot_owner)
  );

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      wslot_idx_o[p] = wslot_idx;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write data SRAM and forwarding
  // ------------------------------------------------------------------------------------------
  logic fwd_rd_valid;
  slot_t fwd_rd_slot;
  logic fwd_rd_ready;
  logic fwd_data_valid;
  logic [GRAN_BITS-1:0] fwd_data;
  logic fwd_err;
  logic wsram_perr;
  logic wsram_inv_done;

  elb_dbuf_wsram #(
      .CFG      (CFG),
      .wd_t     (wd_t),
      .wrd_req_t(wrd_req_t),
      .wrd_t    (wrd_t),
      .NWR      (NQ)
  ) u_wsram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wd_valid_i      (wd_valid_all),
      .wd_i            (wd_all),
      .wd_ready_o      (wd_ready_all),
      .wrd_req_valid_i (wrd_req_valid_i),
      .wrd_req_i       (wrd_req_i),
      .wrd_valid_o     (wrd_valid_o),
      .wrd_o           (wrd_o),
      .fwd_rd_valid_i  (fwd_rd_valid),
      .fwd_rd_slot_i   (fwd_rd_slot),
      .fwd_rd_ready_o  (fwd_rd_ready),
      .fwd_data_valid_o(fwd_data_valid),
      .fwd_data_o      (fwd_data),
      .fwd_err_o       (fwd_err),
      .mrd_valid_i     (mrd_valid_i),
      .mrd_slot_i      (mrd_slot_i),
      .mrd_ready_o     (mrd_ready_o),
      .mrd_data_valid_o(mrd_data_valid_o),
      .mrd_poison_o    (mrd_poison_o),
      .mrd_strb_o      (mrd_strb_o),
      .mrd_data_o      (mrd_data_o),
      .mrd_perr_o      (mrd_perr_o),
      .mwr_valid_i     (mwr_valid_i),
      .mwr_slot_i      (mwr_slot_i),
      .mwr_poison_i    (mwr_poison_i),
      .mwr_strb_i      (mwr_strb_i),
      .mwr_data_i      (mwr_data_i),
      .perr_o          (wsram_perr),
      .par_inv_arm_i   (par_inv_arm_i[0]),
      .par_inv_done_o  (wsram_inv_done)
  );

  logic [NP-1:0] fill_hit;
  logic fwd_wr_valid;
  port_t fwd_wr_port;
  idx_t fwd_wr_idx;
  logic fwd_wr_err;
  logic [GRAN_BITS-1:0] fwd_wr_data;

  // A fill of a port read writes its port's return buffer in this cycle; forwarded data waits
  // for another. Fills of internal reads (read-modify-write, scrub) go to the ECC unit only.
  logic fill_port;

  assign fill_port = fill_valid_i && (fill_i.src == elb_pkg::ELB_SRC_PORT);

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      fill_hit[p] = fill_port && (fill_i.port == port_t'(p));
    end
  end

  elb_dbuf_fwd #(
      .CFG      (CFG),
      .fwd_req_t(fwd_req_t)
  ) u_fwd (
      .clk            (clk),
      .rst_n          (rst_n),
      .fwd_valid_i    (fwd_valid_i),
      .fwd_i          (fwd_i),
      .fwd_ready_o    (fwd_ready_o),
      .rd_valid_o     (fwd_rd_valid),
      .rd_slot_o      (fwd_rd_slot),
      .rd_ready_i     (fwd_rd_ready),
      .rd_data_valid_i(fwd_data_valid),
      .rd_data_i      (fwd_data),
      .rd_err_i       (fwd_err),
      .port_busy_i    (fill_hit),
      .wr_valid_o     (fwd_wr_valid),
      .wr_port_o      (fwd_wr_port),
      .wr_idx_o       (fwd_wr_idx),
      .wr_err_o       (fwd_wr_err),
      .wr_data_o      (fwd_wr_data)
  );

  // ------------------------------------------------------------------------------------------
  // Return buffers, one per port
  // ------------------------------------------------------------------------------------------
  logic [NP-1:0] rob_perr;
  logic [NP-1:0] rob_wr;
  logic [NP-1:0] rob_inv_arm;
  logic [NP-1:0] rob_inv_done;

  // A one-shot parity injection goes to one return buffer: the lowest port filled in the cycle
  // (the armed buffer stores that fill instead of bypassing it).
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      rob_inv_arm[p] = par_inv_arm_i[1] && !taken;
      taken = taken || rob_wr[p];
    end
  end

  assign par_inv_done_o = wsram_inv_done || (|rob_inv_done);
  idx_t fill_idx;

  assign fill_idx = fill_i.buf_idx[ROB_W-1:0];

  for (genvar p = 0; p < NP; p++) begin : g_rob
    logic wr_valid;
    idx_t wr_idx;
    logic wr_err;
    logic [GRAN_BITS-1:0] wr_data;
    logic wr_rel;
    logic fwd_hit;
    logic rel_hit;

    assign fwd_hit = fwd_wr_valid && (fwd_wr_port == port_t'(p));
    assign wr_valid = fill_hit[p] || fwd_hit;
    assign rob_wr[p] = wr_valid;
    assign wr_idx = fill_hit[p] ? fill_idx : fwd_wr_idx;
    assign wr_err = fill_hit[p] ? fill_i.ue : fwd_wr_err;
    assign wr_data = fill_hit[p] ? fill_i.data : fwd_wr_data;
    // Forwarded data has no DFI command and so no alert window: released with its write.
    assign wr_rel = !fill_hit[p];
    assign rel_hit = rd_rel_valid_i && (rd_rel_port_i == port_t'(p));

    elb_dbuf_rob #(
        .CFG      (CFG),
        .rob_out_t(rob_out_t),
        .TM_W     (TM_W)
    ) u_rob (
        .clk           (clk),
        .rst_n         (rst_n),
        .now_i         (now_q),
        .timeout_i     (csr_i.port.rd_timeout),
        .alloc_valid_i (rob_alloc_valid_i[p]),
        .alloc_id_i    (rob_alloc_id_i[p]),
        .alloc_ready_o (rob_alloc_ready_o[p]),
        .alloc_idx_o   (rob_alloc_idx_o[p]),
        .wr_valid_i    (wr_valid),
        .wr_idx_i      (wr_idx),
        .wr_err_i      (wr_err),
        .wr_data_i     (wr_data),
        .wr_rel_i      (wr_rel),
        .rel_valid_i   (rel_hit),
        .rel_idx_i     (rd_rel_idx_i),
        .rel_err_i     (rd_rel_err_i),
        .out_valid_o   (rob_out_valid_o[p]),
        .out_o         (rob_out_o[p]),
        .out_ready_i   (rob_out_ready_i[p]),
        .gran_o        (evt_rd_gran_o[p]),
        .timeout_o     (flt_rd_timeout_o[p]),
        .perr_o        (rob_perr[p]),
        .par_inv_arm_i (rob_inv_arm[p]),
        .par_inv_done_o(rob_inv_done[p])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Parity fault pulse (registered)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_perr_o <= 1'b0;
      perr_src_o <= '0;
    end else begin
      flt_perr_o <= wsram_perr || (|rob_perr);
      perr_src_o <= {|rob_perr, wsram_perr};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions: slot ownership and the read-after-write distance of the write data SRAM
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // written_q[s]: slot s was written into the RAM in an earlier cycle and not freed since.
  logic [NS-1:0] written_q;
  logic [NS-1:0] wd_mask;
  logic [NS-1:0] wd_mask_q;
  logic [NS-1:0] released;

  always_comb begin
    wd_mask  = '0;
    released = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (wd_valid_all[q] && wd_ready_all[q]) begin
        wd_mask[wd_all[q].slot] = 1'b1;
      end
      if (slot_free_valid[q]) begin
        released[slot_free_idx[q]] = 1'b1;
      end
    end
    if (wr_free_now) begin
      released[wslot_rel_idx_i] = 1'b1;
    end
    if (late_free) begin
      released[late_free_idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_mask_q <= '0;
      written_q <= '0;
    end else begin
      wd_mask_q <= wd_mask;
      written_q <= (written_q | wd_mask_q) & ~released;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_chk_port
    a_fill_fwd_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(fill_hit[p] && g_rob[p].fwd_hit))
    else $error("elb_dbuf: fill and forwarded data into port %0d's buffer together", p);

    a_wd_own_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      (wd_valid_i[p] && wd_ready_o[p]) |->
        (slot_busy[wd_i[p].slot] && (slot_owner[wd_i[p].slot] == owner_t'(p))))
    else $error("elb_dbuf: port %0d writes a slot it does not hold", p);
  end

  a_one_deferred_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_free_defer |-> !late_free_valid_q)
  else $error("elb_dbuf: second deferred free while one is pending");

  a_late_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_free |-> (fwd_i.slot == late_free_idx_q))
  else $error("elb_dbuf: deferred free does not match the forwarded slot");

  a_wrd_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrd_req_valid_i |-> (slot_busy[wrd_req_i.slot] && written_q[wrd_req_i.slot]))
  else $error("elb_dbuf: write path reads a slot before its data is written");

  a_fwd_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fwd_valid_i && fwd_ready_o) |-> (slot_busy[fwd_i.slot] && written_q[fwd_i.slot]))
  else $error("elb_dbuf: forwarding reads a slot before its data is written");

  a_fill_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_port |-> (32'(fill_i.port) < NP))
  else $error("elb_dbuf: fill for a port out of range");

  a_fill_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_port |-> (32'(fill_i.buf_idx) < CFG.rob_depth))
  else $error("elb_dbuf: fill for a return-buffer entry out of range");
`endif

endmodule : elb_dbuf
