// elb_port_arb: port arbiter of Elbe-DDRC, between the port front ends and the two pools.
// Function: two independent arbiters (elb_port_arb_dir), one for reads and one for writes, so a
//   write can never hold off a read. Each grants up to one granule per core cycle: priority by
//   level (ports holding a token of their minimum-bandwidth regulator, elb_arb_min_bw, one per
//   port and direction; then QoS class HIGH, NORMAL, LOW from csr.port.qos_class, raised by one
//   with boost_i), round-robin within a level (weighted by csr.port.arb_weight in the class
//   levels). A read of mapped class NORMAL or LOW from a port without a token is granted only
//   while rd_free_i > csr.port.rd_hp_reserve (at most rd_pool - 1 in effect). The request
//   leaves with cls set (ELB_CLS_REG when regulated). wr_lock_i keeps the write side on one
//   port for an exclusive burst.
//   Counts the granules granted under regulation per port and direction (saturating).
// Latency: combinational; the pools register the request at the transfer (the "arbitration and
//   pool insert" cycle of the latency budget).
// Handshakes: *_req_valid_i / *_req_ready_o per port are valid/ready (ports hold their offer);
//   ins_*_valid_o is re-arbitrated every cycle and may change while ins_*_ready_i is low; a
//   transfer happens when both are high. ins_*_ready_i must not depend on ins_*_valid_o.
module elb_port_arb #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned FREE_W = elb_pkg::entry_w(CFG) + 1,
    localparam int unsigned CW = CFG.cnt_w
) (
    // Clock and reset
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Registers (csr.port, csr.qos) and counter clear
    input  elb_pkg::elb_csr_t                      csr_i,
    input  logic                                   cnt_clr_i,
    // Read granule requests of the ports
    input  logic              [    NP-1:0]         rd_req_valid_i,
    input  req_t              [    NP-1:0]         rd_req_i,
    output logic              [    NP-1:0]         rd_req_ready_o,
    // Write granule requests of the ports
    input  logic              [    NP-1:0]         wr_req_valid_i,
    input  req_t              [    NP-1:0]         wr_req_i,
    output logic              [    NP-1:0]         wr_req_ready_o,
    // Exclusive write burst in progress on port p: grant writes to that port only
    input  logic              [    NP-1:0]         wr_lock_i,
    // Interference-monitor boost per port (raises the class by one)
    input  logic              [    NP-1:0]         boost_i,
    // Free read-pool entries (registered in the transaction scheduler)
    input  logic              [FREE_W-1:0]         rd_free_i,
    // Read pool insertion
    output logic                                   ins_rd_valid_o,
    output req_t                                   ins_rd_o,
    input  logic                                   ins_rd_ready_i,
    // Write pool insertion
    output logic                                   ins_wr_valid_o,
    output req_t                                   ins_wr_o,
    input  logic                                   ins_wr_ready_i,
    // Granules granted under regulation, per port (saturating counters)
    output logic              [    NP-1:0][CW-1:0] rd_reg_cnt_o,
    output logic              [    NP-1:0][CW-1:0] wr_reg_cnt_o
);

  // Width of elb_req_t of ELB_TYPEDEFS for this configuration.
  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned GCOL_W = elb_pkg::gcol_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned CLS_W = $bits(elb_pkg::elb_qos_cls_e);
  localparam int unsigned DRAM_ADDR_W = RANK_W + BG_W + BA_W + CFG.row_w + GCOL_W;
  localparam int unsigned REQ_W = PORT_W + CFG.axi_id_w + elb_pkg::ELB_QOS_W + CLS_W
      + DRAM_ADDR_W + BUF_W + 2;  // full, excl
  localparam int unsigned RES_W = $bits(csr_i.port.rd_hp_reserve);
  localparam int unsigned CMP_W = ((FREE_W > RES_W) ? FREE_W : RES_W) + 1;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_port_arb: configuration outside the supported bounds");
  end
  if ((CFG.rd_pool - 1) >= (1 << RES_W)) begin : g_chk_reserve
    $error("elb_port_arb: rd_hp_reserve is too narrow for the read pool");
  end
  if ($bits(req_t) != REQ_W) begin : g_chk_req_t
    $error("elb_port_arb: req_t does not match the configuration");
  end
  if (NP > elb_pkg::ELB_MAX_PORTS) begin : g_chk_np
    $error("elb_port_arb: more ports than the register layout holds");
  end
  if (CW < 1 || CW > 32) begin : g_chk_cw
    $error("elb_port_arb: cnt_w must be 1 to 32");
  end

  // ------------------------------------------------------------------------------------------
  // Minimum-bandwidth regulators, one per port and direction (0 reads, 1 writes), and the
  // counters of regulated transfers. A transfer of a port holding a token is regulated.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DIR_RD = 0;
  localparam int unsigned DIR_WR = 1;

  logic [1:0][NP-1:0] tok;
  logic [1:0][NP-1:0] take;
  logic [1:0][NP-1:0][CW-1:0] reg_cnt_q;

  assign take[DIR_RD] = rd_req_ready_o & tok[DIR_RD];
  assign take[DIR_WR] = wr_req_ready_o & tok[DIR_WR];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    for (genvar p = 0; p < NP; p++) begin : g_reg
      elb_arb_min_bw u_min_bw (
          .clk     (clk),
          .rst_n   (rst_n),
          .en_i    (csr_i.qos.regulator[d][p].en),
          .rate_i  (csr_i.qos.regulator[d][p].rate),
          .burst_i (csr_i.qos.regulator[d][p].burst),
          .window_i(csr_i.qos.reg_window),
          .tok_o   (tok[d][p]),
          .take_i  (take[d][p])
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_cnt_q[d][p] <= '0;
        end else if (cnt_clr_i) begin
          reg_cnt_q[d][p] <= '0;
        end else if (take[d][p] && (reg_cnt_q[d][p] != '1)) begin
          reg_cnt_q[d][p] <= reg_cnt_q[d][p] + CW'(1);
        end
      end
    end
  end

  assign rd_reg_cnt_o = reg_cnt_q[DIR_RD];
  assign wr_reg_cnt_o = reg_cnt_q[DIR_WR];

  // ------------------------------------------------------------------------------------------
  // Read reserve: a normal or low read needs more free entries than are reserved. A reserve at
  // or above the read pool size would keep such reads out for good; the reserve in effect is at
  // most rd_pool - 1, so they still enter an empty pool.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RES_MAX = CFG.rd_pool - 1;

  logic [RES_W-1:0] rd_reserve;
  logic rd_reserve_ok;

  assign rd_reserve = (32'(csr_i.port.rd_hp_reserve) > RES_MAX) ? RES_W'(RES_MAX)
      : csr_i.port.rd_hp_reserve;
  assign rd_reserve_ok = (CMP_W'(rd_free_i) > CMP_W'(rd_reserve));

  // ------------------------------------------------------------------------------------------
  // Read and write arbiters
  // ------------------------------------------------------------------------------------------
  elb_port_arb_dir #(
      .NP   (NP),
      .req_t(req_t)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .qos_class_i (csr_i.port.qos_class),
      .weight_i    (csr_i.port.arb_weight[NP-1:0]),
      .reserve_ok_i(rd_reserve_ok),
      .boost_i     (boost_i),
      .tok_i       (tok[DIR_RD]),
      .lock_i      ('0),
      .port_valid_i(rd_req_valid_i),
      .port_req_i  (rd_req_i),
      .port_ready_o(rd_req_ready_o),
      .pool_valid_o(ins_rd_valid_o),
      .pool_req_o  (ins_rd_o),
      .pool_ready_i(ins_rd_ready_i)
  );

  // Writes have no reserve (the write pool's ready is their only limit).
  elb_port_arb_dir #(
      .NP   (NP),
      .req_t(req_t)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .qos_class_i (csr_i.port.qos_class),
      .weight_i    (csr_i.port.arb_weight[NP-1:0]),
      .reserve_ok_i(1'b1),
      .boost_i     (boost_i),
      .tok_i       (tok[DIR_WR]),
      .lock_i      (wr_lock_i),
      .port_valid_i(wr_req_valid_i),
      .port_req_i  (wr_req_i),
      .port_ready_o(wr_req_ready_o),
      .pool_valid_o(ins_wr_valid_o),
      .pool_req_o  (ins_wr_o),
      .pool_ready_i(ins_wr_ready_i)
  );

  // Register fields not used here (ports above NP, fields of other units).
  logic unused_csr;
  assign unused_csr = ^{csr_i.tm, csr_i.dfi, csr_i.map, csr_i.sched, csr_i.init, csr_i.maint,
                        csr_i.pwr,
                        csr_i.qos.intf_en, csr_i.qos.intf_irq_en, csr_i.qos.intf_window,
                        csr_i.qos.intf_thr, csr_i.qos.regulator, csr_i.safety, csr_i.cnt,
                        csr_i.train, csr_i.rmw, csr_i.scrub, csr_i.fault_inject, csr_i.port.port_en,
                        csr_i.port.wr_quota,
                        csr_i.port.arb_weight, csr_i.port.rd_timeout, csr_i.port.wr_timeout,
                        csr_i.port.excl_en};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_req_ready_o))
  else $error("elb_port_arb: more than one read transferred in a cycle");
  a_wr_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_req_ready_o))
  else $error("elb_port_arb: more than one write transferred in a cycle");
  a_rd_xfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|rd_req_ready_o) |-> (ins_rd_valid_o && ins_rd_ready_i))
  else $error("elb_port_arb: read ready without a pool transfer");
  a_wr_xfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|wr_req_ready_o) |-> (ins_wr_valid_o && ins_wr_ready_i))
  else $error("elb_port_arb: write ready without a pool transfer");
  a_rd_xfer_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ins_rd_valid_o && ins_rd_ready_i) |-> (|rd_req_ready_o))
  else $error("elb_port_arb: read pool transfer without a port");
  a_wr_xfer_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ins_wr_valid_o && ins_wr_ready_i) |-> (|wr_req_ready_o))
  else $error("elb_port_arb: write pool transfer without a port");
  a_rd_valid_from_port :
  assert property (@(posedge clk) disable iff (!rst_n) ins_rd_valid_o |-> (|rd_req_valid_i))
  else $error("elb_port_arb: read offered with no port requesting");
  a_wr_valid_from_port :
  assert property (@(posedge clk) disable iff (!rst_n) ins_wr_valid_o |-> (|wr_req_valid_i))
  else $error("elb_port_arb: write offered with no port requesting");
`endif

endmodule : elb_port_arb
