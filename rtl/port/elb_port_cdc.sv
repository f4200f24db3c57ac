// elb_port_cdc: clock-domain crossing of one port: the five AXI channel async FIFOs, W beat
// packing and R beat unpacking in aclk, and the port's reset and flush control.
// Function: AW, AR (one request per entry, AxPROT included) and W (two beats per entry) cross
//   into core_clk, B and R (two beats per entry) into aclk, each through an elb_fifo_async of
//   axi_fifo_depth entries. awready/arready also need port_en and no accept_hold_i.
//   Idle and busy flops (aclk, from the outstanding-burst counts) cross as port_idle_o/busy_o.
// Reset and flush: the FIFOs are reset by rst_n only. aresetn resets the aclk-side logic and
//   stops the FIFOs' aclk sides (stop_a: nothing accepted, nothing shown, B and R discarded);
//   the stop request crosses into core_clk, where hold_q (a core_clk flop, set synchronously) is
//   flush_o and stops the core sides of AW, AR and W (their entries discarded). hold_q falls when
//   the core side is drained (drained_i), the aclk side is out of reset and every FIFO is empty;
//   stop_a falls when that is seen in aclk. No aclk-side reset reaches a core_clk flop.
// Parity: every FIFO entry carries FIFO_PAR_W parity bits (elb_fifo_async); a wrong entry at its
//   transfer raises perr_o (core_clk, one pulse): directly for AW, AR and W, through a pulse
//   synchronizer for B and R (errors within PERR_HOLD aclk cycles count once). AW, AR and W
//   errors go with the shown entry to the core side (*_perr_o), B and R ones answer SLVERR.
//   Injection (inv_arm_i, core_clk): the next core-side transfer of the chosen FIFO.
// Latency: AW/AR/W in core_clk one aclk edge and 2 to 3 core edges after the aclk handshake,
//   B and R on the AXI side 2 to 3 aclk edges after the core-side write. Handshakes:
//   valid/ready (fall-through).
module elb_port_cdc #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type ax_t = logic,
    parameter type wpair_t = logic,
    parameter type rpair_t = logic,
    parameter type b_t = logic,
    localparam int unsigned AW = CFG.axi_addr_w,
    localparam int unsigned DW = CFG.axi_data_w,
    localparam int unsigned IW = CFG.axi_id_w,
    localparam int unsigned SW = CFG.axi_data_w / 8,
    localparam int unsigned AC = $clog2(CFG.axi_fifo_depth) + 1
) (
    // AXI4 slave (aclk domain)
    input  logic            aclk,
    input  logic            aresetn,
    input  logic   [IW-1:0] s_axi_awid,
    input  logic   [AW-1:0] s_axi_awaddr,
    input  logic   [   7:0] s_axi_awlen,
    input  logic   [   2:0] s_axi_awsize,
    input  logic   [   1:0] s_axi_awburst,
    input  logic            s_axi_awlock,
    input  logic   [   2:0] s_axi_awprot,
    input  logic   [   3:0] s_axi_awqos,
    input  logic            s_axi_awvalid,
    output logic            s_axi_awready,
    input  logic   [DW-1:0] s_axi_wdata,
    input  logic   [SW-1:0] s_axi_wstrb,
    input  logic            s_axi_wlast,
    input  logic            s_axi_wvalid,
    output logic            s_axi_wready,
    output logic   [IW-1:0] s_axi_bid,
    output logic   [   1:0] s_axi_bresp,
    output logic            s_axi_bvalid,
    input  logic            s_axi_bready,
    input  logic   [IW-1:0] s_axi_arid,
    input  logic   [AW-1:0] s_axi_araddr,
    input  logic   [   7:0] s_axi_arlen,
    input  logic   [   2:0] s_axi_arsize,
    input  logic   [   1:0] s_axi_arburst,
    input  logic            s_axi_arlock,
    input  logic   [   2:0] s_axi_arprot,
    input  logic   [   3:0] s_axi_arqos,
    input  logic            s_axi_arvalid,
    output logic            s_axi_arready,
    output logic   [IW-1:0] s_axi_rid,
    output logic   [DW-1:0] s_axi_rdata,
    output logic   [   1:0] s_axi_rresp,
    output logic            s_axi_rlast,
    output logic            s_axi_rvalid,
    input  logic            s_axi_rready,
    // Core clock, reset, scan, port enable (core_clk domain)
    input  logic            clk,
    input  logic            rst_n,
    input  logic            test_mode_i,
    input  logic            port_en_i,
    // Quiesce: hold AW and AR acceptance; idle and activity of the AXI side
    input  logic            accept_hold_i,
    output logic            port_idle_o,
    output logic            port_busy_o,
    // Flush control
    output logic            flush_o,
    input  logic            drained_i,
    // Core-side channels
    output logic            aw_valid_o,
    output ax_t             aw_o,
    input  logic            aw_ready_i,
    output logic            ar_valid_o,
    output ax_t             ar_o,
    input  logic            ar_ready_i,
    output logic            w_valid_o,
    output wpair_t          w_o,
    input  logic            w_ready_i,
    input  logic            b_valid_i,
    input  b_t              b_i,
    output logic            b_ready_o,
    input  logic            r_valid_i,
    input  rpair_t          r_i,
    output logic            r_ready_o,
    // Parity error of the entry shown on AW, AR and W (with its valid), and of any entry at its
    // transfer (core_clk, one-cycle pulse)
    output logic            aw_perr_o,
    output logic            ar_perr_o,
    output logic            w_perr_o,
    output logic            perr_o,
    // Parity injection armed per FIFO (elb_pkg::elb_afifo_e), made at the core-side transfer
    input  logic   [   4:0] inv_arm_i,
    output logic            inv_done_o,
    // Statistics: AR entries that arrived in core_clk at the last edge
    output logic   [AC-1:0] ar_arrived_o
);

  localparam int unsigned DEPTH = CFG.axi_fifo_depth;
  // Outstanding-burst counters: bounded by the AW/AR FIFOs, the port's burst tables and the
  // B/R FIFOs, all far below 2^OUT_W - 1.
  localparam int unsigned OUT_W = 9;

  if (2 * DEPTH + CFG.port_txn_depth + CFG.rob_depth >= (1 << OUT_W) - 1) begin : g_chk_out
    $error("elb_port_cdc: outstanding-burst counters too narrow for the configuration");
  end
  localparam int unsigned FIFO_PAR_W = 2;  // parity bits per FIFO entry
  localparam int unsigned PERR_HOLD = 3;  // aclk cycles between two B/R errors sent to core_clk

  // Parity error of the entry each FIFO shows
  logic aw_perr;
  logic ar_perr;
  logic w_perr;
  logic b_perr;
  logic r_perr;

  // Empty as each side sees it: the core side's view goes into the release of the flush.
  logic aw_wr_empty;
  logic aw_rd_empty;
  logic ar_wr_empty;
  logic ar_rd_empty;
  logic w_wr_empty;
  logic w_rd_empty;
  logic b_wr_empty;
  logic b_rd_empty;
  logic r_wr_empty;
  logic r_rd_empty;
  logic unused_empty;
  assign unused_empty = ^{aw_wr_empty, ar_wr_empty, w_wr_empty, b_rd_empty, r_rd_empty};

  // Arrival counts of the other channels are not used.
  logic [AC-1:0] aw_arrived;
  logic [AC-1:0] w_arrived;
  logic [AC-1:0] b_arrived;
  logic [AC-1:0] r_arrived;
  logic unused_arrived;
  assign unused_arrived = ^{aw_arrived, w_arrived, b_arrived, r_arrived};

  // ------------------------------------------------------------------------------------------
  // Resets, stop and flush
  // ------------------------------------------------------------------------------------------
  // Core-clock flops are reset by rst_n only. In aclk: aclk_rst_n (aresetn or rst_n) resets the
  // aclk-side logic; aclk_core_rst_n (rst_n alone) resets the flops that outlive a port reset.
  // A port reset is a four-phase handshake: stop_req_q (aclk, set at once by the reset) is seen
  // in core_clk as stop_req_c and sets hold_q; hold_q seen in aclk (hold_a_ack) clears
  // stop_req_q; hold_q falls once the core side is drained and stop_req_c has fallen, and the
  // aclk side runs again when hold_a_ack falls. While stopped, the aclk sides of the FIFOs accept
  // and show nothing and discard B and R entries; the core sides of AW, AR and W discard theirs
  // while hold_q is set. So every entry written before the reset is gone before the port runs.
  logic aclk_rst_n;  // reset of the aclk-side logic (aresetn or rst_n)
  logic aclk_core_rst_n;  // rst_n in aclk: flops that outlive a port reset
  logic stop_req_q;  // aclk: port reset seen, not yet acknowledged by core_clk
  logic stop_req_c;  // stop_req_q in core_clk
  logic hold_a_ack;  // hold_q in aclk
  logic stop_a;  // aclk sides of the FIFOs stopped
  logic hold_q;  // core_clk: flush; core sides of AW, AR and W stopped
  logic fifos_empty;  // core_clk: every FIFO empty as the core side sees it
  logic hold_clr;

  elb_rst_sync u_aclk_rst_sync (
      .clk        (aclk),
      .arst_n_i   (aresetn && rst_n),
      .test_mode_i(test_mode_i),
      .rst_n_o    (aclk_rst_n)
  );

  elb_rst_sync u_aclk_core_rst_sync (
      .clk        (aclk),
      .arst_n_i   (rst_n),
      .test_mode_i(test_mode_i),
      .rst_n_o    (aclk_core_rst_n)
  );

  // Set by the aclk-side reset at once (an asynchronous set of a flop of this domain: one clean
  // transition); cleared at an aclk edge once core_clk has acknowledged with hold_q.
  always_ff @(posedge aclk or negedge aclk_rst_n) begin
    if (!aclk_rst_n) begin
      stop_req_q <= 1'b1;
    end else if (hold_a_ack) begin
      stop_req_q <= 1'b0;
    end
  end

  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b1)
  ) u_stop_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (stop_req_q),
      .q_o  (stop_req_c)
  );

  // Reset by rst_n alone: a port reset must not make the acknowledge look given.
  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b1)
  ) u_hold_ack_sync (
      .clk  (aclk),
      .rst_n(aclk_core_rst_n),
      .d_i  (hold_q),
      .q_o  (hold_a_ack)
  );

  assign stop_a   = stop_req_q || hold_a_ack;

  // Set synchronously while the stop request is seen; cleared when the core side has nothing
  // accepted before the reset, every FIFO is empty (AW, AR and W discarded here, B and R taken
  // by the stopped aclk side) and the aclk side is out of reset.
  assign hold_clr = !stop_req_c && drained_i && fifos_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b1;
    end else if (stop_req_c) begin
      hold_q <= 1'b1;
    end else if (hold_clr) begin
      hold_q <= 1'b0;
    end
  end

  assign flush_o = hold_q;
  assign fifos_empty = aw_rd_empty && ar_rd_empty && w_rd_empty && b_wr_empty && r_wr_empty;

  // Port enable: a quasi-static register bit, synchronized into aclk.
  logic port_en_a;

  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_port_en_sync (
      .clk  (aclk),
      .rst_n(aclk_rst_n),
      .d_i  (port_en_i),
      .q_o  (port_en_a)
  );

  // Quiesce hold: a level from the power-state manager, synchronized into aclk.
  logic hold_a;

  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_hold_sync (
      .clk  (aclk),
      .rst_n(aclk_rst_n),
      .d_i  (accept_hold_i),
      .q_o  (hold_a)
  );

  // ------------------------------------------------------------------------------------------
  // AW and AR: one request per entry
  // ------------------------------------------------------------------------------------------
  ax_t  aw_in;
  ax_t  ar_in;
  logic aw_fifo_ready;
  logic ar_fifo_ready;

  always_comb begin
    aw_in = '0;
    aw_in.id = s_axi_awid;
    aw_in.addr = s_axi_awaddr;
    aw_in.len = s_axi_awlen;
    aw_in.size = s_axi_awsize;
    aw_in.burst = s_axi_awburst;
    aw_in.lock = s_axi_awlock;
    aw_in.prot = s_axi_awprot;
    aw_in.qos = s_axi_awqos;
    ar_in = '0;
    ar_in.id = s_axi_arid;
    ar_in.addr = s_axi_araddr;
    ar_in.len = s_axi_arlen;
    ar_in.size = s_axi_arsize;
    ar_in.burst = s_axi_arburst;
    ar_in.lock = s_axi_arlock;
    ar_in.prot = s_axi_arprot;
    ar_in.qos = s_axi_arqos;
  end

  // The FIFO is written only with its own ready: port_en may fall while AWVALID waits.
  assign s_axi_awready = aw_fifo_ready && port_en_a && !hold_a;
  assign s_axi_arready = ar_fifo_ready && port_en_a && !hold_a;

  elb_fifo_async #(
      .T            (ax_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (FIFO_PAR_W),
      .WR_STOP_ASYNC(1'b1)
  ) u_aw_fifo (
      .rst_n       (rst_n),
      .test_mode_i (test_mode_i),
      .wr_clk      (aclk),
      .wr_stop_i   (stop_a),
      .wr_valid_i  (s_axi_awvalid && s_axi_awready),
      .wr_ready_o  (aw_fifo_ready),
      .wr_data_i   (aw_in),
      .wr_empty_o  (aw_wr_empty),
      .rd_clk      (clk),
      .rd_stop_i   (hold_q),
      .rd_valid_o  (aw_valid_o),
      .rd_ready_i  (aw_ready_i),
      .rd_data_o   (aw_o),
      .rd_empty_o  (aw_rd_empty),
      .rd_arrived_o(aw_arrived),
      .rd_perr_o   (aw_perr),
      .wr_par_inv_i(1'b0),
      .rd_par_inv_i(inv_arm_i[elb_pkg::ELB_AFIFO_AW])
  );

  elb_fifo_async #(
      .T            (ax_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (FIFO_PAR_W),
      .WR_STOP_ASYNC(1'b1)
  ) u_ar_fifo (
      .rst_n       (rst_n),
      .test_mode_i (test_mode_i),
      .wr_clk      (aclk),
      .wr_stop_i   (stop_a),
      .wr_valid_i  (s_axi_arvalid && s_axi_arready),
      .wr_ready_o  (ar_fifo_ready),
      .wr_data_i   (ar_in),
      .wr_empty_o  (ar_wr_empty),
      .rd_clk      (clk),
      .rd_stop_i   (hold_q),
      .rd_valid_o  (ar_valid_o),
      .rd_ready_i  (ar_ready_i),
      .rd_data_o   (ar_o),
      .rd_empty_o  (ar_rd_empty),
      .rd_arrived_o(ar_arrived_o),
      .rd_perr_o   (ar_perr),
      .wr_par_inv_i(1'b0),
      .rd_par_inv_i(inv_arm_i[elb_pkg::ELB_AFIFO_AR])
  );

  // ------------------------------------------------------------------------------------------
  // W: two beats per entry
  // ------------------------------------------------------------------------------------------
  logic   w_push_valid;
  logic   w_push_ready;
  wpair_t w_push;

  elb_port_w_pack #(
      .CFG    (CFG),
      .wpair_t(wpair_t)
  ) u_w_pack (
      .aclk        (aclk),
      .rst_n       (aclk_rst_n),
      .s_axi_wdata (s_axi_wdata),
      .s_axi_wstrb (s_axi_wstrb),
      .s_axi_wlast (s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .push_valid_o(w_push_valid),
      .push_o      (w_push),
      .push_ready_i(w_push_ready)
  );

  elb_fifo_async #(
      .T            (wpair_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (FIFO_PAR_W),
      .WR_STOP_ASYNC(1'b1)
  ) u_w_fifo (
      .rst_n       (rst_n),
      .test_mode_i (test_mode_i),
      .wr_clk      (aclk),
      .wr_stop_i   (stop_a),
      .wr_valid_i  (w_push_valid),
      .wr_ready_o  (w_push_ready),
      .wr_data_i   (w_push),
      .wr_empty_o  (w_wr_empty),
      .rd_clk      (clk),
      .rd_stop_i   (hold_q),
      .rd_valid_o  (w_valid_o),
      .rd_ready_i  (w_ready_i),
      .rd_data_o   (w_o),
      .rd_empty_o  (w_rd_empty),
      .rd_arrived_o(w_arrived),
      .rd_perr_o   (w_perr),
      .wr_par_inv_i(1'b0),
      .rd_par_inv_i(inv_arm_i[elb_pkg::ELB_AFIFO_W])
  );

  // ------------------------------------------------------------------------------------------
  // B: one response per entry
  // ------------------------------------------------------------------------------------------
  b_t b_head;

  elb_fifo_async #(
      .T            (b_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (FIFO_PAR_W),
      .WR_STOP_ASYNC(1'b0)
  ) u_b_fifo (
      .rst_n       (rst_n),
      .test_mode_i (test_mode_i),
      .wr_clk      (clk),
      .wr_stop_i   (1'b0),
      .wr_valid_i  (b_valid_i),
      .wr_ready_o  (b_ready_o),
      .wr_data_i   (b_i),
      .wr_empty_o  (b_wr_empty),
      .rd_clk      (aclk),
      .rd_stop_i   (stop_a),
      .rd_valid_o  (s_axi_bvalid),
      .rd_ready_i  (s_axi_bready),
      .rd_data_o   (b_head),
      .rd_empty_o  (b_rd_empty),
      .rd_arrived_o(b_arrived),
      .rd_perr_o   (b_perr),
      .wr_par_inv_i(inv_arm_i[elb_pkg::ELB_AFIFO_B]),
      .rd_par_inv_i(1'b0)
  );

  // A response whose entry has a parity error answers SLVERR (its ID is taken as read).
  assign s_axi_bid   = b_head.id;
  assign s_axi_bresp = b_perr ? elb_pkg::ELB_RESP_SLVERR : b_head.resp;

  // ------------------------------------------------------------------------------------------
  // R: one or two beats of one granule per entry
  // ------------------------------------------------------------------------------------------
  logic   r_pop_valid;
  logic   r_pop_ready;
  rpair_t r_head;
  rpair_t r_head_mark;

  elb_fifo_async #(
      .T            (rpair_t),
      .DEPTH        (DEPTH),
      .SYNC_STAGES  (2),
      .PARITY_W     (FIFO_PAR_W),
      .WR_STOP_ASYNC(1'b0)
  ) u_r_fifo (
      .rst_n       (rst_n),
      .test_mode_i (test_mode_i),
      .wr_clk      (clk),
      .wr_stop_i   (1'b0),
      .wr_valid_i  (r_valid_i),
      .wr_ready_o  (r_ready_o),
      .wr_data_i   (r_i),
      .wr_empty_o  (r_wr_empty),
      .rd_clk      (aclk),
      .rd_stop_i   (stop_a),
      .rd_valid_o  (r_pop_valid),
      .rd_ready_i  (r_pop_ready),
      .rd_data_o   (r_head),
      .rd_empty_o  (r_rd_empty),
      .rd_arrived_o(r_arrived),
      .rd_perr_o   (r_perr),
      .wr_par_inv_i(inv_arm_i[elb_pkg::ELB_AFIFO_R]),
      .rd_par_inv_i(1'b0)
  );

  // Both beats of an entry with a parity error answer SLVERR.
  always_comb begin
    r_head_mark = r_head;
    if (r_perr) r_head_mark.resp = elb_pkg::ELB_RESP_SLVERR;
  end

  elb_port_r_unpack #(
      .CFG    (CFG),
      .rpair_t(rpair_t)
  ) u_r_unpack (
      .aclk        (aclk),
      .rst_n       (aclk_rst_n),
      .pop_valid_i (r_pop_valid),
      .pop_i       (r_head_mark),
      .pop_ready_o (r_pop_ready),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  // ------------------------------------------------------------------------------------------
  // Outstanding bursts, idle and activity of the AXI side (aclk), into core_clk
  // ------------------------------------------------------------------------------------------
  logic [OUT_W-1:0] aw_out_q;
  logic [OUT_W-1:0] aw_out_d;
  logic [OUT_W-1:0] ar_out_q;
  logic [OUT_W-1:0] ar_out_d;
  logic idle_a_q;
  logic busy_a_q;
  logic aw_hs;
  logic ar_hs;
  logic b_hs;
  logic rlast_hs;

  assign aw_hs = s_axi_awvalid && s_axi_awready;
  assign ar_hs = s_axi_arvalid && s_axi_arready;
  assign b_hs = s_axi_bvalid && s_axi_bready;
  assign rlast_hs = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  assign aw_out_d = aw_out_q + OUT_W'(aw_hs) - OUT_W'(b_hs);
  assign ar_out_d = ar_out_q + OUT_W'(ar_hs) - OUT_W'(rlast_hs);

  // hold_a already holds AWREADY and ARREADY low in the cycle it is first 1, so the idle flop
  // counts every burst accepted before the hold took effect.
  always_ff @(posedge aclk or negedge aclk_rst_n) begin
    if (!aclk_rst_n) begin
      aw_out_q <= '0;
      ar_out_q <= '0;
      idle_a_q <= 1'b0;
      busy_a_q <= 1'b0;
    end else begin
      aw_out_q <= aw_out_d;
      ar_out_q <= ar_out_d;
      idle_a_q <= hold_a && (aw_out_d == '0) && (ar_out_d == '0);
      busy_a_q <= (aw_out_d != '0) || (ar_out_d != '0) || s_axi_awvalid || s_axi_arvalid
               || s_axi_wvalid;
    end
  end

  // W beats sent ahead of an AW that the hold keeps back stay in the W FIFO: they make no DRAM
  // access and wait there for their AW after the hold, so they do not keep the port from idle
  // (they do keep it busy).
  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_idle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (idle_a_q),
      .q_o  (port_idle_o)
  );

  elb_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_busy_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (busy_a_q),
      .q_o  (port_busy_o)
  );

  // ------------------------------------------------------------------------------------------
  // Parity errors of the FIFOs, counted at the transfer of the entry
  // ------------------------------------------------------------------------------------------
  logic perr_core_q;
  logic perr_a;
  logic perr_a_q;
  logic perr_a_sent;
  logic [$clog2(PERR_HOLD+1)-1:0] perr_hold_q;
  logic perr_from_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_core_q <= 1'b0;
    end else begin
      perr_core_q <= (aw_valid_o && aw_ready_i && aw_perr) || (ar_valid_o && ar_ready_i && ar_perr)
          || (w_valid_o && w_ready_i && w_perr);
    end
  end

  // aclk side: B and R errors, at most one pulse every PERR_HOLD aclk cycles (the spacing the
  // pulse synchronizer needs at aclk 500 MHz and core_clk 400 MHz). The toggle of the pulse
  // synchronizer and the spacing counter are reset with the destination (rst_n) only, so a port
  // reset gives no toggle change. The error is registered in perr_a_q, which the port reset
  // clears at once: that is the only input of the toggle the reset moves, and it only falls.
  assign perr_a = (s_axi_bvalid && s_axi_bready && b_perr)
      || (r_pop_valid && r_pop_ready && r_perr);
  assign perr_a_sent = perr_a_q && (perr_hold_q == '0);

  always_ff @(posedge aclk or negedge aclk_rst_n) begin
    if (!aclk_rst_n) begin
      perr_a_q <= 1'b0;
    end else begin
      perr_a_q <= perr_a;
    end
  end

  always_ff @(posedge aclk or negedge aclk_core_rst_n) begin
    if (!aclk_core_rst_n) begin
      perr_hold_q <= '0;
    end else if (perr_a_sent) begin
      perr_hold_q <= ($clog2(PERR_HOLD + 1))'(PERR_HOLD);
    end else if (perr_hold_q != '0) begin
      perr_hold_q <= perr_hold_q - 1'b1;
    end
  end

  elb_sync_pulse #(
      .STAGES(2)
  ) u_perr_sync (
      .src_clk    (aclk),
      .src_rst_n  (aclk_core_rst_n),
      .src_pulse_i(perr_a_sent),
      .dst_clk    (clk),
      .dst_rst_n  (rst_n),
      .dst_pulse_o(perr_from_a)
  );

  assign perr_o = perr_core_q || perr_from_a;
  assign aw_perr_o = aw_perr;
  assign ar_perr_o = ar_perr;
  assign w_perr_o = w_perr;

  // Injection made: the armed FIFO's next transfer on the core side (one FIFO is armed at most).
  assign inv_done_o = (inv_arm_i[elb_pkg::ELB_AFIFO_AW] && aw_valid_o && aw_ready_i) ||
      (inv_arm_i[elb_pkg::ELB_AFIFO_W] && w_valid_o && w_ready_i) ||
      (inv_arm_i[elb_pkg::ELB_AFIFO_AR] && ar_valid_o && ar_ready_i) ||
      (inv_arm_i[elb_pkg::ELB_AFIFO_B] && b_valid_i && b_ready_o) ||
      (inv_arm_i[elb_pkg::ELB_AFIFO_R] && r_valid_i && r_ready_o);

`ifndef SYNTHESIS
  // The outstanding-burst counters never wrap.
  a_aw_out_range :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    !(aw_hs && !b_hs && (aw_out_q == '1)) && !(b_hs && !aw_hs && (aw_out_q == '0)))
  else $error("elb_port_cdc: outstanding AW counter out of range");
  a_ar_out_range :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    !(ar_hs && !rlast_hs && (ar_out_q == '1)) && !(rlast_hs && !ar_hs && (ar_out_q == '0)))
  else $error("elb_port_cdc: outstanding AR counter out of range");
  // No request is accepted while the hold is in effect.
  a_hold_aw :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
      hold_a |-> !s_axi_awready && !s_axi_arready)
  else $error("elb_port_cdc: AWREADY or ARREADY during the quiesce hold");

  // AXI slave rules on B: valid held and payload stable until ready.
  a_bvalid_hold :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_bvalid && !s_axi_bready) |=> s_axi_bvalid)
  else $error("elb_port_cdc: BVALID dropped before BREADY");
  a_bpayload_stable :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_bvalid && !s_axi_bready) |=> $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("elb_port_cdc: B payload changed before BREADY");
  // AXI master rules on AW and AR: valid held and payload stable until ready.
  a_awvalid_hold :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_awvalid && !s_axi_awready) |=> s_axi_awvalid)
  else $error("elb_port_cdc: AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_awvalid && !s_axi_awready) |=> $stable(
      aw_in
  ))
  else $error("elb_port_cdc: AW payload changed before AWREADY");
  a_arvalid_hold :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_arvalid && !s_axi_arready) |=> s_axi_arvalid)
  else $error("elb_port_cdc: ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    (s_axi_arvalid && !s_axi_arready) |=> $stable(
      ar_in
  ))
  else $error("elb_port_cdc: AR payload changed before ARREADY");
  // No request is accepted while the port is disabled.
  a_aw_port_en :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n) s_axi_awready |-> port_en_a)
  else $error("elb_port_cdc: AWREADY while the port is disabled");
  a_ar_port_en :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n) s_axi_arready |-> port_en_a)
  else $error("elb_port_cdc: ARREADY while the port is disabled");
  // Port reset handshake: the flush ends only with the core side drained, every FIFO empty and
  // the stop request gone; the request falls only once acknowledged.
  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(hold_q) |-> $past(hold_clr))
  else $error("elb_port_cdc: flush ended with the port not drained or still in reset");
  logic stop_req_d;
  logic hold_a_ack_d;

  always_ff @(posedge aclk) begin
    stop_req_d   <= stop_req_q;
    hold_a_ack_d <= hold_a_ack;
  end

  a_stop_req_ack :
  assert property (@(posedge aclk) disable iff (!aclk_rst_n)
    !(stop_req_d && !stop_req_q) || hold_a_ack_d)
  else $error("elb_port_cdc: port stop request withdrawn before core_clk acknowledged it");
  // While flushing, the core sides of AW, AR and W show nothing.
  a_flush_core_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q |-> !aw_valid_o && !ar_valid_o && !w_valid_o)
  else $error("elb_port_cdc: AW, AR or W entry shown to the core side during a flush");
  // While stopped, the AXI side accepts nothing and answers nothing.
  a_aclk_stop :
  assert property (@(posedge aclk) disable iff (!aclk_core_rst_n)
    stop_a |-> !aw_fifo_ready && !ar_fifo_ready && !w_push_ready && !s_axi_bvalid && !r_pop_valid)
  else $error("elb_port_cdc: AXI side of the port active while stopped");

  // The core side of the port moves only on core_clk edges, whatever aresetn does (checked at
  // any change of the core-side handshake and event outputs, outside a core reset and scan).
  realtime core_edge_t;

  always @(posedge clk) begin
    core_edge_t <= $realtime;
  end

  always @(aw_valid_o or ar_valid_o or w_valid_o or b_ready_o or r_ready_o or flush_o
      or perr_o or aw_perr_o or ar_perr_o or w_perr_o or ar_arrived_o or port_idle_o
      or port_busy_o) begin
    if (rst_n && !test_mode_i && ($realtime != core_edge_t)) begin
      $error("elb_port_cdc: core-side output changed between core_clk edges");
    end
  end
`endif

endmodule : elb_port_cdc
