// elb_ddrc: Elbe-DDRC top level. Connects the units by name; holds no logic beyond reset
// synchronization of core_clk.
// Clock domains: aclk[p] per AXI port, core_clk (also the DFI clock), pclk (APB).
// Each domain's reset is asserted asynchronously and released synchronously inside the unit that
// owns the domain (core_clk here, aclk in elb_port, pclk in elb_regs).
// Latency: see doc/architecture.rst, "Latency budget". All DFI signals are in core_clk.
`include "elb_typedefs.svh"

module elb_ddrc #(
    parameter string CFG_NAME = "vision_main",
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::elb_cfg_by_name(CFG_NAME),
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned AW = CFG.axi_addr_w,
    localparam int unsigned DW = CFG.axi_data_w,
    localparam int unsigned IW = CFG.axi_id_w,
    localparam int unsigned SW = CFG.axi_data_w / 8,
    localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG),
    localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG),
    localparam int unsigned DFI_BGW = elb_pkg::bg_w(CFG),
    localparam int unsigned DFI_BAW = elb_pkg::ba_w(CFG),
    localparam int unsigned NL = elb_pkg::num_lanes(CFG)
) (
    // Clocks, resets, test mode
    input logic core_clk,
    input logic core_rst_n,
    input logic test_mode,
    // AXI4 slave ports, one per port p, each in its own aclk[p] domain
    input logic [NP-1:0] aclk,
    input logic [NP-1:0] aresetn,
    input logic [NP-1:0][IW-1:0] s_axi_awid,
    input logic [NP-1:0][AW-1:0] s_axi_awaddr,
    input logic [NP-1:0][7:0] s_axi_awlen,
    input logic [NP-1:0][2:0] s_axi_awsize,
    input logic [NP-1:0][1:0] s_axi_awburst,
    input logic [NP-1:0] s_axi_awlock,
    input logic [NP-1:0][3:0] s_axi_awcache,
    input logic [NP-1:0][2:0] s_axi_awprot,
    input logic [NP-1:0][3:0] s_axi_awqos,
    input logic [NP-1:0] s_axi_awvalid,
    output logic [NP-1:0] s_axi_awready,
    input logic [NP-1:0][DW-1:0] s_axi_wdata,
    input logic [NP-1:0][SW-1:0] s_axi_wstrb,
    input logic [NP-1:0] s_axi_wlast,
    input logic [NP-1:0] s_axi_wvalid,
    output logic [NP-1:0] s_axi_wready,
    output logic [NP-1:0][IW-1:0] s_axi_bid,
    output logic [NP-1:0][1:0] s_axi_bresp,
    output logic [NP-1:0] s_axi_bvalid,
    input logic [NP-1:0] s_axi_bready,
    input logic [NP-1:0][IW-1:0] s_axi_arid,
    input logic [NP-1:0][AW-1:0] s_axi_araddr,
    input logic [NP-1:0][7:0] s_axi_arlen,
    input logic [NP-1:0][2:0] s_axi_arsize,
    input logic [NP-1:0][1:0] s_axi_arburst,
    input logic [NP-1:0] s_axi_arlock,
    input logic [NP-1:0][3:0] s_axi_arcache,
    input logic [NP-1:0][2:0] s_axi_arprot,
    input logic [NP-1:0][3:0] s_axi_arqos,
    input logic [NP-1:0] s_axi_arvalid,
    output logic [NP-1:0] s_axi_arready,
    output logic [NP-1:0][IW-1:0] s_axi_rid,
    output logic [NP-1:0][DW-1:0] s_axi_rdata,
    output logic [NP-1:0][1:0] s_axi_rresp,
    output logic [NP-1:0] s_axi_rlast,
    output logic [NP-1:0] s_axi_rvalid,
    input logic [NP-1:0] s_axi_rready,
    // APB4 register slave (pclk domain)
    input logic pclk,
    input logic presetn,
    input logic [elb_pkg::ELB_APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [elb_pkg::ELB_APB_DATA_W-1:0] pwdata,
    input logic [elb_pkg::ELB_APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [elb_pkg::ELB_APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    // DFI command interface, per phase
    output logic [NPH-1:0][elb_pkg::ELB_DFI_ADDR_W-1:0] dfi_address,
    output logic [NPH-1:0][DFI_BAW-1:0] dfi_bank,
    output logic [NPH-1:0][DFI_BGW-1:0] dfi_bg,
    output logic [NPH-1:0] dfi_act_n,
    output logic [NPH-1:0] dfi_ras_n,
    output logic [NPH-1:0] dfi_cas_n,
    output logic [NPH-1:0] dfi_we_n,
    output logic [NPH-1:0][NR-1:0] dfi_cs_n,
    output logic [NPH-1:0][NR-1:0] dfi_cke,
    output logic [NPH-1:0][NR-1:0] dfi_odt,
    output logic [NPH-1:0] dfi_reset_n,
    output logic [NPH-1:0] dfi_parity_in,
    input logic [NPH-1:0] dfi_alert_n,
    // DFI write data interface, per phase
    output logic [NPH-1:0][DFI_DW-1:0] dfi_wrdata,
    output logic [NPH-1:0] dfi_wrdata_en,
    output logic [NPH-1:0][DFI_MW-1:0] dfi_wrdata_mask,
    // DFI read data interface, per phase
    output logic [NPH-1:0] dfi_rddata_en,
    input logic [NPH-1:0][DFI_DW-1:0] dfi_rddata,
    input logic [NPH-1:0] dfi_rddata_valid,
    // DFI update interface
    output logic dfi_ctrlupd_req,
    input logic dfi_ctrlupd_ack,
    input logic dfi_phyupd_req,
    input logic [1:0] dfi_phyupd_type,
    output logic dfi_phyupd_ack,
    // DFI low-power interface
    output logic dfi_lp_ctrl_req,
    output logic dfi_lp_data_req,
    output logic [3:0] dfi_lp_wakeup,
    input logic dfi_lp_ack,
    // DFI status interface
    output logic dfi_init_start,
    input logic dfi_init_complete,
    output logic [NR-1:0] dfi_dram_clk_disable,
    // DFI training interface (subset) and delay taps per rank and lane (the PHY applies the set
    // of the rank a command selects by its chip select)
    output logic [NL-1:0] dfi_wrlvl_en,
    output logic [NL-1:0] dfi_wrlvl_strobe,
    input logic [NL-1:0] dfi_wrlvl_resp,
    output logic [NL-1:0] dfi_rdlvl_gate_en,
    output logic [NL-1:0] dfi_rdlvl_en,
    output logic [NR-1:0][NL-1:0][elb_pkg::ELB_TAP_W-1:0] phy_wrlvl_delay,
    output logic [NR-1:0][NL-1:0][elb_pkg::ELB_TAP_W-1:0] phy_rdgate_delay,
    output logic [NR-1:0][NL-1:0][elb_pkg::ELB_TAP_W-1:0] phy_rdeye_delay,
    // SoC quiesce (Q-channel)
    input logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive,
    // Safety outputs
    output logic fault_ce,
    output logic fault_ue,
    output logic irq
);

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_cfg_check
    $error("elb_ddrc: configuration outside the supported bounds");
  end

  // ------------------------------------------------------------------------------------------
  // Core reset
  // ------------------------------------------------------------------------------------------
  logic rst_n;

  elb_rst_sync u_core_rst_sync (
      .clk        (core_clk),
      .arst_n_i   (core_rst_n),
      .test_mode_i(test_mode),
      .rst_n_o    (rst_n)
  );

  // ------------------------------------------------------------------------------------------
  // Unit interconnect
  // ------------------------------------------------------------------------------------------
  elb_pkg::elb_csr_t csr;
  elb_pkg::elb_fw_cfg_t fw_cfg;  // address firewall table (not in csr: only three units read it)
  elb_pkg::elb_fw_sts_t fw_sts;
  elb_pkg::elb_fw_evt_t [NP-1:0][1:0] fw_evt;
  elb_pkg::elb_event_t evt;
  elb_pkg::elb_ecc_log_t ecc_log;
  elb_pkg::elb_sts_t sts;
  logic cnt_clr;

  // Port front ends <-> port arbiter
  logic [NP-1:0] port_rd_valid;
  logic [NP-1:0] port_rd_ready;
  elb_req_t [NP-1:0] port_rd_req;
  logic [NP-1:0] port_wr_valid;
  logic [NP-1:0] port_wr_ready;
  elb_req_t [NP-1:0] port_wr_req;

  // Port front ends <-> data buffers
  logic [NP-1:0] wslot_req;
  logic [NP-1:0] wslot_gnt;
  logic [NP-1:0][ELB_WSLOT_W-1:0] wslot_idx;
  logic [NP-1:0] wslot_free_valid;
  logic [NP-1:0][ELB_WSLOT_W-1:0] wslot_free_idx;
  logic [NP-1:0] wd_valid;
  logic [NP-1:0] wd_ready;
  elb_wd_t [NP-1:0] wd;
  logic [NP-1:0] rob_alloc_valid;
  logic [NP-1:0] rob_alloc_ready;
  logic [NP-1:0][ELB_ID_W-1:0] rob_alloc_id;
  logic [NP-1:0][ELB_ROB_W-1:0] rob_alloc_idx;
  logic [NP-1:0] rob_out_valid;
  logic [NP-1:0] rob_out_ready;
  elb_rob_out_t [NP-1:0] rob_out;

  // Port arbiter -> transaction scheduler
  logic ins_rd_valid;
  logic ins_rd_ready;
  elb_req_t ins_rd;
  logic ins_wr_valid;
  logic ins_wr_ready;
  elb_req_t ins_wr;
  logic [ELB_ENTRY_W:0] rd_free;

  // Transaction scheduler <-> bank machines, command scheduler, data buffers, ports
  logic [NB-1:0] cand_valid;
  elb_cand_t [NB-1:0] cand;
  logic [NB-1:0] cand_next_valid;
  elb_cand_t [NB-1:0] cand_next;
  logic [NB-1:0] bank_hit;
  elb_sched_req_t row_rd;
  elb_sched_req_t col_rd;
  logic txn_drain;
  logic grp_cap_hit;
  logic fwd_valid;
  logic fwd_ready;
  elb_fwd_req_t fwd;
  logic snoop_valid;
  elb_dram_addr_t snoop_addr;
  logic txn_empty;
  elb_pkg::elb_sched_sts_t txn_sts;

  // ECC read-modify-write and write-back: RMW arming, loss and retry, merge, merge port of the
  // data buffers, write-back requester
  logic rmw_arm_valid;
  logic [ELB_WSLOT_W-1:0] rmw_arm_slot;
  logic rmw_lost_valid;
  logic [ELB_WSLOT_W-1:0] rmw_lost_slot;
  logic rmw_retry_valid;
  logic [ELB_WSLOT_W-1:0] rmw_retry_slot;
  logic rmw_done_valid;
  logic [ELB_WSLOT_W-1:0] rmw_done_slot;
  logic rmw_done_ue;
  logic mrd_valid;
  logic [ELB_WSLOT_W-1:0] mrd_slot;
  logic mrd_ready;
  logic mrd_data_valid;
  logic mrd_poison;
  logic [ELB_GRAN_BYTES-1:0] mrd_strb;
  logic [ELB_GRAN_BITS-1:0] mrd_data;
  logic mrd_perr;
  logic mwr_valid;
  logic [ELB_WSLOT_W-1:0] mwr_slot;
  logic mwr_poison;
  logic [ELB_GRAN_BYTES-1:0] mwr_strb;
  logic [ELB_GRAN_BITS-1:0] mwr_data;
  logic wb_valid;
  elb_dram_addr_t wb_addr;
  logic [ELB_PORT_W-1:0] wb_port;
  logic [ELB_WSLOT_W-1:0] wb_slot;
  logic wb_ready;
  logic wb_drop_valid;
  logic [ELB_WSLOT_W-1:0] wb_drop_slot;
  logic wb_stale;
  logic wb_lost;
  logic wb_slot_req;
  logic wb_slot_gnt;
  logic [ELB_WSLOT_W-1:0] wb_slot_idx;
  logic wb_wd_valid;
  elb_wd_t wb_wd;
  logic wb_wd_ready;
  logic wb_pend;

  // ECC patrol scrubber: scrub read port of the transaction scheduler
  logic scrub_rd_valid;
  elb_dram_addr_t scrub_rd_addr;
  logic scrub_rd_ready;
  logic scrub_done_valid;
  logic scrub_done_ce;
  logic scrub_done_ue;

  // Bank machines <-> command scheduler (index form)
  logic [NB-1:0] bank_req_valid;
  elb_bank_req_t [NB-1:0] bank_req;
  logic [NB-1:0] bank_key_real;
  logic [NB-1:0] bank_key_vic;
  logic [NB-1:0] bank_key_hp;
  logic [NB-1:0] bank_key_top;
  logic [NB-1:0][$bits(bank_req[0].ts)-1:0] bank_key_ts;
  elb_gnt_t row_gnt;
  elb_gnt_t col_gnt;
  logic [NR-1:0] rank_idle;
  logic [NR-1:0] rank_closed;
  logic row_hit_evt;
  // Idle-bank close: a timing apply waits for the quiesced state, or the power-state manager
  // asks for a quiesce; per-rank ACT block for a pending refresh
  logic apply_pending;
  logic bank_close_req;

  // Maintenance ports into the command scheduler (index by elb_pkg::elb_maint_src_e)
  logic [NM-1:0] maint_valid;
  logic [NM-1:0] maint_ready;
  logic [NM-1:0] maint_valid_sched;  // as the command scheduler sees them (safety gate)
  elb_maint_req_t [NM-1:0] maint_req;
  logic [NM-1:0][NR-1:0] maint_stop;

  // Issued commands (registered outputs of the command scheduler)
  elb_row_issue_t row_issue;
  elb_col_issue_t col_issue;

  // DFI write and read data paths
  logic wrd_req_valid;
  elb_wrd_req_t wrd_req;
  logic wrd_valid;
  elb_wrd_t wrd;
  logic enc_valid;
  elb_wrd_coded_t enc;
  logic dec_in_valid;
  elb_rd_raw_t dec_in;
  logic fill_valid;
  elb_rd_fill_t fill;
  logic ecc_rep_valid;  // a read's ECC result reported once its delivery is final
  elb_rd_fill_t ecc_rep;
  logic ecc_rd_leave;
  logic ecc_rp_drive;
  logic dfi_idle;
  logic dfi_upd_idle;  // DFI idle as the update handshakes see it (held off by an alert sequence)
  logic upd_hold;

  // Init sequencer and its training steps
  elb_pkg::elb_train_sts_t train_sts;
  logic train_rd_valid;  // an MPR read burst (data on dec_in.data)
  logic init_start;
  logic init_busy;
  logic init_done;
  logic train_done;
  logic ref_en;  // DRAM initialized (from its ZQCL): refresh obligation runs
  logic ref_hold;  // refresh starts no operation (training outside its refresh windows)
  logic ref_owed;
  logic ref_busy;
  logic ctl_reset_n;
  logic [NR-1:0] ctl_cke;

  // Power-state manager
  logic [NP-1:0] port_idle;  // AXI side held and every accepted burst answered
  logic [NP-1:0] port_busy;  // a burst unanswered or a request waiting on AW, AR or W
  logic [NR-1:0] rank_pend;  // a queued request targets the rank
  logic [NR-1:0] txn_rank_pend;  // ... of the transaction scheduler
  // Activation counting: victim refresh per bank, extra REF per rank, window time base
  elb_pkg::elb_rhm_cfg_t rhm_cfg;
  logic [NB-1:0] vic_req;
  logic [NB-1:0][CFG.row_w-1:0] vic_row;
  logic [NB-1:0] vic_done;
  logic [NR-1:0] rhm_pend;
  logic [NR-1:0] refi_tick;
  logic [NR-1:0] xref_req;
  logic [NR-1:0] xref_done;
  logic [NR-1:0] ref_due;  // refresh unit: a refresh or ZQCS is due
  logic [NR-1:0] rank_sr;  // rank in self-refresh (to the refresh unit)
  logic [NR-1:0] pwr_close_req;  // to close_req_i of the bank machines
  logic pwr_accept_hold;
  logic pwr_drain_req;
  logic pwr_quiesced;
  elb_pkg::elb_pwr_sts_t pwr_sts;

  // Fault and event pulses from the units
  logic [NP-1:0] flt_decerr;
  logic [NP-1:0] flt_fw;
  logic [NP-1:0] flt_port_perr;
  logic [NP-1:0] flt_rd_timeout;
  logic flt_wr_timeout;
  logic flt_dbuf_perr;
  logic flt_ecc_ce;
  logic flt_ecc_ue;
  logic flt_init;
  logic flt_ref_deadline;
  logic [NP-1:0] evt_rd_gran;

  // Safety monitor: fault sources, commands into the DFI interface, releases, stop
  logic [elb_pkg::ELB_NUM_FAULTS-1:0][elb_pkg::ELB_FLT_SRC-1:0] flt_src;
  elb_row_issue_t row_issue_dfi;
  elb_col_issue_t col_issue_dfi;
  logic [NPH-1:0] par_inv;
  logic [5:0] rd_discard;
  logic rd_flush;
  logic rd_pop;
  logic wslot_rel_valid;
  logic [ELB_WSLOT_W-1:0] wslot_rel_idx;
  logic rd_rel_valid;
  logic [ELB_PORT_W-1:0] rd_rel_port;
  logic [ELB_ROB_W-1:0] rd_rel_idx;
  logic rd_rel_err;
  logic safety_stop;
  logic pwr_wake;  // the safety unit's alert sequence runs: the power unit wakes every rank,
                   // the refresh unit starts only urgent refreshes
  logic pwr_awake;  // every rank active, no power command requested
  logic alert_active;  // the safety monitor's CA parity alert sequence runs
  logic init_training;  // the init unit trains
  elb_pkg::elb_safety_sts_t safety_sts;
  logic ecc_inj_arm;
  logic ecc_inj_done;
  logic bist_start;
  logic bist_done;
  logic bist_fail;
  logic [7:0] bist_step;
  logic flt_bist;
  logic [1:0] dbuf_perr_src;
  logic [1:0] par_inv_arm;
  logic par_inv_done;
  logic [NP-1:0][elb_pkg::ELB_AFIFO_NUM-1:0] afifo_inv_arm;
  logic [NP-1:0] afifo_inv_done;

  // Statistics events of the port front ends (statistics counters in the register block)
  logic [NP-1:0][$clog2(CFG.axi_fifo_depth):0] st_ar;
  logic [NP-1:0] st_flush;
  logic [NP-1:0] st_alloc_first;
  logic [NP-1:0] st_derr_first;
  logic [NP-1:0] st_rd;
  logic [NP-1:0] st_wr;
  logic [NP-1:0][elb_pkg::stat_bytes_w(CFG)-1:0] st_rd_bytes;
  logic [NP-1:0][elb_pkg::stat_bytes_w(CFG)-1:0] st_wr_bytes;

  // ------------------------------------------------------------------------------------------
  // Register block (APB4 in pclk, register file in core_clk)
  // ------------------------------------------------------------------------------------------
  elb_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk           (pclk),
      .presetn        (presetn),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .clk            (core_clk),
      .rst_n          (rst_n),
      .test_mode_i    (test_mode),
      .csr_o          (csr),
      .fw_o           (fw_cfg),
      .rhm_o          (rhm_cfg),
      .init_start_o   (init_start),
      .init_busy_i    (init_busy),
      .init_done_i    (init_done),
      .train_done_i   (train_done),
      .quiesced_i     (pwr_quiesced),
      .apply_pending_o(apply_pending),
      .evt_i          (evt),
      .sts_i          (sts),
      .cnt_clr_o      (cnt_clr),
      .irq_o          (irq)
  );

  // Unit status into the register block; a unit drives its own part.
  assign sts.fw = fw_sts;
  assign sts.sched = txn_sts;
  assign sts.pwr = pwr_sts;
  assign sts.safety = safety_sts;
  assign sts.train = train_sts;

  // Events and fault pulses gathered for the counters and fault status.
  always_comb begin
    evt = '0;
    evt.rd_gran[NP-1:0] = evt_rd_gran;
    evt.wr_gran[NP-1:0] = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (col_issue.valid && col_issue.req.write && (col_issue.req.src == elb_pkg::ELB_SRC_PORT)
          && (col_issue.req.port == ELB_PORT_W'(p))) begin
        evt.wr_gran[p] = 1'b1;
      end
    end
    evt.row_hit = row_hit_evt;
    evt.grp_cap_hit = grp_cap_hit;
    evt.row_miss = row_issue.valid && (row_issue.cmd == elb_pkg::ELB_CMD_ACT) && !row_issue.maint
                && !row_issue.vic;
    // Statistics counters: port front-end events and the issued command stream
    for (int unsigned p = 0; p < NP; p++) begin
      evt.st_ar[p] = elb_pkg::ELB_STAT_AR_W'(st_ar[p]);
      evt.st_flush[p] = st_flush[p];
      evt.st_alloc[p] = rob_alloc_valid[p] && rob_alloc_ready[p];
      evt.st_alloc_first[p] = st_alloc_first[p];
      evt.st_alloc_idx[p] = elb_pkg::ELB_STAT_IDX_W'(rob_alloc_idx[p]);
      evt.st_derr_first[p] = st_derr_first[p];
      evt.st_rout[p] = rob_out_valid[p];
      evt.st_rout_fire[p] = rob_out_valid[p] && rob_out_ready[p];
      evt.st_rout_idx[p] = elb_pkg::ELB_STAT_IDX_W'(rob_out[p].idx);
      evt.st_rd[p] = st_rd[p];
      evt.st_rd_bytes[p] = elb_pkg::ELB_STAT_BYTES_W'(st_rd_bytes[p]);
      evt.st_wr[p] = st_wr[p];
      evt.st_wr_bytes[p] = elb_pkg::ELB_STAT_BYTES_W'(st_wr_bytes[p]);
    end
    evt.st_col = col_issue.valid;
    evt.st_col_port = $bits(evt.st_col_port)'(col_issue.req.port);
    evt.st_col_bank = $bits(evt.st_col_bank)
        '({col_issue.req.addr.rank, col_issue.req.addr.bg, col_issue.req.addr.ba});
    evt.st_act = row_issue.valid && (row_issue.cmd == elb_pkg::ELB_CMD_ACT) && !row_issue.vic;
    evt.st_pre = row_issue.valid && (row_issue.cmd == elb_pkg::ELB_CMD_PRE) && !row_issue.vic;
    evt.st_row_bank = $bits(evt.st_row_bank)'(row_issue.bank);
  end

  // ------------------------------------------------------------------------------------------
  // Init sequencer: power-up, MRS, ZQCL, ECC self-test, training (write leveling, read gate,
  // read data eye against the PHY's delay taps)
  // ------------------------------------------------------------------------------------------
  elb_init #(
      .CFG        (CFG),
      .maint_req_t(elb_maint_req_t)
  ) u_init (
      .clk                (core_clk),
      .rst_n              (rst_n),
      .csr_i              (csr),
      .start_i            (init_start),
      .busy_o             (init_busy),
      .done_o             (init_done),
      .train_done_o       (train_done),
      .ref_en_o           (ref_en),
      .ref_hold_o         (ref_hold),
      .ref_owed_i         (ref_owed),
      .ref_busy_i         (ref_busy),
      .dfi_init_start_o   (dfi_init_start),
      .dfi_init_complete_i(dfi_init_complete),
      .ctl_reset_n_o      (ctl_reset_n),
      .ctl_cke_o          (ctl_cke),
      .maint_valid_o      (maint_valid[elb_pkg::ELB_MAINT_INIT]),
      .maint_o            (maint_req[elb_pkg::ELB_MAINT_INIT]),
      .maint_ready_i      (maint_ready[elb_pkg::ELB_MAINT_INIT]),
      .maint_stop_o       (maint_stop[elb_pkg::ELB_MAINT_INIT]),
      .rank_closed_i      (rank_closed),
      .bist_start_o       (bist_start),
      .bist_done_i        (bist_done),
      .bist_fail_i        (bist_fail),
      .flt_init_o         (flt_init),
      .alert_i            (alert_active),
      .safety_stop_i      (safety_stop),
      .training_o         (init_training),
      .dfi_wrlvl_en_o     (dfi_wrlvl_en),
      .dfi_wrlvl_strobe_o (dfi_wrlvl_strobe),
      .dfi_wrlvl_resp_i   (dfi_wrlvl_resp),
      .dfi_rdlvl_gate_en_o(dfi_rdlvl_gate_en),
      .dfi_rdlvl_en_o     (dfi_rdlvl_en),
      .phy_wrlvl_delay_o  (phy_wrlvl_delay),
      .phy_rdgate_delay_o (phy_rdgate_delay),
      .phy_rdeye_delay_o  (phy_rdeye_delay),
      .train_rd_valid_i   (train_rd_valid),
      .train_rd_data_i    (dec_in.data),
      .train_sts_o        (train_sts)
  );

  // ------------------------------------------------------------------------------------------
  // Refresh, ZQCS and DFI update windows
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] ref_stop;
  logic [NR-1:0] ref_act_block;
  logic ref_drain_req;
  logic [NR-1:0] ref_back;  // REFs handed back by the safety monitor (not done by the device)

  elb_refresh #(
      .CFG        (CFG),
      .maint_req_t(elb_maint_req_t),
      .col_issue_t(elb_col_issue_t)
  ) u_refresh (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .init_done_i       (init_done),
      .ref_en_i          (ref_en),
      .ref_hold_i        (ref_hold),
      .ref_owed_o        (ref_owed),
      .ref_busy_o        (ref_busy),
      .cnt_clr_i         (cnt_clr),
      .maint_valid_o     (maint_valid[elb_pkg::ELB_MAINT_REFRESH]),
      .maint_o           (maint_req[elb_pkg::ELB_MAINT_REFRESH]),
      .maint_ready_i     (maint_ready[elb_pkg::ELB_MAINT_REFRESH]),
      .maint_stop_o      (ref_stop),
      .act_block_o       (ref_act_block),
      .rank_idle_i       (rank_closed),
      .txn_empty_i       (txn_empty),
      .col_issue_i       (col_issue),
      .dfi_idle_i        (dfi_upd_idle),
      .drain_run_i       (txn_drain),
      .drain_req_o       (ref_drain_req),
      .rank_sr_i         (rank_sr),
      .ref_back_i        (ref_back),
      .seq_i             (pwr_wake),
      .ref_due_o         (ref_due),
      .flt_ref_deadline_o(flt_ref_deadline),
      .dfi_ctrlupd_req   (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack   (dfi_ctrlupd_ack),
      .dfi_phyupd_req    (dfi_phyupd_req),
      .dfi_phyupd_ack    (dfi_phyupd_ack),
      .sts_o             (sts.refresh),
      .refi_tick_o       (refi_tick),
      .xref_req_i        (xref_req),
      .xref_done_o       (xref_done)
  );

  assign maint_stop[elb_pkg::ELB_MAINT_REFRESH] = ref_stop;

  // ------------------------------------------------------------------------------------------
  // Power-state manager (power-down, self-refresh, DFI low power, Q-channel quiesce)
  // ------------------------------------------------------------------------------------------
  elb_power #(
      .CFG        (CFG),
      .maint_req_t(elb_maint_req_t)
  ) u_power (
      .clk                 (core_clk),
      .rst_n               (rst_n),
      .csr_i               (csr),
      .cnt_clr_i           (cnt_clr),
      .sts_o               (pwr_sts),
      .init_done_i         (init_done),
      .init_busy_i         (init_busy),
      .safety_stop_i       (safety_stop),
      .seq_wake_i          (pwr_wake),
      .awake_o             (pwr_awake),
      .maint_valid_o       (maint_valid[elb_pkg::ELB_MAINT_POWER]),
      .maint_o             (maint_req[elb_pkg::ELB_MAINT_POWER]),
      .maint_ready_i       (maint_ready[elb_pkg::ELB_MAINT_POWER]),
      .maint_stop_o        (maint_stop[elb_pkg::ELB_MAINT_POWER]),
      .close_req_o         (pwr_close_req),
      .rank_idle_i         (rank_idle),
      .rank_pend_i         (rank_pend),
      .txn_empty_i         (txn_empty),
      .dfi_idle_i          (dfi_idle),
      .drain_req_o         (pwr_drain_req),
      .ref_due_i           (ref_due),
      .rank_sr_o           (rank_sr),
      .port_idle_i         (port_idle),
      .port_busy_i         (port_busy),
      .accept_hold_o       (pwr_accept_hold),
      .quiesced_o          (pwr_quiesced),
      .dfi_lp_ctrl_req     (dfi_lp_ctrl_req),
      .dfi_lp_data_req     (dfi_lp_data_req),
      .dfi_lp_wakeup       (dfi_lp_wakeup),
      .dfi_lp_ack          (dfi_lp_ack),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .qreq_n              (qreq_n),
      .qaccept_n           (qaccept_n),
      .qdeny               (qdeny),
      .qactive             (qactive)
  );

  // ------------------------------------------------------------------------------------------
  // Port front ends
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port
    elb_port #(
        .CFG        (CFG),
        .PORT_IDX   (p),
        .req_t      (elb_req_t),
        .wd_t       (elb_wd_t),
        .rob_out_t  (elb_rob_out_t),
        .dram_addr_t(elb_dram_addr_t)
    ) u_port (
        .aclk              (aclk[p]),
        .aresetn           (aresetn[p]),
        .s_axi_awid        (s_axi_awid[p]),
        .s_axi_awaddr      (s_axi_awaddr[p]),
        .s_axi_awlen       (s_axi_awlen[p]),
        .s_axi_awsize      (s_axi_awsize[p]),
        .s_axi_awburst     (s_axi_awburst[p]),
        .s_axi_awlock      (s_axi_awlock[p]),
        .s_axi_awcache     (s_axi_awcache[p]),
        .s_axi_awprot      (s_axi_awprot[p]),
        .s_axi_awqos       (s_axi_awqos[p]),
        .s_axi_awvalid     (s_axi_awvalid[p]),
        .s_axi_awready     (s_axi_awready[p]),
        .s_axi_wdata       (s_axi_wdata[p]),
        .s_axi_wstrb       (s_axi_wstrb[p]),
        .s_axi_wlast       (s_axi_wlast[p]),
        .s_axi_wvalid      (s_axi_wvalid[p]),
        .s_axi_wready      (s_axi_wready[p]),
        .s_axi_bid         (s_axi_bid[p]),
        .s_axi_bresp       (s_axi_bresp[p]),
        .s_axi_bvalid      (s_axi_bvalid[p]),
        .s_axi_bready      (s_axi_bready[p]),
        .s_axi_arid        (s_axi_arid[p]),
        .s_axi_araddr      (s_axi_araddr[p]),
        .s_axi_arlen       (s_axi_arlen[p]),
        .s_axi_arsize      (s_axi_arsize[p]),
        .s_axi_arburst     (s_axi_arburst[p]),
        .s_axi_arlock      (s_axi_arlock[p]),
        .s_axi_arcache     (s_axi_arcache[p]),
        .s_axi_arprot      (s_axi_arprot[p]),
        .s_axi_arqos       (s_axi_arqos[p]),
        .s_axi_arvalid     (s_axi_arvalid[p]),
        .s_axi_arready     (s_axi_arready[p]),
        .s_axi_rid         (s_axi_rid[p]),
        .s_axi_rdata       (s_axi_rdata[p]),
        .s_axi_rresp       (s_axi_rresp[p]),
        .s_axi_rlast       (s_axi_rlast[p]),
        .s_axi_rvalid      (s_axi_rvalid[p]),
        .s_axi_rready      (s_axi_rready[p]),
        .clk               (core_clk),
        .rst_n             (rst_n),
        .test_mode_i       (test_mode),
        .csr_i             (csr),
        .fw_i              (fw_cfg),
        .rd_req_valid_o    (port_rd_valid[p]),
        .rd_req_o          (port_rd_req[p]),
        .rd_req_ready_i    (port_rd_ready[p]),
        .wr_req_valid_o    (port_wr_valid[p]),
        .wr_req_o          (port_wr_req[p]),
        .wr_req_ready_i    (port_wr_ready[p]),
        .wr_lock_o         (port_wr_lock[p]),
        .wslot_req_o       (wslot_req[p]),
        .wslot_gnt_i       (wslot_gnt[p]),
        .wslot_idx_i       (wslot_idx[p]),
        .wslot_free_valid_o(wslot_free_valid[p]),
        .wslot_free_idx_o  (wslot_free_idx[p]),
        .wd_valid_o        (wd_valid[p]),
        .wd_o              (wd[p]),
        .wd_ready_i        (wd_ready[p]),
        .rob_alloc_valid_o (rob_alloc_valid[p]),
        .rob_alloc_id_o    (rob_alloc_id[p]),
        .rob_alloc_ready_i (rob_alloc_ready[p]),
        .rob_alloc_idx_i   (rob_alloc_idx[p]),
        .rob_out_valid_i   (rob_out_valid[p]),
        .rob_out_i         (rob_out[p]),
        .rob_out_ready_o   (rob_out_ready[p]),
        .snoop_valid_i     (snoop_valid),
        .snoop_addr_i      (snoop_addr),
        .flt_decerr_o      (flt_decerr[p]),
        .flt_fw_o          (flt_fw[p]),
        .fw_evt_o          (fw_evt[p]),
        .accept_hold_i     (pwr_accept_hold),
        .port_idle_o       (port_idle[p]),
        .port_busy_o       (port_busy[p]),
        .flt_perr_o        (flt_port_perr[p]),
        .afifo_inv_arm_i   (afifo_inv_arm[p]),
        .afifo_inv_done_o  (afifo_inv_done[p]),
        .st_ar_o           (st_ar[p]),
        .st_flush_o        (st_flush[p]),
        .st_alloc_first_o  (st_alloc_first[p]),
        .st_derr_first_o   (st_derr_first[p]),
        .st_rd_o           (st_rd[p]),
        .st_wr_o           (st_wr[p]),
        .st_rd_bytes_o     (st_rd_bytes[p]),
        .st_wr_bytes_o     (st_wr_bytes[p])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Port arbiter with minimum-bandwidth regulators, and the interference monitor
  // ------------------------------------------------------------------------------------------
  logic [NP-1:0] port_wr_lock;
  logic [NP-1:0] qos_boost;
  logic [NP-1:0][CFG.cnt_w-1:0] qos_rd_reg_cnt;
  logic [NP-1:0][CFG.cnt_w-1:0] qos_wr_reg_cnt;
  logic [NP-1:0][elb_pkg::ELB_INTF_CNT_W-1:0] qos_alone;
  logic [NP-1:0][elb_pkg::ELB_INTF_CNT_W-1:0] qos_shared;
  logic [NP-1:0][elb_pkg::ELB_INTF_CNT_W-1:0] qos_gap;
  logic qos_irq;

  elb_port_arb #(
      .CFG  (CFG),
      .req_t(elb_req_t)
  ) u_port_arb (
      .clk           (core_clk),
      .rst_n         (rst_n),
      .csr_i         (csr),
      .cnt_clr_i     (cnt_clr),
      .rd_req_valid_i(port_rd_valid),
      .rd_req_i      (port_rd_req),
      .rd_req_ready_o(port_rd_ready),
      .wr_req_valid_i(port_wr_valid),
      .wr_req_i      (port_wr_req),
      .wr_req_ready_o(port_wr_ready),
      .wr_lock_i     (port_wr_lock),
      .boost_i       (qos_boost),
      .rd_free_i     (rd_free),
      .ins_rd_valid_o(ins_rd_valid),
      .ins_rd_o      (ins_rd),
      .ins_rd_ready_i(ins_rd_ready),
      .ins_wr_valid_o(ins_wr_valid),
      .ins_wr_o      (ins_wr),
      .ins_wr_ready_i(ins_wr_ready),
      .rd_reg_cnt_o  (qos_rd_reg_cnt),
      .wr_reg_cnt_o  (qos_wr_reg_cnt)
  );

  elb_intf_mon #(
      .CFG  (CFG),
      .req_t(elb_req_t)
  ) u_intf_mon (
      .clk        (core_clk),
      .rst_n      (rst_n),
      .csr_i      (csr),
      .rd_valid_i (ins_rd_valid && ins_rd_ready),
      .rd_req_i   (ins_rd),
      .wr_valid_i (ins_wr_valid && ins_wr_ready),
      .wr_req_i   (ins_wr),
      .col_valid_i(col_issue.valid),
      .col_port_i (col_issue.req.port),
      .row_hit_i  (row_hit_evt),
      .boost_o    (qos_boost),
      .alone_o    (qos_alone),
      .shared_o   (qos_shared),
      .gap_o      (qos_gap),
      .irq_o      (qos_irq)
  );

  // QoS status into the register block (ports above NP read 0).
  elb_pkg::elb_qos_sts_t qos_sts;

  always_comb begin
    qos_sts = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      qos_sts.reg_cnt[0][p] = 32'(qos_rd_reg_cnt[p]);
      qos_sts.reg_cnt[1][p] = 32'(qos_wr_reg_cnt[p]);
      qos_sts.alone[p] = qos_alone[p];
      qos_sts.shared[p] = qos_shared[p];
      qos_sts.gap[p] = qos_gap[p];
    end
    qos_sts.boost[NP-1:0] = qos_boost;
    qos_sts.irq = qos_irq;
  end

  assign sts.qos = qos_sts;

  // ------------------------------------------------------------------------------------------
  // Transaction scheduler (first level)
  // ------------------------------------------------------------------------------------------
  elb_txn_sched #(
      .CFG        (CFG),
      .req_t      (elb_req_t),
      .sched_req_t(elb_sched_req_t),
      .cand_t     (elb_cand_t),
      .gnt_t      (elb_gnt_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .fwd_req_t  (elb_fwd_req_t),
      .dram_addr_t(elb_dram_addr_t),
      .rd_fill_t  (elb_rd_fill_t)
  ) u_txn_sched (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .ins_rd_valid_i    (ins_rd_valid),
      .ins_rd_i          (ins_rd),
      .ins_rd_ready_o    (ins_rd_ready),
      .ins_wr_valid_i    (ins_wr_valid),
      .ins_wr_i          (ins_wr),
      .ins_wr_ready_o    (ins_wr_ready),
      .rd_free_o         (rd_free),
      .cand_valid_o      (cand_valid),
      .cand_o            (cand),
      .cand_next_valid_o (cand_next_valid),
      .cand_next_o       (cand_next),
      .bank_hit_o        (bank_hit),
      .row_rd_i          (row_gnt),
      .row_rd_o          (row_rd),
      .col_rd_i          (col_gnt),
      .col_rd_o          (col_rd),
      .row_issue_i       (row_issue),
      .col_issue_i       (col_issue),
      .fwd_valid_o       (fwd_valid),
      .fwd_o             (fwd),
      .fwd_ready_i       (fwd_ready),
      .snoop_valid_o     (snoop_valid),
      .snoop_addr_o      (snoop_addr),
      .drain_req_i       (ref_drain_req || pwr_drain_req),
      .drain_o           (txn_drain),
      .rank_pend_o       (txn_rank_pend),
      .empty_o           (txn_empty),
      .cap_hit_o         (grp_cap_hit),
      .sts_o             (txn_sts),
      .flt_wr_timeout_o  (flt_wr_timeout),
      .cnt_clr_i         (cnt_clr),
      .scrub_rd_valid_i  (scrub_rd_valid),
      .scrub_rd_addr_i   (scrub_rd_addr),
      .scrub_rd_ready_o  (scrub_rd_ready),
      .scrub_done_valid_o(scrub_done_valid),
      .scrub_done_ce_o   (scrub_done_ce),
      .scrub_done_ue_o   (scrub_done_ue),
      .fill_valid_i      (ecc_rep_valid),
      .fill_i            (ecc_rep),
      .rmw_arm_valid_o   (rmw_arm_valid),
      .rmw_arm_slot_o    (rmw_arm_slot),
      .rmw_done_valid_i  (rmw_done_valid),
      .rmw_done_slot_i   (rmw_done_slot),
      .rmw_done_ue_i     (rmw_done_ue),
      .rmw_retry_valid_i (rmw_retry_valid),
      .rmw_retry_slot_i  (rmw_retry_slot),
      .wb_valid_i        (wb_valid),
      .wb_addr_i         (wb_addr),
      .wb_port_i         (wb_port),
      .wb_slot_i         (wb_slot),
      .wb_stale_i        (wb_stale),
      .wb_ready_o        (wb_ready),
      .wb_drop_valid_o   (wb_drop_valid),
      .wb_drop_slot_o    (wb_drop_slot),
      .wb_lost_i         (wb_lost),
      .wb_pend_i         (wb_pend),
      .rmw_sts_o         (sts.rmw)
  );

  // ------------------------------------------------------------------------------------------
  // Bank machines
  // ------------------------------------------------------------------------------------------
  // Idle banks close for a pending timing apply or for a power-state request of any rank.
  assign bank_close_req = apply_pending || (|pwr_close_req);

  // The candidate's row-hit bit follows an issued row command one cycle after the issue cycle
  // (doc/units/txn.rst), and bank_hit one cycle later: HIT_LAG = issue (2) + 2 cycles.
  elb_bank_ctrl #(
      .CFG        (CFG),
      .cand_t     (elb_cand_t),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .row_issue_t(elb_row_issue_t),
      .HIT_LAG    (4),
      .AGE_W      ($bits(bank_req[0].ts))
  ) u_bank_ctrl (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .csr_i            (csr),
      .cand_valid_i     (cand_valid),
      .cand_i           (cand),
      .cand_next_valid_i(cand_next_valid),
      .cand_next_i      (cand_next),
      .bank_hit_i       (bank_hit),
      .close_req_i      (bank_close_req),
      .bank_req_valid_o (bank_req_valid),
      .bank_req_o       (bank_req),
      .key_real_o       (bank_key_real),
      .key_vic_o        (bank_key_vic),
      .key_hp_o         (bank_key_hp),
      .key_top_o        (bank_key_top),
      .key_ts_o         (bank_key_ts),
      .row_gnt_i        (row_gnt),
      .col_gnt_i        (col_gnt),
      .row_issue_i      (row_issue),
      .rank_idle_o      (rank_idle),
      .rank_closed_o    (rank_closed),
      .row_hit_o        (row_hit_evt),
      .vic_req_i        (vic_req),
      .vic_done_o       (vic_done)
  );

  // ------------------------------------------------------------------------------------------
  // Activation counting against row hammer: watches the issued ACTs, asks the bank machines
  // for victim refreshes and the refresh unit for extra REFs. The ACTs are taken behind the
  // safety monitor's command mux (row_issue_dfi), so that the ACTs of a CA parity replay, which
  // the command scheduler never issues, count like every other ACT on the pins.
  // ------------------------------------------------------------------------------------------
  elb_rhm #(
      .CFG        (CFG),
      .row_issue_t(elb_row_issue_t)
  ) u_rhm (
      .clk            (core_clk),
      .rst_n          (rst_n),
      .rhm_i          (rhm_cfg),
      .csr_i          (csr),
      .cnt_clr_i      (cnt_clr),
      .init_start_i   (init_start),
      .row_issue_i    (row_issue_dfi),
      .refi_tick_i    (refi_tick),
      .xref_req_o     (xref_req),
      .xref_done_i    (xref_done),
      .replay_active_i(safety_sts.replay_active),
      .vic_req_o      (vic_req),
      .vic_row_o      (vic_row),
      .vic_done_i     (vic_done),
      .pend_o         (rhm_pend),
      .sts_o          (sts.rhm)
  );

  // A queued or running mitigation keeps its rank awake like a queued request.
  assign rank_pend = txn_rank_pend | rhm_pend;

  // ------------------------------------------------------------------------------------------
  // Command scheduler (second level)
  // ------------------------------------------------------------------------------------------
  elb_cmd_sched #(
      .CFG        (CFG),
      .bank_req_t (elb_bank_req_t),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .maint_req_t(elb_maint_req_t),
      .AGE_W      ($bits(bank_req[0].ts))
  ) u_cmd_sched (
      .clk             (core_clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .bank_req_valid_i(bank_req_valid),
      .bank_req_i      (bank_req),
      .key_real_i      (bank_key_real),
      .key_vic_i       (bank_key_vic),
      .key_hp_i        (bank_key_hp),
      .key_top_i       (bank_key_top),
      .key_ts_i        (bank_key_ts),
      .act_block_i     (ref_act_block),
      .row_gnt_o       (row_gnt),
      .col_gnt_o       (col_gnt),
      .row_rd_i        (row_rd),
      .col_rd_i        (col_rd),
      .vic_row_i       (vic_row),
      .maint_valid_i   (maint_valid_sched),
      .maint_i         (maint_req),
      .maint_ready_o   (maint_ready),
      .maint_stop_i    (maint_stop),
      .row_issue_o     (row_issue),
      .col_issue_o     (col_issue)
  );

  // ------------------------------------------------------------------------------------------
  // DFI interface
  // ------------------------------------------------------------------------------------------
  elb_dfi_if #(
      .CFG        (CFG),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t),
      .wrd_req_t  (elb_wrd_req_t),
      .wrd_coded_t(elb_wrd_coded_t),
      .rd_raw_t   (elb_rd_raw_t)
  ) u_dfi_if (
      .clk             (core_clk),
      .rst_n           (rst_n),
      .csr_i           (csr),
      .row_issue_i     (row_issue_dfi),
      .col_issue_i     (col_issue_dfi),
      .ctl_reset_n_i   (ctl_reset_n),
      .ctl_cke_i       (ctl_cke),
      .par_inv_i       (par_inv),
      .rd_discard_i    (rd_discard),
      .rd_flush_i      (rd_flush),
      .rd_pop_o        (rd_pop),
      .upd_hold_i      (upd_hold),
      .wrd_req_valid_o (wrd_req_valid),
      .wrd_req_o       (wrd_req),
      .enc_valid_i     (enc_valid),
      .enc_i           (enc),
      .dec_valid_o     (dec_in_valid),
      .dec_o           (dec_in),
      .train_valid_o   (train_rd_valid),
      .idle_o          (dfi_idle),
      .upd_idle_o      (dfi_upd_idle),
      .sts_o           (sts.dfi),
      .dfi_address     (dfi_address),
      .dfi_bank        (dfi_bank),
      .dfi_bg          (dfi_bg),
      .dfi_act_n       (dfi_act_n),
      .dfi_ras_n       (dfi_ras_n),
      .dfi_cas_n       (dfi_cas_n),
      .dfi_we_n        (dfi_we_n),
      .dfi_cs_n        (dfi_cs_n),
      .dfi_cke         (dfi_cke),
      .dfi_odt         (dfi_odt),
      .dfi_reset_n     (dfi_reset_n),
      .dfi_parity_in   (dfi_parity_in),
      .dfi_wrdata      (dfi_wrdata),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_wrdata_mask (dfi_wrdata_mask),
      .dfi_rddata_en   (dfi_rddata_en),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid)
  );

  // ------------------------------------------------------------------------------------------
  // Data buffers (write data SRAM, return buffers) and ECC datapath
  // ------------------------------------------------------------------------------------------
  elb_dbuf #(
      .CFG      (CFG),
      .wd_t     (elb_wd_t),
      .wrd_req_t(elb_wrd_req_t),
      .wrd_t    (elb_wrd_t),
      .rd_fill_t(elb_rd_fill_t),
      .rob_out_t(elb_rob_out_t),
      .fwd_req_t(elb_fwd_req_t)
  ) u_dbuf (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .wslot_req_i       (wslot_req),
      .wslot_gnt_o       (wslot_gnt),
      .wslot_idx_o       (wslot_idx),
      .wslot_free_valid_i(wslot_free_valid),
      .wslot_free_idx_i  (wslot_free_idx),
      .wslot_rel_valid_i (wslot_rel_valid),
      .wslot_rel_idx_i   (wslot_rel_idx),
      .rd_rel_valid_i    (rd_rel_valid),
      .rd_rel_port_i     (rd_rel_port),
      .rd_rel_idx_i      (rd_rel_idx),
      .rd_rel_err_i      (rd_rel_err),
      .wd_valid_i        (wd_valid),
      .wd_i              (wd),
      .wd_ready_o        (wd_ready),
      .wrd_req_valid_i   (wrd_req_valid),
      .wrd_req_i         (wrd_req),
      .wrd_valid_o       (wrd_valid),
      .wrd_o             (wrd),
      .fwd_valid_i       (fwd_valid),
      .fwd_i             (fwd),
      .fwd_ready_o       (fwd_ready),
      .fill_valid_i      (fill_valid),
      .fill_i            (fill),
      .rob_alloc_valid_i (rob_alloc_valid),
      .rob_alloc_id_i    (rob_alloc_id),
      .rob_alloc_ready_o (rob_alloc_ready),
      .rob_alloc_idx_o   (rob_alloc_idx),
      .rob_out_valid_o   (rob_out_valid),
      .rob_out_o         (rob_out),
      .rob_out_ready_i   (rob_out_ready),
      .evt_rd_gran_o     (evt_rd_gran),
      .flt_rd_timeout_o  (flt_rd_timeout),
      .flt_perr_o        (flt_dbuf_perr),
      .perr_src_o        (dbuf_perr_src),
      .par_inv_arm_i     (par_inv_arm),
      .par_inv_done_o    (par_inv_done),
      .mrd_valid_i       (mrd_valid),
      .mrd_slot_i        (mrd_slot),
      .mrd_ready_o       (mrd_ready),
      .mrd_data_valid_o  (mrd_data_valid),
      .mrd_poison_o      (mrd_poison),
      .mrd_strb_o        (mrd_strb),
      .mrd_data_o        (mrd_data),
      .mrd_perr_o        (mrd_perr),
      .mwr_valid_i       (mwr_valid),
      .mwr_slot_i        (mwr_slot),
      .mwr_poison_i      (mwr_poison),
      .mwr_strb_i        (mwr_strb),
      .mwr_data_i        (mwr_data),
      .wb_slot_req_i     (wb_slot_req),
      .wb_slot_gnt_o     (wb_slot_gnt),
      .wb_slot_idx_o     (wb_slot_idx),
      .wb_wd_valid_i     (wb_wd_valid),
      .wb_wd_i           (wb_wd),
      .wb_wd_ready_o     (wb_wd_ready),
      .wb_free_valid_i   (wb_drop_valid),
      .wb_free_idx_i     (wb_drop_slot)
  );

  elb_ecc #(
      .CFG        (CFG),
      .wrd_t      (elb_wrd_t),
      .wrd_coded_t(elb_wrd_coded_t),
      .rd_raw_t   (elb_rd_raw_t),
      .rd_fill_t  (elb_rd_fill_t),
      .col_issue_t(elb_col_issue_t),
      .wd_t       (elb_wd_t),
      .dram_addr_t(elb_dram_addr_t)
  ) u_ecc (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .csr_i            (csr),
      .enc_valid_i      (wrd_valid),
      .enc_i            (wrd),
      .enc_valid_o      (enc_valid),
      .enc_o            (enc),
      .dec_valid_i      (dec_in_valid),
      .dec_i            (dec_in),
      .dec_valid_o      (fill_valid),
      .dec_o            (fill),
      .ecc_log_o        (ecc_log),
      .flt_ce_o         (flt_ecc_ce),
      .flt_ue_o         (flt_ecc_ue),
      .rep_valid_o      (ecc_rep_valid),
      .rep_o            (ecc_rep),
      .rd_leave_i       (ecc_rd_leave),
      .rp_drive_i       (ecc_rp_drive),
      .rp_active_i      (alert_active),
      .safety_stop_i    (safety_stop),
      .init_start_i     (init_start),
      .inj_arm_i        (ecc_inj_arm),
      .inj_done_o       (ecc_inj_done),
      .bist_start_i     (bist_start),
      .bist_done_o      (bist_done),
      .bist_fail_o      (bist_fail),
      .bist_step_o      (bist_step),
      .flt_bist_o       (flt_bist),
      .rmw_arm_valid_i  (rmw_arm_valid),
      .rmw_arm_slot_i   (rmw_arm_slot),
      .rmw_lost_valid_i (rmw_lost_valid),
      .rmw_lost_slot_i  (rmw_lost_slot),
      .rmw_retry_valid_o(rmw_retry_valid),
      .rmw_retry_slot_o (rmw_retry_slot),
      .mrd_valid_o      (mrd_valid),
      .mrd_slot_o       (mrd_slot),
      .mrd_ready_i      (mrd_ready),
      .mrd_data_valid_i (mrd_data_valid),
      .mrd_poison_i     (mrd_poison),
      .mrd_strb_i       (mrd_strb),
      .mrd_data_i       (mrd_data),
      .mrd_perr_i       (mrd_perr),
      .mwr_valid_o      (mwr_valid),
      .mwr_slot_o       (mwr_slot),
      .mwr_poison_o     (mwr_poison),
      .mwr_strb_o       (mwr_strb),
      .mwr_data_o       (mwr_data),
      .rmw_done_valid_o (rmw_done_valid),
      .rmw_done_slot_o  (rmw_done_slot),
      .rmw_done_ue_o    (rmw_done_ue),
      .col_issue_i      (col_issue_dfi),
      .rd_pop_i         (rd_pop),
      .rd_flush_i       (rd_flush),
      .wb_slot_req_o    (wb_slot_req),
      .wb_slot_gnt_i    (wb_slot_gnt),
      .wb_slot_idx_i    (wb_slot_idx),
      .wb_wd_valid_o    (wb_wd_valid),
      .wb_wd_o          (wb_wd),
      .wb_wd_ready_i    (wb_wd_ready),
      .wb_valid_o       (wb_valid),
      .wb_addr_o        (wb_addr),
      .wb_port_o        (wb_port),
      .wb_slot_o        (wb_slot),
      .wb_stale_o       (wb_stale),
      .wb_ready_i       (wb_ready),
      .wb_lost_o        (wb_lost),
      .wb_pend_o        (wb_pend)
  );

  // ------------------------------------------------------------------------------------------
  // ECC patrol scrubber and error log
  // ------------------------------------------------------------------------------------------
  // The scrubber offers no new read until the controller is initialized, nor while a quiesce
  // or a timing apply waits for the channel to drain, nor after a safety stop; an init start
  // restarts its walk. A scrub read released with its data lost at an uncorrectable stop leaves
  // its reads in flight (scrub_lost); one still queued in the read pool keeps its entry and
  // issues after the new init. Its reads go through the scrub port of the transaction
  // scheduler (lowest-priority read-pool insertion, decode results in issue order).
  logic scrub_hold;
  logic scrub_pass;
  logic scrub_lost;
  elb_pkg::elb_scrub_walk_t scrub_walk_sts;
  elb_pkg::elb_ecc_log_sts_t ecc_log_sts;

  assign scrub_hold = !init_done || init_busy || pwr_accept_hold || apply_pending || safety_stop;

  elb_ecc_scrub #(
      .CFG        (CFG),
      .dram_addr_t(elb_dram_addr_t)
  ) u_ecc_scrub (
      .clk               (core_clk),
      .rst_n             (rst_n),
      .csr_i             (csr),
      .cnt_clr_i         (cnt_clr),
      .hold_i            (scrub_hold),
      .flush_i           (init_start),
      .scrub_rd_valid_o  (scrub_rd_valid),
      .scrub_rd_ready_i  (scrub_rd_ready),
      .scrub_rd_addr_o   (scrub_rd_addr),
      .scrub_done_valid_i(scrub_done_valid),
      .scrub_done_ce_i   (scrub_done_ce),
      .scrub_done_ue_i   (scrub_done_ue),
      .lost_i            (scrub_lost),
      .pass_o            (scrub_pass),
      .sts_o             (scrub_walk_sts)
  );

  elb_ecc_log u_ecc_log (
      .clk      (core_clk),
      .rst_n    (rst_n),
      .csr_i    (csr),
      .cnt_clr_i(cnt_clr),
      .log_i    (ecc_log),
      .pass_i   (scrub_pass),
      .sts_o    (ecc_log_sts)
  );

  assign sts.scrub.walk = scrub_walk_sts;
  assign sts.scrub.log  = ecc_log_sts;

  // ------------------------------------------------------------------------------------------
  // Address firewall violation log (all ports)
  // ------------------------------------------------------------------------------------------
  elb_port_fw_log #(
      .CFG(CFG)
  ) u_fw_log (
      .clk       (core_clk),
      .rst_n     (rst_n),
      .evt_i     (fw_evt),
      .clr_i     (fw_cfg.log_clr),
      .lock_ign_i(fw_cfg.lock_ign),
      .sts_o     (fw_sts)
  );

  // ------------------------------------------------------------------------------------------
  // Safety monitor: fault reporting, CA parity replay (command mux in front of the DFI
  // interface), DFI watchdogs, error injection
  // ------------------------------------------------------------------------------------------
  // Fault detector bits, one per source (several events of a class in one cycle count apart).
  always_comb begin
    flt_src = '0;
    flt_src[elb_pkg::ELB_FLT_ECC_CE][0] = flt_ecc_ce;
    flt_src[elb_pkg::ELB_FLT_ECC_UE][0] = flt_ecc_ue;
    flt_src[elb_pkg::ELB_FLT_RAM_PARITY][1:0] = dbuf_perr_src;
    flt_src[elb_pkg::ELB_FLT_RAM_PARITY][int'(elb_pkg::ELB_PAR_AFIFO)] = |flt_port_perr;
    flt_src[elb_pkg::ELB_FLT_RD_TIMEOUT][NP-1:0] = flt_rd_timeout;
    flt_src[elb_pkg::ELB_FLT_WR_TIMEOUT][0] = flt_wr_timeout;
    flt_src[elb_pkg::ELB_FLT_DECERR][NP-1:0] = flt_decerr;
    flt_src[elb_pkg::ELB_FLT_FIREWALL][NP-1:0] = flt_fw;
    flt_src[elb_pkg::ELB_FLT_INIT][0] = flt_init;
    flt_src[elb_pkg::ELB_FLT_REF_DEADLINE][0] = flt_ref_deadline;
    flt_src[elb_pkg::ELB_FLT_BIST][0] = flt_bist;
  end

  // Refresh at the postponement limit: the alert sequence lets the REF through at its next
  // safe point. Ranks in self-refresh owe none; during init the refresh unit is held.
  logic [NR-1:0] ref_urgent;

  assign ref_urgent = sts.refresh.deadline[NR-1:0] & ~rank_sr & {NR{init_done}};

  elb_safety #(
      .CFG        (CFG),
      .row_issue_t(elb_row_issue_t),
      .col_issue_t(elb_col_issue_t),
      .maint_req_t(elb_maint_req_t)
  ) u_safety (
      .clk                (core_clk),
      .rst_n              (rst_n),
      .csr_i              (csr),
      .fw_fault_ue_i      (fw_cfg.fault_ue),
      .cnt_clr_i          (cnt_clr),
      .init_start_i       (init_start),
      .train_i            (init_training),
      .init_done_i        (init_done),
      .rp_active_o        (alert_active),
      .flt_src_i          (flt_src),
      .row_issue_i        (row_issue),
      .col_issue_i        (col_issue),
      .row_issue_o        (row_issue_dfi),
      .col_issue_o        (col_issue_dfi),
      .wrd_req_valid_i    (wrd_req_valid),
      .rd_pop_i           (rd_pop),
      .dfi_idle_i         (dfi_idle),
      .rd_discard_o       (rd_discard),
      .rd_flush_o         (rd_flush),
      .par_inv_o          (par_inv),
      .upd_hold_o         (upd_hold),
      .ecc_inj_arm_o      (ecc_inj_arm),
      .ecc_inj_done_i     (ecc_inj_done),
      .par_inv_arm_o      (par_inv_arm),
      .par_inv_done_i     (par_inv_done),
      .afifo_inv_arm_o    (afifo_inv_arm),
      .afifo_inv_done_i   (|afifo_inv_done),
      .bist_done_i        (bist_done),
      .bist_fail_i        (bist_fail),
      .bist_step_i        (bist_step),
      .maint_valid_o      (maint_valid[elb_pkg::ELB_MAINT_SAFETY]),
      .maint_o            (maint_req[elb_pkg::ELB_MAINT_SAFETY]),
      .maint_ready_i      (maint_ready[elb_pkg::ELB_MAINT_SAFETY]),
      .maint_stop_o       (maint_stop[elb_pkg::ELB_MAINT_SAFETY]),
      .maint_src_valid_i  (maint_valid),
      .maint_src_ready_i  (maint_ready),
      .maint_sched_valid_o(maint_valid_sched),
      .pwr_wake_o         (pwr_wake),
      .pwr_awake_i        (pwr_awake),
      .ref_urgent_i       (ref_urgent),
      .rank_sr_i          (rank_sr),
      .ref_back_o         (ref_back),
      .wslot_rel_valid_o  (wslot_rel_valid),
      .wslot_rel_idx_o    (wslot_rel_idx),
      .rd_rel_valid_o     (rd_rel_valid),
      .rd_rel_port_o      (rd_rel_port),
      .rd_rel_idx_o       (rd_rel_idx),
      .rd_rel_err_o       (rd_rel_err),
      .rmw_lost_valid_o   (rmw_lost_valid),
      .rmw_lost_slot_o    (rmw_lost_slot),
      .scrub_lost_o       (scrub_lost),
      .ecc_rd_leave_o     (ecc_rd_leave),
      .ecc_rp_drive_o     (ecc_rp_drive),
      .dfi_alert_n_i      (dfi_alert_n),
      .dfi_init_start_i   (dfi_init_start),
      .dfi_init_complete_i(dfi_init_complete),
      .dfi_ctrlupd_req_i  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack_i  (dfi_ctrlupd_ack),
      .dfi_phyupd_req_i   (dfi_phyupd_req),
      .dfi_phyupd_type_i  (dfi_phyupd_type),
      .dfi_phyupd_ack_i   (dfi_phyupd_ack),
      .dfi_lp_ctrl_req_i  (dfi_lp_ctrl_req),
      .dfi_lp_data_req_i  (dfi_lp_data_req),
      .dfi_lp_ack_i       (dfi_lp_ack),
      .dfi_rddata_en_i    (dfi_rddata_en),
      .dfi_rddata_valid_i (dfi_rddata_valid),
      .safety_stop_o      (safety_stop),
      .fault_ce_o         (fault_ce),
      .fault_ue_o         (fault_ue),
      .sts_o              (safety_sts)
  );

  // The data buffers' parity summary is not read (the safety monitor takes the per-RAM bits).
  logic unused_inputs;
  assign unused_inputs = ^{flt_dbuf_perr};

endmodule : elb_ddrc
