// elb_tb_top: top-level testbench of Elbe-DDRC. One binary per configuration (CFG_NAME, set
// with -GCFG_NAME) runs every test; +TEST=<name> selects it, +SEED=<n> seeds it, and
// +WATCHDOG=<core cycles> bounds it (a hang fails the test).
// Clocks: core_clk 400 MHz, aclk[p] 500 MHz with a small phase offset per port, pclk 100 MHz;
// each domain has its own reset, asserted at time 0 and released on its own clock.
// Parts: elb_ddrc (DUT), elb_tb_mem (DFI PHY model and DDR4 devices), one AXI4 master per port
// with AXI assertions bound into it, the APB4 master, the DFI command monitor for coverage, and
// the class environment (elb_dv_pkg) that runs the test. The test ends with one summary line
// "<test>: <n> passed, <m> failed" (checked R beats and B responses) and $fatal on any failure.
module elb_tb_top #(
    parameter string CFG_NAME = "vision_main"
);
  import elb_dv_pkg::*;

  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::elb_cfg_by_name(CFG_NAME);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned NPH = CFG.dfi_ratio;
  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned IW = CFG.axi_id_w;
  localparam int unsigned SW = DW / 8;
  localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG);
  localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG);
  localparam int unsigned BGW = elb_pkg::bg_w(CFG);
  localparam int unsigned BAW = elb_pkg::ba_w(CFG);
  localparam int unsigned NL = elb_pkg::num_lanes(CFG);
  localparam int unsigned TAPW = elb_pkg::ELB_TAP_W;
  localparam int unsigned DFI_AW = elb_pkg::ELB_DFI_ADDR_W;

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  elb_tb_clk_if cif ();

  initial begin
    cif.core_clk = 1'b0;
    forever #1250ps cif.core_clk = ~cif.core_clk;
  end

  initial begin
    cif.pclk = 1'b0;
    #3300ps;
    forever #5000ps cif.pclk = ~cif.pclk;
  end

  for (genvar p = 0; p < 8; p++) begin : g_aclk
    logic clk;
    initial begin
      clk = 1'b0;
      #((170 * p + 40) * 1ps);
      forever #1000ps clk = ~clk;
    end
    assign cif.aclk[p] = clk;
  end

  // Resets start high and fall at 1 ps, before the first clock edge: the falling edge resets
  // every asynchronously reset flop, whatever its random initial value.
  // Assertions are off while the power-on reset propagates: from a random initial state a
  // flop whose asynchronous reset input has no falling edge (a reset derived from other
  // random flops) is reset only at its first clock edge. They are on again before the release.
  initial begin
    $assertoff;
    cif.core_cycle = 0;
    cif.core_rst_n = 1'b1;
    cif.presetn = 1'b1;
    cif.aresetn = '1;
    #1ps;
    cif.core_rst_n = 1'b0;
    cif.presetn = 1'b0;
    cif.aresetn = '0;
  end

  always @(posedge cif.core_clk) cif.core_cycle <= cif.core_cycle + 1;

  // ------------------------------------------------------------------------------------------
  // DUT connections
  // ------------------------------------------------------------------------------------------
  logic [NP-1:0][IW-1:0] s_axi_awid;
  logic [NP-1:0][AW-1:0] s_axi_awaddr;
  logic [NP-1:0][7:0] s_axi_awlen;
  logic [NP-1:0][2:0] s_axi_awsize;
  logic [NP-1:0][1:0] s_axi_awburst;
  logic [NP-1:0] s_axi_awlock;
  logic [NP-1:0][3:0] s_axi_awcache;
  logic [NP-1:0][2:0] s_axi_awprot;
  logic [NP-1:0][3:0] s_axi_awqos;
  logic [NP-1:0] s_axi_awvalid;
  logic [NP-1:0] s_axi_awready;
  logic [NP-1:0][DW-1:0] s_axi_wdata;
  logic [NP-1:0][SW-1:0] s_axi_wstrb;
  logic [NP-1:0] s_axi_wlast;
  logic [NP-1:0] s_axi_wvalid;
  logic [NP-1:0] s_axi_wready;
  logic [NP-1:0][IW-1:0] s_axi_bid;
  logic [NP-1:0][1:0] s_axi_bresp;
  logic [NP-1:0] s_axi_bvalid;
  logic [NP-1:0] s_axi_bready;
  logic [NP-1:0][IW-1:0] s_axi_arid;
  logic [NP-1:0][AW-1:0] s_axi_araddr;
  logic [NP-1:0][7:0] s_axi_arlen;
  logic [NP-1:0][2:0] s_axi_arsize;
  logic [NP-1:0][1:0] s_axi_arburst;
  logic [NP-1:0] s_axi_arlock;
  logic [NP-1:0][3:0] s_axi_arcache;
  logic [NP-1:0][2:0] s_axi_arprot;
  logic [NP-1:0][3:0] s_axi_arqos;
  logic [NP-1:0] s_axi_arvalid;
  logic [NP-1:0] s_axi_arready;
  logic [NP-1:0][IW-1:0] s_axi_rid;
  logic [NP-1:0][DW-1:0] s_axi_rdata;
  logic [NP-1:0][1:0] s_axi_rresp;
  logic [NP-1:0] s_axi_rlast;
  logic [NP-1:0] s_axi_rvalid;
  logic [NP-1:0] s_axi_rready;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [NPH-1:0][DFI_AW-1:0] dfi_address;
  logic [NPH-1:0][BAW-1:0] dfi_bank;
  logic [NPH-1:0][BGW-1:0] dfi_bg;
  logic [NPH-1:0] dfi_act_n;
  logic [NPH-1:0] dfi_ras_n;
  logic [NPH-1:0] dfi_cas_n;
  logic [NPH-1:0] dfi_we_n;
  logic [NPH-1:0][NR-1:0] dfi_cs_n;
  logic [NPH-1:0][NR-1:0] dfi_cke;
  logic [NPH-1:0][NR-1:0] dfi_odt;
  logic [NPH-1:0] dfi_reset_n;
  logic [NPH-1:0] dfi_parity_in;
  logic [NPH-1:0] dfi_alert_n;
  logic [NPH-1:0][DFI_DW-1:0] dfi_wrdata;
  logic [NPH-1:0] dfi_wrdata_en;
  logic [NPH-1:0][DFI_MW-1:0] dfi_wrdata_mask;
  logic [NPH-1:0] dfi_rddata_en;
  logic [NPH-1:0][DFI_DW-1:0] dfi_rddata;
  logic [NPH-1:0] dfi_rddata_valid;
  logic dfi_ctrlupd_req;
  logic dfi_ctrlupd_ack;
  logic dfi_phyupd_req;
  logic [1:0] dfi_phyupd_type;
  logic dfi_phyupd_ack;
  logic dfi_lp_ctrl_req;
  logic dfi_lp_data_req;
  logic [3:0] dfi_lp_wakeup;
  logic dfi_lp_ack;
  logic dfi_init_start;
  logic dfi_init_complete;
  logic [NR-1:0] dfi_dram_clk_disable;
  logic [NL-1:0] dfi_wrlvl_en;
  logic [NL-1:0] dfi_wrlvl_strobe;
  logic [NL-1:0] dfi_wrlvl_resp;
  logic [NL-1:0] dfi_rdlvl_gate_en;
  logic [NL-1:0] dfi_rdlvl_en;
  // Delay taps per rank and lane; the PHY model holds one delay set per rank and applies the
  // set of each command's rank (its chip select).
  logic [NR-1:0][NL-1:0][TAPW-1:0] phy_wrlvl_delay;
  logic [NR-1:0][NL-1:0][TAPW-1:0] phy_rdgate_delay;
  logic [NR-1:0][NL-1:0][TAPW-1:0] phy_rdeye_delay;

  logic qreq_n_tb = 1'b1;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic fault_ce;
  logic fault_ue;
  logic irq;

  assign cif.irq = irq;
  assign cif.fault_ce = fault_ce;
  assign cif.fault_ue = fault_ue;

  elb_ddrc #(
      .CFG_NAME(CFG_NAME)
  ) u_dut (
      .core_clk            (cif.core_clk),
      .core_rst_n          (cif.core_rst_n),
      .test_mode           (1'b0),
      .aclk                (cif.aclk[NP-1:0]),
      .aresetn             (cif.aresetn[NP-1:0]),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awlock        (s_axi_awlock),
      .s_axi_awcache       (s_axi_awcache),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_awqos         (s_axi_awqos),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arlock        (s_axi_arlock),
      .s_axi_arcache       (s_axi_arcache),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_arqos         (s_axi_arqos),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .pclk                (cif.pclk),
      .presetn             (cif.presetn),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .dfi_address         (dfi_address),
      .dfi_bank            (dfi_bank),
      .dfi_bg              (dfi_bg),
      .dfi_act_n           (dfi_act_n),
      .dfi_ras_n           (dfi_ras_n),
      .dfi_cas_n           (dfi_cas_n),
      .dfi_we_n            (dfi_we_n),
      .dfi_cs_n            (dfi_cs_n),
      .dfi_cke             (dfi_cke),
      .dfi_odt             (dfi_odt),
      .dfi_reset_n         (dfi_reset_n),
      .dfi_parity_in       (dfi_parity_in),
      .dfi_alert_n         (dfi_alert_n),
      .dfi_wrdata          (dfi_wrdata),
      .dfi_wrdata_en       (dfi_wrdata_en),
      .dfi_wrdata_mask     (dfi_wrdata_mask),
      .dfi_rddata_en       (dfi_rddata_en),
      .dfi_rddata          (dfi_rddata),
      .dfi_rddata_valid    (dfi_rddata_valid),
      .dfi_ctrlupd_req     (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
      .dfi_phyupd_req      (dfi_phyupd_req),
      .dfi_phyupd_type     (dfi_phyupd_type),
      .dfi_phyupd_ack      (dfi_phyupd_ack),
      .dfi_lp_ctrl_req     (dfi_lp_ctrl_req),
      .dfi_lp_data_req     (dfi_lp_data_req),
      .dfi_lp_wakeup       (dfi_lp_wakeup),
      .dfi_lp_ack          (dfi_lp_ack),
      .dfi_init_start      (dfi_init_start),
      .dfi_init_complete   (dfi_init_complete),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .dfi_wrlvl_en        (dfi_wrlvl_en),
      .dfi_wrlvl_strobe    (dfi_wrlvl_strobe),
      .dfi_wrlvl_resp      (dfi_wrlvl_resp),
      .dfi_rdlvl_gate_en   (dfi_rdlvl_gate_en),
      .dfi_rdlvl_en        (dfi_rdlvl_en),
      .phy_wrlvl_delay     (phy_wrlvl_delay),
      .phy_rdgate_delay    (phy_rdgate_delay),
      .phy_rdeye_delay     (phy_rdeye_delay),
      .qreq_n              (qreq_n_tb),
      .qaccept_n           (qaccept_n),
      .qdeny               (qdeny),
      .qactive             (qactive),
      .fault_ce            (fault_ce),
      .fault_ue            (fault_ue),
      .irq                 (irq)
  );

  // ------------------------------------------------------------------------------------------
  // DFI PHY model and DDR4 devices
  // ------------------------------------------------------------------------------------------
  elb_tb_mem #(
      .CFG_NAME(CFG_NAME)
  ) u_mem (
      .clk                 (cif.core_clk),
      .rst_n               (cif.core_rst_n),
      .dfi_address         (dfi_address),
      .dfi_bank            (dfi_bank),
      .dfi_bg              (dfi_bg),
      .dfi_act_n           (dfi_act_n),
      .dfi_ras_n           (dfi_ras_n),
      .dfi_cas_n           (dfi_cas_n),
      .dfi_we_n            (dfi_we_n),
      .dfi_cs_n            (dfi_cs_n),
      .dfi_cke             (dfi_cke),
      .dfi_odt             (dfi_odt),
      .dfi_reset_n         (dfi_reset_n),
      .dfi_parity_in       (dfi_parity_in),
      .dfi_alert_n         (dfi_alert_n),
      .dfi_wrdata          (dfi_wrdata),
      .dfi_wrdata_en       (dfi_wrdata_en),
      .dfi_wrdata_mask     (dfi_wrdata_mask),
      .dfi_rddata_en       (dfi_rddata_en),
      .dfi_rddata          (dfi_rddata),
      .dfi_rddata_valid    (dfi_rddata_valid),
      .dfi_ctrlupd_req     (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
      .dfi_phyupd_req      (dfi_phyupd_req),
      .dfi_phyupd_type     (dfi_phyupd_type),
      .dfi_phyupd_ack      (dfi_phyupd_ack),
      .dfi_lp_ctrl_req     (dfi_lp_ctrl_req),
      .dfi_lp_data_req     (dfi_lp_data_req),
      .dfi_lp_wakeup       (dfi_lp_wakeup),
      .dfi_lp_ack          (dfi_lp_ack),
      .dfi_init_start      (dfi_init_start),
      .dfi_init_complete   (dfi_init_complete),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .dfi_wrlvl_en        (dfi_wrlvl_en),
      .dfi_wrlvl_strobe    (dfi_wrlvl_strobe),
      .dfi_wrlvl_resp      (dfi_wrlvl_resp),
      .dfi_rdlvl_gate_en   (dfi_rdlvl_gate_en),
      .dfi_rdlvl_en        (dfi_rdlvl_en),
      .phy_wrlvl_delay     (phy_wrlvl_delay),
      .phy_rdgate_delay    (phy_rdgate_delay),
      .phy_rdeye_delay     (phy_rdeye_delay)
  );

  // ------------------------------------------------------------------------------------------
  // AXI masters (with the AXI assertions bound into each), APB master, DFI monitor
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port
    elb_tb_axi_master #(
        .PORT(p),
        .AW  (AW),
        .DW  (DW),
        .IW  (IW)
    ) u_axi (
        .aclk   (cif.aclk[p]),
        .aresetn(cif.aresetn[p]),
        .awid   (s_axi_awid[p]),
        .awaddr (s_axi_awaddr[p]),
        .awlen  (s_axi_awlen[p]),
        .awsize (s_axi_awsize[p]),
        .awburst(s_axi_awburst[p]),
        .awlock (s_axi_awlock[p]),
        .awcache(s_axi_awcache[p]),
        .awprot (s_axi_awprot[p]),
        .awqos  (s_axi_awqos[p]),
        .awvalid(s_axi_awvalid[p]),
        .awready(s_axi_awready[p]),
        .wdata  (s_axi_wdata[p]),
        .wstrb  (s_axi_wstrb[p]),
        .wlast  (s_axi_wlast[p]),
        .wvalid (s_axi_wvalid[p]),
        .wready (s_axi_wready[p]),
        .bid    (s_axi_bid[p]),
        .bresp  (s_axi_bresp[p]),
        .bvalid (s_axi_bvalid[p]),
        .bready (s_axi_bready[p]),
        .arid   (s_axi_arid[p]),
        .araddr (s_axi_araddr[p]),
        .arlen  (s_axi_arlen[p]),
        .arsize (s_axi_arsize[p]),
        .arburst(s_axi_arburst[p]),
        .arlock (s_axi_arlock[p]),
        .arcache(s_axi_arcache[p]),
        .arprot (s_axi_arprot[p]),
        .arqos  (s_axi_arqos[p]),
        .arvalid(s_axi_arvalid[p]),
        .arready(s_axi_arready[p]),
        .rid    (s_axi_rid[p]),
        .rdata  (s_axi_rdata[p]),
        .rresp  (s_axi_rresp[p]),
        .rlast  (s_axi_rlast[p]),
        .rvalid (s_axi_rvalid[p]),
        .rready (s_axi_rready[p])
    );
  end

  bind elb_tb_axi_master elb_axi_sva #(
      .AW(AW),
      .DW(DW),
      .IW(IW)
  ) u_axi_sva (.*);

  elb_tb_apb_master u_apb (
      .pclk   (cif.pclk),
      .presetn(cif.presetn),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  elb_tb_dfi_mon #(
      .NPH(NPH),
      .NR (NR),
      .BGW(BGW),
      .BAW(BAW)
  ) u_dfi_mon (
      .clk        (cif.core_clk),
      .rst_n      (cif.core_rst_n),
      .dfi_address(dfi_address),
      .dfi_bank   (dfi_bank),
      .dfi_bg     (dfi_bg),
      .dfi_act_n  (dfi_act_n),
      .dfi_ras_n  (dfi_ras_n),
      .dfi_cas_n  (dfi_cas_n),
      .dfi_we_n   (dfi_we_n),
      .dfi_cs_n   (dfi_cs_n),
      .dfi_cke    (dfi_cke)
  );

  // ------------------------------------------------------------------------------------------
  // Fault coverage (safety monitor): each class whose status bit has just been set, with the
  // fault outputs of the cycle they show it (one cycle after the status) and irq of the cycle
  // after that (the interrupt follows the class outputs by one cycle)
  // ------------------------------------------------------------------------------------------
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  logic [elb_pkg::ELB_NUM_FAULTS-1:0] flt_sts_q;
  logic [elb_pkg::ELB_NUM_FAULTS-1:0] flt_new_q;
  logic [elb_pkg::ELB_NUM_FAULTS-1:0] flt_new_qq;
  logic flt_ce_q;
  logic flt_ue_q;

  always @(posedge cif.core_clk) begin
    // Safety tests: the core cycle in which each FAULT_STATUS bit is seen set (env.flt_set_q).
    if (cif.core_rst_n && env != null) begin
      for (int unsigned c = 0; c < elb_pkg::ELB_NUM_FAULTS; c++) begin
        if (u_dut.safety_sts.fault_sts[c] && !flt_sts_q[c])
          env.flt_set_q[c].push_back(cif.core_cycle);
      end
    end
    flt_new_q  <= u_dut.safety_sts.fault_sts & ~flt_sts_q;
    flt_sts_q  <= u_dut.safety_sts.fault_sts;
    flt_new_qq <= flt_new_q;
    flt_ce_q   <= fault_ce;
    flt_ue_q   <= fault_ue;
    if (cif.core_rst_n && g_env_cov_fault != null) begin
      for (int unsigned c = 0; c < elb_pkg::ELB_NUM_FAULTS; c++) begin
        if (flt_new_qq[c]) begin
          g_env_cov_fault.sample(c, flt_ce_q, flt_ue_q, u_dut.csr.safety.fault_irq_en[c] && irq);
        end
      end
    end
  end

  // ECC boot self-test: the class of each word it drives into the encoder
  always @(posedge cif.core_clk) begin
    if (cif.core_rst_n && env != null && u_dut.u_ecc.bist_enc_valid) begin
      automatic bit z = 1'b1;
      automatic bit o = 1'b1;
      automatic bit a = 1'b1;
      automatic bit f = 1'b1;
      foreach (u_dut.u_ecc.bist_enc_data[i]) begin
        z &= (u_dut.u_ecc.bist_enc_data[i] == 1'b0);
        o &= (u_dut.u_ecc.bist_enc_data[i] == 1'b1);
        a &= (u_dut.u_ecc.bist_enc_data[i] == 1'((i % 2) == 1));
        f &= (u_dut.u_ecc.bist_enc_data[i] == 1'((i % 2) == 0));
      end
      env.bist_pat.push_back(z ? 0 : o ? 1 : a ? 2 : f ? 3 : 4);
    end
  end

  // ECC boot self-test: the bits of each burst into the decoder that differ from the coded burst
  always @(posedge cif.core_clk) begin
    if (cif.core_rst_n && env != null && u_dut.u_ecc.bist_dec_valid) begin
      automatic int unsigned n = 0;
      foreach (u_dut.u_ecc.bist_dec_data[i]) begin
        if (u_dut.u_ecc.bist_dec_data[i] !== u_dut.u_ecc.enc_o.data[i]) begin
          env.bist_err_pos.push_back(i);
          n++;
        end
      end
      env.bist_err_n.push_back(n);
    end
  end
`endif

  // ------------------------------------------------------------------------------------------
  // Test control
  // ------------------------------------------------------------------------------------------
  elb_tb_env env;
  elb_test_base test;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog;

  // Memory-model requests of the test and the per-cycle performance samples.
  always @(posedge cif.core_clk) begin
    if (env != null) begin
      env.perf.sample_cycle(u_mem.dq_busy, u_mem.rd_slot_busy, u_mem.n_act, u_mem.n_pre, u_mem.n_rd,
                            u_mem.n_wr, u_mem.n_ref);
      for (int unsigned r = 0; r < NR; r++)
      env.perf.sample_rank(r, u_mem.n_ref_rk[r], u_mem.ref_debt_last[r]);
      while (env.mem_q.size() > 0) begin
        elb_mem_cmd c;
        c = env.mem_q.pop_front();
        case (c.kind)
          elb_mem_cmd::MEM_SET_CHECK: u_mem.set_check(c.name, c.on);
          elb_mem_cmd::MEM_FLIP_BIT:
          u_mem.flip_bit(c.args[0], c.args[1], c.args[2], c.args[3], c.args[4], c.args[5],
                         c.args[6]);
          elb_mem_cmd::MEM_INJECT_PARITY: u_mem.inject_ca_parity(c.args[0]);
          elb_mem_cmd::MEM_SET_RDLAT: u_mem.set_phy_rdlat(c.args[0]);
          elb_mem_cmd::MEM_SET_TIMING: u_mem.set_timing(c.tm);
          elb_mem_cmd::MEM_GET_MR: begin
            c.args[2] = -1;
            if (c.args[0] >= 0 && c.args[0] < int'(NR) && c.args[1] >= 0 && c.args[1] < 7)
              c.args[2] = int'(u_mem.rk[c.args[0]].mr[c.args[1]]);
          end
          // Safety tests
          elb_mem_cmd::MEM_INJECT_PARITY_CMD:
          u_mem.inject_ca_parity_rank(c.name, c.args[0], c.args[1] - 1, c.args[2] != 0);
          elb_mem_cmd::MEM_INJECT_PARITY_CLEAR: u_mem.inject_ca_parity_clear();
          elb_mem_cmd::MEM_SET_PAR_ALERT_PW: u_mem.set_par_alert_pw(c.args[0], c.args[1]);
          elb_mem_cmd::MEM_INJECT_PARITY_RD:
          u_mem.inject_parity_rd(c.args[0], c.args[1], c.args[2], c.args[4]);
          elb_mem_cmd::MEM_SET_INIT_DELAY: u_mem.set_phy_init_delay(c.args[0], c.args[1] != 0);
          elb_mem_cmd::MEM_GET_ODT: for (int r = 0; r < int'(NR); r++) c.args[r] = u_mem.n_odt[r];
          // ECC read-modify-write and scrubber tests
          elb_mem_cmd::MEM_PEEK_GRAN:
          for (int b = 0; b < 8; b++) begin
            bit wr;
            c.beats[b] =
                72'(u_mem.peek_beat(c.args[0], c.args[1], c.args[2], c.args[3], c.args[4], b, wr));
            c.written[b] = wr;
          end
          elb_mem_cmd::MEM_XOR_GRAN:
          for (int b = 0; b < 8; b++) begin
            if (c.beats[b] != 0)
              u_mem.xor_beat(c.args[0], c.args[1], c.args[2], c.args[3], c.args[4], b,
                             elb_ddr4_pkg::elb_ddr4_beat_t'(c.beats[b]));
          end
          // Training
          elb_mem_cmd::MEM_GET_TRAIN:
          c.args = '{
              int'(u_mem.n_wl_strobe),
              int'(u_mem.n_wl_mode_strobe),
              int'(u_mem.n_mpr_rd),
              int'(u_mem.n_gate_rd),
              int'(u_mem.n_eye_rd),
              int'(u_mem.n_tap_corrupt_wr),
              int'(u_mem.n_tap_corrupt_rd)
          };
          elb_mem_cmd::MEM_GET_TRAIN_RANK: begin
            for (int unsigned r = 0; r < NR; r++) begin
              c.args[r]   = int'(u_mem.n_wl_strobe_rk[r]);
              c.args[2+r] = int'(u_mem.n_mpr_rk[r]);
            end
          end
          // Fault detectors
          elb_mem_cmd::MEM_SET_CTRLUPD:
          u_mem.set_phy_ctrlupd(c.args[0] != 0, c.args[1], c.args[2], c.args[3] != 0);
          elb_mem_cmd::MEM_SET_LP: u_mem.set_phy_lp(c.args[0] != 0, c.args[1], c.args[2]);
          elb_mem_cmd::MEM_DROP_RD: u_mem.drop_rd_burst(c.args[0]);
          elb_mem_cmd::MEM_DROP_RD_GRAN:
          u_mem.drop_rd_gran(c.args[0], c.args[1], c.args[2], c.args[3], c.args[4], c.args[5]);
          elb_mem_cmd::MEM_DROP_RD_WINDOW: u_mem.drop_rd_window(c.args[0]);
          // Write CRC
          elb_mem_cmd::MEM_WR_ERR: begin
            u_mem.inject_wr_err(c.args[0], c.args[1], c.args[2], c.args[3]);
            if (c.args[4] >= 0) u_mem.inject_wr_err_rate(c.args[4], c.args[2], c.args[3]);
          end
          elb_mem_cmd::MEM_WR_ERR_ADDR:
          u_mem.inject_wr_err_addr(c.args[0], c.args[1], c.args[2], c.args[3], c.args[4],
                                   c.args[5] != 0);
          elb_mem_cmd::MEM_SET_CRC_ALERT:
          u_mem.set_crc_alert(c.args[0], c.args[1], c.args[2], c.args[3]);
          elb_mem_cmd::MEM_ALERT_GLITCH: u_mem.alert_glitch(c.args[0], c.args[1]);
          elb_mem_cmd::MEM_CRC_STATS: begin
            c.args = '{
                int'(u_mem.n_wr_crc),
                int'(u_mem.n_crc_mismatch),
                int'(u_mem.n_crc_unexpected),
                int'(u_mem.n_wr_inj),
                int'(u_mem.n_wr_inj_crc_off),
                int'(u_mem.n_wr_inj_missed),
                int'(u_mem.alert_run_w_q.size())
            };
            c.res_q = u_mem.alert_run_w_q;
            c.res2_q = u_mem.alert_run_why_q;
          end
          elb_mem_cmd::MEM_EXPECT: u_mem.expect_violation(c.name, c.args[0]);
          elb_mem_cmd::MEM_PLANTED: begin
            c.args[0] = int'(u_mem.planted_count(c.name));
            c.args[1] = int'(u_mem.planted_pending(c.name));
          end
          elb_mem_cmd::MEM_CRC_RETRY: begin
            u_mem.crc_grp_close();
            u_mem.crc_retry_stats(c.args);
            c.res_q = u_mem.crc_grp_len_q;
          end
          elb_mem_cmd::MEM_CRC_STORED: begin
            int st3[3];
            u_mem.crc_stored_check(st3);
            c.args[0] = st3[0];
            c.args[1] = st3[1];
            c.args[2] = st3[2];
          end
          elb_mem_cmd::MEM_CRC_FAILS:
          for (int unsigned r = 0; r < NR; r++) begin
            foreach (u_mem.rk[r].crc_fail[i]) begin
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].rank);
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].bg);
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].ba);
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].row);
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].col);
              c.res_q.push_back(u_mem.rk[r].crc_fail[i].inj_bits);
            end
          end
          elb_mem_cmd::MEM_HAMMER_SETUP:
          u_mem.hammer_setup(c.args[0] != 0, c.args[1] != 0, c.args[2], c.args[3], c.args[4],
                             c.args[5]);
          elb_mem_cmd::MEM_HAMMER_GET:
          if (c.args[0] >= 0 && c.args[0] < int'(NR)) begin
            automatic elb_ddr4_pkg::elb_ddr4_hammer h = u_mem.rk[c.args[0]].hammer;
            c.args = '{
                int'(h.n_check),
                int'(h.n_viol),
                int'(h.max_n_since),
                int'(h.max_cum),
                int'(h.n_act),
                int'(h.n_windows),
                int'(h.n_ref)
            };
            c.keys = h.empty_key;
            c.key_t = h.empty_t;
            c.key_len = h.empty_len;
            c.vals.delete();
            for (int unsigned b = 0; b < h.nbank; b++) c.vals.push_back(int'(h.last_w[b]));
            c.hx = '{
                int'(h.n_closed_bad + h.closed_undecided()),
                int'(h.n_vic_col),
                int'(h.n_closed_vic),
                int'(h.n_closed_maint)
            };
          end else begin
            $display("ELB_TB_ERROR: MEM_HAMMER_GET: rank %0d of %0d", c.args[0], NR);
            env.n_err++;
          end
          default: ;
        endcase
        c.done = 1;
      end
    end
  end

  // Write CRC coverage (elb_cov_crc): the PHY model's records of write bursts and ALERT_n runs,
  // and the device model's retry tracker (re-sent writes per retry, held and re-issued reads).
  always @(posedge cif.core_clk) begin
    if (env != null) begin
      while (u_mem.wr_start_ph_q.size() > 0)
      env.cov_crc.sample_wr(u_mem.wr_start_crc_q.pop_front(), u_mem.wr_start_ph_q.pop_front(),
                            u_mem.wr_start_gap_q.pop_front());
      while (u_mem.cov_alert_w_q.size() > 0)
      env.cov_crc.sample_alert(u_mem.cov_alert_w_q.pop_front(), u_mem.cov_alert_why_q.pop_front());
      while (u_mem.cov_retry_len_q.size() > 0)
      env.cov_crc.sample_retry(u_mem.cov_retry_len_q.pop_front());
      while (u_mem.cov_hold_q.size() > 0) env.cov_crc.sample_hold(u_mem.cov_hold_q.pop_front());
    end
  end

  // DFI event log for tests (env.dfi_log_on): RESET_n and CKE changes and every command with
  // CS_n low, per phase in phase order, as the PHY samples them at the core clock edge.
  logic [NPH-1:0] last_reset_n;
  logic [NPH-1:0][NR-1:0] last_cke;
  always @(posedge cif.core_clk) begin
    if (env != null && env.dfi_log_on) begin
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        logic prev_rst;
        prev_rst = (ph == 0) ? last_reset_n[NPH-1] : dfi_reset_n[ph-1];
        if (dfi_reset_n[ph] !== prev_rst)
          env.log_dfi(cif.core_cycle, ph, 0, elb_dfi_ev::EV_RESET_N, 0, 0, 0, dfi_reset_n[ph]);
        for (int unsigned r = 0; r < NR; r++) begin
          logic prev_cke;
          int unsigned c;
          prev_cke = (ph == 0) ? last_cke[NPH-1][r] : dfi_cke[ph-1][r];
          if (dfi_cke[ph][r] !== prev_cke)
            env.log_dfi(cif.core_cycle, ph, r, elb_dfi_ev::EV_CKE, 0, 0, 0, dfi_cke[ph][r]);
          if (dfi_cs_n[ph][r] !== 1'b0) continue;
          c = elb_dfi_ev::decode(dfi_act_n[ph], dfi_ras_n[ph], dfi_cas_n[ph], dfi_we_n[ph],
                                 dfi_address[ph][10]);
          if (c != 0)
            env.log_dfi(cif.core_cycle, ph, r, c, int'(dfi_bg[ph]), int'(dfi_bank[ph]),
                        int'(dfi_address[ph]), 1'b0);
        end
      end
    end
    last_reset_n <= dfi_reset_n;
    last_cke <= dfi_cke;
  end

  // ---- Scheduler datapath ----
  // Read-pool insertion log for tests (env.ins_log_on): the core cycle, source and granule
  // address of every read the port arbiter transfers into the transaction scheduler.
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  always @(posedge cif.core_clk) begin
    if (env != null && env.ins_log_on && u_dut.ins_rd_valid === 1'b1 &&
        u_dut.ins_rd_ready === 1'b1) begin
      env.log_ins(cif.core_cycle, int'(u_dut.ins_rd.port), int'(u_dut.ins_rd.id), elb_tb_env::gkey(
                  int'(u_dut.ins_rd.addr.rank),
                  int'(u_dut.ins_rd.addr.bg),
                  int'(u_dut.ins_rd.addr.ba),
                  int'(u_dut.ins_rd.addr.row),
                  int'(u_dut.ins_rd.addr.col)
                  ));
    end
  end
`endif

  // ---- Port arbiter QoS ----
  // Arbiter transfer log (env.qos_log_on): reads and writes the port arbiter transfers into the
  // pools, and the regulator guarantee's load condition of port env.qos_load_port (a read
  // waiting at the arbiter, the read pool accepting) every core cycle.
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  always @(posedge cif.core_clk) begin
    if (env != null && env.qos_log_on && cif.core_rst_n) begin
      if (u_dut.ins_rd_valid === 1'b1 && u_dut.ins_rd_ready === 1'b1)
        env.log_arb(cif.core_cycle, 0, int'(u_dut.ins_rd.port), int'(u_dut.ins_rd.cls),
                    elb_tb_env::gkey(
                    int'(u_dut.ins_rd.addr.rank),
                    int'(u_dut.ins_rd.addr.bg),
                    int'(u_dut.ins_rd.addr.ba),
                    int'(u_dut.ins_rd.addr.row),
                    int'(u_dut.ins_rd.addr.col)
                    ));
      if (u_dut.ins_wr_valid === 1'b1 && u_dut.ins_wr_ready === 1'b1)
        env.log_arb(cif.core_cycle, 1, int'(u_dut.ins_wr.port), int'(u_dut.ins_wr.cls),
                    elb_tb_env::gkey(
                    int'(u_dut.ins_wr.addr.rank),
                    int'(u_dut.ins_wr.addr.bg),
                    int'(u_dut.ins_wr.addr.ba),
                    int'(u_dut.ins_wr.addr.row),
                    int'(u_dut.ins_wr.addr.col)
                    ));
      env.log_load(cif.core_cycle,
                   u_dut.port_rd_valid[env.qos_load_port] === 1'b1 && u_dut.ins_rd_ready === 1'b1);
    end
  end
`endif

  // ------------------------------------------------------------------------------------------
  // Refresh, ZQ and DFI update tests: maintenance command log, update handshake monitor, PHY
  // update requests and settings queued by the test (env.mlog)
  // ------------------------------------------------------------------------------------------
  logic upd_ctrl_q = 1'b0;
  logic upd_ctrl_ack_q = 1'b0;
  logic upd_phy_req_q = 1'b0;
  logic upd_phy_ack_q = 1'b0;
  longint unsigned upd_ctrl_rise;
  longint unsigned upd_phy_rise;

  always @(posedge cif.core_clk) begin
    if (env != null) begin
      elb_maint_log ml;
      bit active;
      ml = env.mlog;
      while (ml.phy_req_q.size() > 0) begin
        int unsigned v;
        v = ml.phy_req_q.pop_front();
        u_mem.request_phyupd(v >> 16, v & 32'hFFFF);
      end
      if (ml.phy_resp_set) begin
        u_mem.set_phyupd_resp(ml.phy_resp_bound);
        ml.phy_resp_set = 0;
      end
      if (ml.ctrl_set) begin
        u_mem.set_phy_ctrlupd(1'b1, ml.ctrl_ack_delay, ml.ctrl_ack_hold);
        ml.ctrl_set = 0;
      end
      if (ml.on) begin
        active = (|dfi_wrdata_en) || (|dfi_rddata_en);
        for (int unsigned ph = 0; ph < NPH; ph++) begin
          for (int unsigned r = 0; r < NR; r++) begin
            int unsigned c;
            if (dfi_cs_n[ph][r] !== 1'b0) continue;
            active = 1;
            c = elb_dfi_ev::decode(dfi_act_n[ph], dfi_ras_n[ph], dfi_cas_n[ph], dfi_we_n[ph],
                                   dfi_address[ph][10]);
            if (c != 0) ml.add(cif.core_cycle, r, c, int'(dfi_bg[ph]), int'(dfi_bank[ph]));
          end
        end
        if (dfi_ctrlupd_req && !upd_ctrl_q) begin
          ml.n_ctrl++;
          upd_ctrl_rise = cif.core_cycle;
        end
        if (!dfi_ctrlupd_req && upd_ctrl_q) begin
          int unsigned len;
          len = int'(cif.core_cycle - upd_ctrl_rise);
          if (len < ml.ctrl_len_min) ml.ctrl_len_min = len;
          if (len > ml.ctrl_len_max) ml.ctrl_len_max = len;
          if (upd_ctrl_ack_q) ml.n_ctrl_drop++;
        end
        if (dfi_phyupd_req && !upd_phy_req_q) begin
          ml.n_phy++;
          ml.n_phy_type[dfi_phyupd_type]++;
          upd_phy_rise = cif.core_cycle;
        end
        if (dfi_phyupd_ack && !upd_phy_ack_q && dfi_phyupd_req) begin
          int unsigned resp;
          resp = int'(cif.core_cycle - upd_phy_rise);
          ml.n_phy_ack++;
          if (resp > ml.phy_resp_max) ml.phy_resp_max = resp;
        end
        if (active && (dfi_ctrlupd_req || dfi_phyupd_ack)) begin
          if (ml.n_window_cmd == 0)
            ml.first_window_cmd = $sformatf(
                "cycle %0d: command or data enable with ctrlupd_req %b, phyupd_ack %b",
                cif.core_cycle,
                dfi_ctrlupd_req,
                dfi_phyupd_ack
            );
          ml.n_window_cmd++;
        end
      end
    end
    upd_ctrl_q <= dfi_ctrlupd_req;
    upd_ctrl_ack_q <= dfi_ctrlupd_ack;
    upd_phy_req_q <= dfi_phyupd_req;
    upd_phy_ack_q <= dfi_phyupd_ack;
  end

  // ------------------------------------------------------------------------------------------
  // Power states and quiesce tests: qreq_n from the test (registered in core_clk, as the SoC
  // delivers it synchronized), the Q-channel answers and CKE per rank back to the test
  // ------------------------------------------------------------------------------------------
  always @(posedge cif.core_clk) begin
    qreq_n_tb <= (env == null) ? 1'b1 : env.q_req_n;
    if (env != null) begin
      env.q_accept_n = qaccept_n;
      env.q_deny = qdeny;
      env.q_active = qactive;
      for (int unsigned r = 0; r < NR; r++) begin
        env.cke[r] = dfi_cke[NPH-1][r];
        if (u_mem.rk[r] != null) begin
          env.n_pde[r] = u_mem.rk[r].n_pde;
          env.n_sre[r] = u_mem.rk[r].n_sre;
        end
        env.ref_debt[r] = u_mem.ref_debt_rk[r];
      end
    end
  end

  // Safety tests: core cycles in which DFI ALERT_n falls (low on any phase after a cycle high
  // on every phase) and rises (high on every phase after a cycle low on any phase), in which
  // fault_ce / fault_ue rise and dfi_init_start rises, for the tests' latency checks.
  logic alert_seen_q;
  logic fault_ce_q;
  logic fault_ue_q;
  logic init_start_q;
  always @(posedge cif.core_clk) begin
    if (env != null) begin
      if (!(&dfi_alert_n) && !alert_seen_q) env.alert_fall_q.push_back(cif.core_cycle);
      if ((&dfi_alert_n) && alert_seen_q) env.alert_rise_q.push_back(cif.core_cycle);
      if (fault_ce && !fault_ce_q) env.fault_ce_rise_q.push_back(cif.core_cycle);
      if (fault_ue && !fault_ue_q) env.fault_ue_rise_q.push_back(cif.core_cycle);
      if (dfi_init_start && !init_start_q) env.init_start_rise_q.push_back(cif.core_cycle);
    end
    alert_seen_q <= !(&dfi_alert_n);
    fault_ce_q   <= fault_ce;
    fault_ue_q   <= fault_ue;
    init_start_q <= dfi_init_start;
  end

  // Fault-detector tests: core cycles in which dfi_ctrlupd_req, dfi_phyupd_req, dfi_phyupd_ack
  // and the DFI low-power requests rise, in which the low-power requests have both fallen, and
  // of the first rddata_en phase of each read burst the PHY model dropped; the DFI position
  // (cycle * ratio + phase) of the first dfi_wrdata_en phase of each run of them, and the last
  // core cycle of each run of cycles with dfi_rddata_valid (latency checks).
  logic fd_wren_q;
  logic fd_rdv_q;
  logic fd_ctrlupd_q;
  logic fd_phyupd_q;
  logic fd_phyupd_ack_q;
  logic fd_lp_q;
  always @(posedge cif.core_clk) begin
    if (env != null && cif.core_rst_n) begin
      if (dfi_ctrlupd_req && !fd_ctrlupd_q) env.ctrlupd_rise_q.push_back(cif.core_cycle);
      if (dfi_phyupd_req && !fd_phyupd_q) env.phyupd_rise_q.push_back(cif.core_cycle);
      if (dfi_phyupd_ack && !fd_phyupd_ack_q) env.phyupd_ack_q.push_back(cif.core_cycle);
      if ((dfi_lp_ctrl_req || dfi_lp_data_req) && !fd_lp_q)
        env.lp_req_rise_q.push_back(cif.core_cycle);
      if (!(dfi_lp_ctrl_req || dfi_lp_data_req) && fd_lp_q)
        env.lp_req_fall_q.push_back(cif.core_cycle);
      while (u_mem.drop_cyc_q.size() > 0) env.rd_drop_q.push_back(u_mem.drop_cyc_q.pop_front());
      while (u_mem.inj_cyc_q.size() > 0) env.par_inj_q.push_back(u_mem.inj_cyc_q.pop_front());
      if ((|dfi_wrdata_en) && !fd_wren_q) begin
        int unsigned first;
        first = 0;
        for (int unsigned ph = NPH; ph > 0; ph--) if (dfi_wrdata_en[ph-1]) first = ph - 1;
        env.wren_pos_q.push_back(cif.core_cycle * NPH + first);
      end
      if (!(|dfi_rddata_valid) && fd_rdv_q) env.rdv_last_q.push_back(cif.core_cycle - 1);
    end
    fd_wren_q <= |dfi_wrdata_en;
    fd_rdv_q <= |dfi_rddata_valid;
    fd_ctrlupd_q <= dfi_ctrlupd_req;
    fd_phyupd_q <= dfi_phyupd_req;
    fd_phyupd_ack_q <= dfi_phyupd_ack;
    fd_lp_q <= dfi_lp_ctrl_req || dfi_lp_data_req;
  end

  // Coverage of controller events at the DUT's unit boundaries (elb_cov_ctl): the class of each
  // request inserted into the pools, grouping-cap hits, the ECC outcome of each read granule.
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  always @(posedge cif.core_clk) begin
    if (env != null && cif.core_rst_n) begin
      if (u_dut.ins_rd_valid && u_dut.ins_rd_ready) env.cov_ctl.sample_qos(0, u_dut.ins_rd.cls);
      if (u_dut.ins_wr_valid && u_dut.ins_wr_ready) env.cov_ctl.sample_qos(1, u_dut.ins_wr.cls);
      if (u_dut.evt.grp_cap_hit) env.cov_ctl.sample_grp_cap();
      if (u_dut.fill_valid) env.cov_ctl.sample_ecc(u_dut.fill.ce, u_dut.fill.ue);
    end
  end
`endif

`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  // Refresh under alerts: the core cycles of the safety monitor's REF hand-backs to the refresh
  // unit, per rank (information for the tests; never an expected value)
  always @(posedge cif.core_clk) begin
    if (env != null && cif.core_rst_n) begin
      for (int unsigned r = 0; r < NR && r < 2; r++)
      if (u_dut.ref_back[r] === 1'b1) env.ref_back_q[r].push_back(cif.core_cycle);
    end
  end
`endif

`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  // Race coverage (elb_cov_race): issued column commands, port granules inserted into the pools,
  // read granules out of the ECC decoder, the first cycle of ALERT_n low and of an SRE request
  // of the power unit (with the R channel stalls of the ports); REFs come from u_dfi_mon.
  logic race_sre_q;
  logic race_alert_q;
  always @(posedge cif.core_clk) begin
    if (env != null && !cif.core_rst_n) env.cov_race.clear();
    if (env != null && cif.core_rst_n) begin
      if (u_dut.col_issue.valid === 1'b1)
        env.cov_race.col_issue(cif.core_cycle, u_dut.col_issue.req.write,
                               u_dut.col_issue.req.src == elb_pkg::ELB_SRC_PORT,
                               u_dut.col_issue.req.src == elb_pkg::ELB_SRC_RMW, elb_tb_env::gkey(
                               int'(u_dut.col_issue.req.addr.rank),
                               int'(u_dut.col_issue.req.addr.bg),
                               int'(u_dut.col_issue.req.addr.ba),
                               int'(u_dut.col_issue.req.addr.row),
                               int'(u_dut.col_issue.req.addr.col)
                               ), int'(u_dut.col_issue.req.addr.rank));
      if (u_dut.ins_wr_valid === 1'b1 && u_dut.ins_wr_ready === 1'b1)
        env.cov_race.ins_wr(int'(u_dut.ins_wr.port), elb_tb_env::gkey(
                            int'(u_dut.ins_wr.addr.rank),
                            int'(u_dut.ins_wr.addr.bg),
                            int'(u_dut.ins_wr.addr.ba),
                            int'(u_dut.ins_wr.addr.row),
                            int'(u_dut.ins_wr.addr.col)
                            ));
      if (u_dut.ins_rd_valid === 1'b1 && u_dut.ins_rd_ready === 1'b1)
        env.cov_race.ins_rd(int'(u_dut.ins_rd.port), elb_tb_env::gkey(
                            int'(u_dut.ins_rd.addr.rank),
                            int'(u_dut.ins_rd.addr.bg),
                            int'(u_dut.ins_rd.addr.ba),
                            int'(u_dut.ins_rd.addr.row),
                            int'(u_dut.ins_rd.addr.col)
                            ));
      if (u_dut.fill_valid === 1'b1)
        env.cov_race.fill(u_dut.fill.src == elb_pkg::ELB_SRC_RMW, u_dut.fill.ue);
      if (!(&dfi_alert_n) && !race_alert_q) env.cov_race.alert_fall(cif.core_cycle);
      if (race_sre_q !== 1'b1 && u_dut.maint_valid[elb_pkg::ELB_MAINT_POWER] === 1'b1 &&
          u_dut.maint_req[elb_pkg::ELB_MAINT_POWER].cmd == elb_pkg::ELB_CMD_SRE)
        env.cov_race.sre_request(|(s_axi_rvalid & ~s_axi_rready));
    end
    race_alert_q <= !(&dfi_alert_n);
    race_sre_q <= u_dut.maint_valid[elb_pkg::ELB_MAINT_POWER] === 1'b1 &&
        u_dut.maint_req[elb_pkg::ELB_MAINT_POWER].cmd == elb_pkg::ELB_CMD_SRE;
  end
`endif

  // ODT pattern check: the memory model checks dfi_odt against the pattern firmware programs
  // (DFI_CTRL from env.cfg).
  always @(posedge cif.core_clk) begin
    if (env != null) begin
      u_mem.set_odt(env.cfg.odt_wr_map, env.cfg.odt_rd_map, env.cfg.odt_wr_delay,
                    env.cfg.odt_wr_len, env.cfg.odt_rd_delay, env.cfg.odt_rd_len);
    end
  end

  // ------------------------------------------------------------------------------------------
  // ECC read-modify-write and scrubber tests: write-pool insertions of port writes (partial or
  // full) and issued column commands, with their granule keys (column commands also with
  // their source and port; env.rmw_log_on), the count of issued column commands; coverage
  // of partial and full write granules, read-modify-write merges, write-backs and the
  // scrubber's completed passes
  // ------------------------------------------------------------------------------------------
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  always @(posedge cif.core_clk) begin
    if (env != null && cif.core_rst_n) begin
      if (u_dut.ins_wr_valid === 1'b1 && u_dut.ins_wr_ready === 1'b1) begin
        env.cov_ecc.sample_wr(u_dut.ins_wr.full);
        if (env.rmw_log_on)
          env.log_wr_ins(cif.core_cycle, elb_tb_env::gkey(
                         int'(u_dut.ins_wr.addr.rank),
                         int'(u_dut.ins_wr.addr.bg),
                         int'(u_dut.ins_wr.addr.ba),
                         int'(u_dut.ins_wr.addr.row),
                         int'(u_dut.ins_wr.addr.col)
                         ), u_dut.ins_wr.full);
      end
      if (u_dut.scrub_pass === 1'b1) env.cov_ecc.sample_wrap();
      if (env.scrub_log_on)
        env.log_scrub(cif.core_cycle, u_dut.scrub_rd_valid === 1'b1, u_dut.scrub_rd_ready === 1'b1,
                      64'(u_dut.scrub_rd_addr), u_dut.scrub_done_valid === 1'b1,
                      int'(u_dut.rd_free));
      if (u_dut.rmw_done_valid === 1'b1) env.cov_ecc.sample_merge(u_dut.rmw_done_ue);
      if (u_dut.wb_valid === 1'b1 && u_dut.wb_ready === 1'b1) env.cov_ecc.sample_wb(0);
      if (u_dut.wb_drop_valid === 1'b1) env.cov_ecc.sample_wb(1);
      if (u_dut.wb_lost === 1'b1) env.cov_ecc.sample_wb(2);
      if (u_dut.col_issue.valid === 1'b1) env.n_col_issue++;
      if (env.rmw_log_on && u_dut.col_issue.valid === 1'b1)
        env.log_col(cif.core_cycle, u_dut.col_issue.req.write, elb_tb_env::gkey(
                    int'(u_dut.col_issue.req.addr.rank),
                    int'(u_dut.col_issue.req.addr.bg),
                    int'(u_dut.col_issue.req.addr.ba),
                    int'(u_dut.col_issue.req.addr.row),
                    int'(u_dut.col_issue.req.addr.col)
                    ), int'(u_dut.col_issue.req.src), int'(u_dut.col_issue.req.port));
    end
  end
`endif

  // ------------------------------------------------------------------------------------------
  // Training: the run's true lane delays and the tap check into the PHY model (again whenever
  // a test changes them), and the MR register values the controller holds, for the model's MR
  // check: the register reset values at a core reset, then every APB write to MR[rank][n]
  // that completes without PSLVERR, merged by PSTRB (snooped on the APB pins).
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0][6:0][17:0] mr_shadow;

  function automatic int unsigned mr_reg_idx(int unsigned r, int unsigned n);
    return elb_reg_pkg::ELB_REG_MR_IDX + r * elb_reg_pkg::ELB_REG_MR_N1 + n;
  endfunction

  always @(posedge cif.core_clk) begin
    if (env != null && env.cfg.lane_dirty) begin
      for (int unsigned r = 0; r < NR; r++)
      for (int unsigned l = 0; l < NL; l++)
      u_mem.set_lane_delay(r, l, env.cfg.lane_w[r][l], env.cfg.lane_g[r][l], env.cfg.lane_e[r][l],
                           env.cfg.lane_h[r][l]);
      u_mem.set_tap_check(env.cfg.train_built);
      env.cfg.lane_dirty = 0;
    end
  end

  // Bring-up profile (env.cfg.prof_on, armed by the firmware model at INIT_CTRL.START): the
  // core cycles of the first MRS, the first and the last ZQCL and the first MRS after a ZQCL
  // (training's first) on the DFI pins, and of the ECC self-test's start and done.
  always @(posedge cif.core_clk) begin
    if (env != null && env.cfg.prof_on) begin
      for (int unsigned ph = 0; ph < NPH; ph++) begin
        for (int unsigned r = 0; r < NR; r++) begin
          int unsigned c;
          if (dfi_cs_n[ph][r] !== 1'b0) continue;
          c = elb_dfi_ev::decode(dfi_act_n[ph], dfi_ras_n[ph], dfi_cas_n[ph], dfi_we_n[ph],
                                 dfi_address[ph][10]);
          if (c == elb_dfi_ev::EV_MRS && env.cfg.prof_mrs == 0) env.cfg.prof_mrs = cif.core_cycle;
          if (c == elb_dfi_ev::EV_MRS && env.cfg.prof_zqcl_last != 0 && env.cfg.prof_train_mrs == 0)
            env.cfg.prof_train_mrs = cif.core_cycle;
          if (c == elb_dfi_ev::EV_ZQCL) begin
            if (env.cfg.prof_zqcl_first == 0) env.cfg.prof_zqcl_first = cif.core_cycle;
            env.cfg.prof_zqcl_last = cif.core_cycle;
          end
        end
      end
`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
      // done is a level from the end of a run until the next start: taken after the start.
      if (u_dut.bist_done === 1'b1 && env.cfg.prof_bist_start != 0 &&
          env.cfg.prof_bist_done == 0 && cif.core_cycle > env.cfg.prof_bist_start)
        env.cfg.prof_bist_done = cif.core_cycle;
      if (u_dut.bist_start === 1'b1) env.cfg.prof_bist_start = cif.core_cycle;
`endif
    end
  end

  always @(posedge cif.pclk or negedge cif.core_rst_n) begin
    if (!cif.core_rst_n) begin
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned n = 0; n < 7; n++) begin
          if (elb_reg_pkg::ELB_REG_OFFSET_TABLE[mr_reg_idx(
                  r, n
              )] != 12'(elb_reg_pkg::ELB_REG_MR_OFFSET + r * elb_reg_pkg::ELB_REG_MR_STRIDE0 +
                        n * elb_reg_pkg::ELB_REG_MR_STRIDE1))
            $fatal(1, "register table: MR[%0d][%0d] not at its index", r, n);
          mr_shadow[r][n] = elb_reg_pkg::ELB_REG_RESET_TABLE[mr_reg_idx(r, n)][17:0];
          u_mem.set_mr_prog(r, n, mr_shadow[r][n]);
        end
      end
    end else if (psel && penable && pready && pwrite && !pslverr &&
        paddr >= elb_reg_pkg::ELB_REG_MR_OFFSET &&
        paddr < 12'(elb_reg_pkg::ELB_REG_MR_OFFSET + NR * elb_reg_pkg::ELB_REG_MR_STRIDE0)) begin
      int unsigned r;
      int unsigned n;
      r = int'(paddr - elb_reg_pkg::ELB_REG_MR_OFFSET) / elb_reg_pkg::ELB_REG_MR_STRIDE0;
      n = (int'(paddr - elb_reg_pkg::ELB_REG_MR_OFFSET) % elb_reg_pkg::ELB_REG_MR_STRIDE0) /
          elb_reg_pkg::ELB_REG_MR_STRIDE1;
      if (n < 7) begin
        for (int unsigned b = 0; b < 3; b++) begin
          if (!pstrb[b]) continue;
          if (b < 2) mr_shadow[r][n][b*8+:8] = pwdata[b*8+:8];
          else mr_shadow[r][n][17:16] = pwdata[17:16];
        end
        u_mem.set_mr_prog(r, n, mr_shadow[r][n]);
      end
    end
  end

  // Cycle watchdog: a test that has not ended after +WATCHDOG core cycles fails.
  always @(posedge cif.core_clk) begin
    if (env != null && cif.core_cycle > watchdog) begin
      $display("ELB_TB_ERROR: watchdog: %s did not finish within %0d core cycles", test_name,
               watchdog);
      void'(env.report(u_mem.error_count() + 1));
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned fails;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;
    void'($urandom(seed));
    env = new(CFG_NAME, test_name, seed, cif);
    if (!env.cfg.boot_select(test_name)) env.error("+DV_FULL_TRAIN and +DV_FAST_BOOT together");
    $display("[tb] %s, test %s, seed %0d, watchdog %0d core cycles", env.cfg.sprint(), test_name,
             seed, watchdog);
    u_mem.set_timing(env.cfg.tm);
    u_mem.set_phy_rdlat(env.cfg.phy_rdlat);
    test = create_test(test_name, env);
    if (test == null) begin
      $display("ELB_TB_ERROR: unknown test %s", test_name);
      $display("%s: 0 passed, 1 failed", test_name);
      $fatal(1, "unknown test");
    end
    // Reset release: 333 ps after a core clock edge, off the 10 ps grid of every clock edge
    // (each domain's release is synchronized inside the controller).
    repeat (16) @(posedge cif.core_clk);
    $asserton;
    repeat (4) @(posedge cif.core_clk);
    #333ps;
    cif.core_rst_n = 1'b1;
    cif.presetn = 1'b1;
    cif.aresetn = '1;
    repeat (10) @(posedge cif.core_clk);
    test.run();
    u_mem.report();
    fails = env.report(u_mem.error_count());
    if (fails != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

`ifndef ELB_GL  // probes of RTL-internal signals: not in the gate-level build
  // ------------------------------------------------------------------------------------------
  // Port reset (env.port_edge_chk_on; test probes): the core-side handshake signals of every
  // port, that is the core sides of its five async FIFOs, its split outputs and the requests and
  // readies it gives the shared units, are core_clk logic and change only at a core_clk edge
  // (or under the core reset), wherever in the core cycle an aresetn edge falls
  // (doc/units/port.rst, "Reset": the core side sees the aclk reset through a core-clock flop).
  // A change at any other time is an error; changes at an edge while aresetn is low are counted.
  // Bits from the left: AW, AR, W FIFO valid; B, R FIFO ready; flush; parity error; AR and AW
  // split valid; rd_req and wr_req valid; write-slot request; slot free; wd valid; return-buffer
  // reservation valid; return-buffer output ready; parity injection done.
  // ------------------------------------------------------------------------------------------
  // Times of the last two core_clk rising edges: a change at the time of an edge is taken as at
  // the edge whichever of the two processes runs first in that time step.
  longint unsigned edge_chk_t;
  longint unsigned edge_chk_t0;
  always @(posedge cif.core_clk) begin
    edge_chk_t0 = edge_chk_t;
    edge_chk_t  = $time;
  end

  always @(posedge cif.core_clk) begin
    if (env != null && env.port_edge_chk_on) env.slot_busy_n = $countones(u_dut.u_dbuf.slot_busy);
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_edge_chk
    localparam int unsigned PW = 17;
    logic [PW-1:0] probe;
    logic [PW-1:0] probe_q;
    assign probe = {
      u_dut.g_port[p].u_port.u_cdc.aw_valid_o,
      u_dut.g_port[p].u_port.u_cdc.ar_valid_o,
      u_dut.g_port[p].u_port.u_cdc.w_valid_o,
      u_dut.g_port[p].u_port.u_cdc.b_ready_o,
      u_dut.g_port[p].u_port.u_cdc.r_ready_o,
      u_dut.g_port[p].u_port.u_cdc.flush_o,
      u_dut.g_port[p].u_port.u_cdc.perr_o,
      u_dut.g_port[p].u_port.u_ar_split.out_valid_o,
      u_dut.g_port[p].u_port.u_aw_split.out_valid_o,
      u_dut.port_rd_valid[p],
      u_dut.port_wr_valid[p],
      u_dut.wslot_req[p],
      u_dut.wslot_free_valid[p],
      u_dut.wd_valid[p],
      u_dut.rob_alloc_valid[p],
      u_dut.rob_out_ready[p],
      u_dut.afifo_inv_done[p]
    };
    always @(probe) begin
      if (env != null && env.port_edge_chk_on && cif.core_rst_n === 1'b1) begin
        if ($time != edge_chk_t && $time != 2 * edge_chk_t - edge_chk_t0) begin
          env.port_edge_bad++;
          if (env.port_edge_bad <= 20)
            env.error($sformatf(
                      "port %0d core-side signals changed between core_clk edges: %b -> %b",
                      p,
                      probe_q,
                      probe
                      ));
        end else if (cif.aresetn[p] !== 1'b1) begin
          env.port_edge_seen++;
        end
      end
      probe_q = probe;
    end
    always @(posedge cif.core_clk) begin
      if (env != null && env.port_edge_chk_on)
        env.rob_resv_n[p] = $countones(u_dut.u_dbuf.g_rob[p].u_rob.valid_q);
    end
  end
`endif

`ifndef ELB_GL
  // ------------------------------------------------------------------------------------------
  // Activation counting (doc/units/rhm.rst): the unit's window ends start the device model's
  // windows (an event issued two cycles before the end, whose S2 falls in the end cycle, counts in
  // the new window: position of cycle - 2); irq seen; coverage of triggers, update cases, victim
  // rows and the races; the race log of the row-hammer race test.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NB_ALL = elb_pkg::num_banks(CFG);
  logic [NB_ALL-1:0] rh_vic_q;
  logic [NB_ALL-1:0] rh_due_ovl;
  logic [NB_ALL-1:0] rh_due_ovl_q;
  logic [NB_ALL-1:0][CFG.row_w-1:0] rh_row_q;
  always @(posedge cif.core_clk) begin
    if (!cif.core_rst_n) begin
      rh_vic_q <= '0;
      rh_due_ovl_q <= '0;
    end else if (env != null) begin
      if (irq) env.irq_seen = 1;
      for (int unsigned r = 0; r < NR; r++) begin
        if (u_dut.u_rhm.win_end[r]) begin
          env.rh_win_q[r].push_back(cif.core_cycle);
          u_mem.hammer_window(r, (u_mem.cyc - 2) * longint'(NPH));
          env.cov_rhm.window(r * NB_ALL / NR, NB_ALL / NR);
        end
      end
      // Victim ACTs and extra REFs announced to the device model before they reach the pins
      if (u_dut.u_rhm.row_issue_i.valid && u_dut.u_rhm.row_issue_i.cmd == elb_pkg::ELB_CMD_ACT &&
          u_dut.u_rhm.row_issue_i.vic)
        u_mem.victim_act(int'(u_dut.u_rhm.row_issue_i.bank) / (NB_ALL / NR),
                         int'(u_dut.u_rhm.row_issue_i.bank) % (NB_ALL / NR),
                         int'(u_dut.u_rhm.row_issue_i.a[CFG.row_w-1:0]));
      for (int unsigned r = 0; r < NR; r++) if (u_dut.u_rhm.xref_done_i[r]) u_mem.extra_ref(r);
      if (u_dut.u_rhm.trig_valid)
        env.cov_rhm.trigger(u_dut.u_rhm.rhm_i.mode, int'(u_dut.u_rhm.trig_row), 1 << CFG.row_w);
      if (u_dut.u_rhm.row_issue_i.valid && u_dut.u_rhm.row_issue_i.cmd == elb_pkg::ELB_CMD_ACT &&
          !u_dut.u_rhm.row_issue_i.vic && u_dut.u_rhm.rhm_i.en)
        env.cov_rhm.event_act(int'(u_dut.u_rhm.row_issue_i.bank),
                              int'(u_dut.u_rhm.row_issue_i.a[CFG.row_w-1:0]),
                              int'(u_dut.u_rhm.rhm_i.threshold));
      for (int unsigned b = 0; b < NB_ALL; b++) begin
        if (u_dut.u_rhm.vic_req_o[b] && (!rh_vic_q[b] || rh_row_q[b] != u_dut.u_rhm.vic_row_o[b]))
          env.cov_rhm.victim_row(int'(u_dut.u_rhm.rhm_i.blast), int'(u_dut.u_rhm.vic_row_o[b]),
                                 1 << CFG.row_w);
        // A victim request of bank b up while a refresh of its rank is due, in either order
        // (counted once per stretch of both): the pending refresh holds the victim ACT.
        rh_due_ovl[b] = u_dut.u_rhm.vic_req_o[b] && u_dut.ref_due[b/(NB_ALL/NR)];
        if (env.rh_race_log && rh_due_ovl[b] && !rh_due_ovl_q[b]) begin
          env.rh_vic_ref_due++;
          env.cov_rhm.race_hit(elb_cov_rhm::RACE_REF_DUE);
        end
      end
      rh_vic_q <= u_dut.u_rhm.vic_req_o;
      rh_due_ovl_q <= rh_due_ovl;
      rh_row_q <= u_dut.u_rhm.vic_row_o;
      if (env.rh_race_log) begin
        if (|u_dut.u_rhm.vic_req_o && !env.rh_vic_busy) env.rh_vic_span_s.push_back(cif.core_cycle);
        if (!(|u_dut.u_rhm.vic_req_o) && env.rh_vic_busy)
          env.rh_vic_span_e.push_back(cif.core_cycle);
        env.rh_vic_busy = |u_dut.u_rhm.vic_req_o;
      end
    end
  end
`endif

endmodule : elb_tb_top
