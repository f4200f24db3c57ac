// elb_regs: register block of Elbe-DDRC. APB4 slave in pclk, register file in core_clk.
// Function: each APB access crosses into core_clk through elb_sync_reqack and is performed by
//   elb_regs_file; the answer crosses back and ends the access (PREADY). elb_regs_apply owns the
//   shadowed timing set and its conversion into core cycles (csr.tm, csr.dfi) and issues the init
//   start; elb_regs_status holds the interrupt status and drives irq_o;
//   elb_regs_cnt keeps the statistics counters and their snapshots. Fault status, fault counters
//   and fault_ce / fault_ue live in the safety monitor, which reports them in sts_i.safety.
//   The register layout is in doc/registers.rst.
// Latency: an APB transfer takes about 8 pclk cycles, setup included, at pclk 100 MHz and
//   core_clk 400 MHz (request crossing, 2 core cycles in the register file, response crossing,
//   PREADY from the state register). The safety monitor's fault interrupt reaches irq_o
//   one core cycle later (4 core cycles after the detector's pulse); the interference monitor's
//   boost interrupt level, the ECC error log's and the activation-counting alarm join it there.
// Handshakes: APB4 (PREADY wait states, PSLVERR for an offset not in the map or a write to a
//   register without a writable field; PSTRB honoured); one access in flight.
// Resets: presetn (synchronized here) and rst_n are asserted together; see doc/units/regs.rst.
module elb_regs
  import elb_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN
) (
    // APB4 slave (pclk domain)
    input  logic                                pclk,
    input  logic                                presetn,
    input  logic         [  ELB_APB_ADDR_W-1:0] paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic         [  ELB_APB_DATA_W-1:0] pwdata,
    input  logic         [ELB_APB_DATA_W/8-1:0] pstrb,
    input  logic         [                 2:0] pprot,
    output logic         [  ELB_APB_DATA_W-1:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    // Core clock, reset and scan mode
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                test_mode_i,
    // Programmed values into the units
    output elb_csr_t                            csr_o,
    // Address firewall region table and log pulses (ports, firewall log, safety monitor)
    output elb_fw_cfg_t                         fw_o,
    // Activation counting fields (not in csr_o: only elb_rhm reads them)
    output elb_rhm_cfg_t                        rhm_o,
    // Init sequencer
    output logic                                init_start_o,
    input  logic                                init_busy_i,
    input  logic                                init_done_i,
    input  logic                                train_done_i,
    // Quiesced state of the channel (power-state manager; a requested apply waits for it)
    input  logic                                quiesced_i,
    // A timing apply waits for the quiesced state (the bank machines close idle banks)
    output logic                                apply_pending_o,
    // Events and fault pulses
    input  elb_event_t                          evt_i,
    // Unit status (read-only register values)
    input  elb_sts_t                            sts_i,
    // Counter clear (CNT_CTRL.CLEAR, one-cycle pulse) for counters kept in the units
    output logic                                cnt_clr_o,
    // Interrupt output
    output logic                                irq_o
);

  localparam int unsigned NSH = elb_reg_pkg::ELB_REG_DFI_CTRL_IDX -
                                elb_reg_pkg::ELB_REG_T_RCD_IDX + 1;

  if (!elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_regs: configuration outside the supported bounds");
  end
  if (ELB_APB_ADDR_W != elb_reg_pkg::ELB_REG_ADDR_W || ELB_APB_DATA_W != 32) begin : g_chk_apb
    $error("elb_regs: APB widths differ from the register layout");
  end

  // Payloads of the crossing
  typedef struct packed {
    logic [ELB_APB_ADDR_W-1:2] addr;
    logic write;
    logic [31:0] wdata;
    logic [3:0] strb;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic err;
  } apb_rsp_t;

  // ------------------------------------------------------------------------------------------
  // APB side (pclk)
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  logic prst_n;
  apb_state_e apb_q;
  apb_state_e apb_d;
  logic src_valid;
  logic src_ready;
  logic src_rsp_valid;
  apb_req_t src_req;
  apb_rsp_t src_rsp;

  elb_rst_sync u_prst_sync (
      .clk        (pclk),
      .arst_n_i   (presetn),
      .test_mode_i(test_mode_i),
      .rst_n_o    (prst_n)
  );

  // The master holds the access-phase signals until PREADY, so the request stays stable while
  // the crossing is busy returning to zero from the previous access.
  assign src_valid = (apb_q == APB_IDLE) && psel && penable;
  assign src_req = '{
          addr: paddr[ELB_APB_ADDR_W-1:2],
          write: pwrite,
          wdata: pwdata,
          strb: pwrite ? pstrb : 4'h0
      };

  always_comb begin
    apb_d = apb_q;
    case (apb_q)
      APB_IDLE: begin
        if (src_valid && src_ready) begin
          apb_d = APB_WAIT;
        end
      end
      APB_WAIT: begin
        if (src_rsp_valid) begin
          apb_d = APB_DONE;
        end
      end
      APB_DONE: apb_d = APB_IDLE;
      default:  apb_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge pclk or negedge prst_n) begin
    if (!prst_n) begin
      apb_q <= APB_IDLE;
    end else begin
      apb_q <= apb_d;
    end
  end

  // The response is held by the crossing until the next one.
  assign pready  = (apb_q == APB_DONE);
  assign prdata  = pready ? src_rsp.rdata : '0;
  assign pslverr = pready && src_rsp.err;

  // ------------------------------------------------------------------------------------------
  // Crossing
  // ------------------------------------------------------------------------------------------
  logic dst_valid;
  apb_req_t dst_req;
  logic dst_rsp_valid;
  apb_rsp_t dst_rsp;

  elb_sync_reqack #(
      .REQ_T (apb_req_t),
      .RSP_T (apb_rsp_t),
      .STAGES(2)
  ) u_sync (
      .src_clk        (pclk),
      .src_rst_n      (prst_n),
      .src_valid_i    (src_valid),
      .src_ready_o    (src_ready),
      .src_req_i      (src_req),
      .src_rsp_valid_o(src_rsp_valid),
      .src_rsp_o      (src_rsp),
      .dst_clk        (clk),
      .dst_rst_n      (rst_n),
      .dst_valid_o    (dst_valid),
      .dst_req_o      (dst_req),
      .dst_rsp_valid_i(dst_rsp_valid),
      .dst_rsp_i      (dst_rsp)
  );

  // ------------------------------------------------------------------------------------------
  // Core side
  // ------------------------------------------------------------------------------------------
  elb_csr_t csr_file;
  elb_timing_t tm;
  elb_dfi_cfg_t dfi;
  logic [NSH-1:0][31:0] shadow;
  logic [2:0] irq_en;
  logic shadow_wr;
  logic apply_req;
  logic init_req;
  logic cnt_clr;
  logic stat_snap;
  logic stat_snap_clr;
  elb_stat_t stat;

  assign cnt_clr_o = cnt_clr;
  logic [2:0] irq_clr;
  logic quiesced;
  logic apply_pending;
  logic applied;
  logic apply_done;
  logic [2:0] irq_sts;
  logic [ELB_MAX_PORTS-1:0][31:0] rd_cnt;
  logic [ELB_MAX_PORTS-1:0][31:0] wr_cnt;
  logic [31:0] hit_cnt;
  logic [31:0] miss_cnt;

  elb_regs_file #(
      .CFG(CFG)
  ) u_file (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_i    (dst_valid),
      .req_addr_i     (dst_req.addr),
      .req_write_i    (dst_req.write),
      .req_wdata_i    (dst_req.wdata),
      .req_strb_i     (dst_req.strb),
      .rsp_valid_o    (dst_rsp_valid),
      .rsp_rdata_o    (dst_rsp.rdata),
      .rsp_err_o      (dst_rsp.err),
      .csr_o          (csr_file),
      .fw_o           (fw_o),
      .rhm_o          (rhm_o),
      .shadow_o       (shadow),
      .irq_en_o       (irq_en),
      .shadow_wr_o    (shadow_wr),
      .apply_req_o    (apply_req),
      .init_req_o     (init_req),
      .cnt_clr_o      (cnt_clr),
      .stat_snap_o    (stat_snap),
      .stat_snap_clr_o(stat_snap_clr),
      .irq_clr_o      (irq_clr),
      .init_busy_i    (init_busy_i),
      .init_done_i    (init_done_i),
      .train_done_i   (train_done_i),
      .quiesced_i     (quiesced),
      .apply_pending_i(apply_pending),
      .applied_i      (applied),
      .irq_sts_i      (irq_sts),
      .rd_cnt_i       (rd_cnt),
      .wr_cnt_i       (wr_cnt),
      .hit_cnt_i      (hit_cnt),
      .miss_cnt_i     (miss_cnt),
      .stat_i         (stat),
      .sts_i          (sts_i)
  );

  elb_regs_apply #(
      .CFG(CFG)
  ) u_apply (
      .clk         (clk),
      .rst_n       (rst_n),
      .shadow_i    (shadow),
      .shadow_wr_i (shadow_wr),
      .apply_req_i (apply_req),
      .init_req_i  (init_req),
      .quiesced_i  (quiesced_i),
      .init_busy_i (init_busy_i),
      .tm_o        (tm),
      .dfi_o       (dfi),
      .quiesced_o  (quiesced),
      .pending_o   (apply_pending),
      .applied_o   (applied),
      .apply_done_o(apply_done),
      .init_start_o(init_start_o)
  );

  assign apply_pending_o = apply_pending;

  elb_regs_status #(
      .CFG(CFG)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .evt_i(evt_i),
      .init_done_i(init_done_i),
      .train_done_i(train_done_i),
      .apply_done_i(apply_done),
      .fault_irq_i(sts_i.safety.fault_irq || sts_i.qos.irq || sts_i.scrub.log.irq || sts_i.rhm.irq),
      .irq_clr_i(irq_clr),
      .cnt_clr_i(cnt_clr),
      .irq_en_i(irq_en),
      .irq_sts_o(irq_sts),
      .rd_cnt_o(rd_cnt),
      .wr_cnt_o(wr_cnt),
      .hit_cnt_o(hit_cnt),
      .miss_cnt_o(miss_cnt),
      .irq_o(irq_o)
  );

  elb_regs_cnt #(
      .CFG(CFG)
  ) u_cnt (
      .clk   (clk),
      .rst_n (rst_n),
      .evt_i (evt_i),
      .cfg_i (csr_file.cnt),
      .snap_i(stat_snap),
      .snap_clr_i(stat_snap_clr),
      .clr_i (cnt_clr),
      .stat_o(stat)
  );

  // The committed timing set replaces the timing fields of the register file's view.
  always_comb begin
    csr_o = csr_file;
    csr_o.tm = tm;
    csr_o.dfi = dfi;
  end

  // Protection attributes are not decoded; the timing fields of the file's view are replaced.
  logic unused;
  assign unused = ^{pprot, csr_file.tm, csr_file.dfi};

`ifndef SYNTHESIS
  // Access phase waiting for PREADY, and the request signals the master must hold meanwhile.
  localparam int unsigned APB_REQ_W = ELB_APB_ADDR_W + 1 + ELB_APB_DATA_W + ELB_APB_DATA_W / 8;

  logic apb_wait;
  logic [APB_REQ_W-1:0] apb_req_bits;

  assign apb_wait     = psel && penable && !pready;
  assign apb_req_bits = {paddr, pwrite, pwdata, pstrb};

  // APB4 master rules: the access phase is held, with a stable request, until PREADY.
  a_apb_hold :
  assert property (@(posedge pclk) disable iff (!prst_n) apb_wait |=> (psel && penable))
  else $error("elb_regs: APB access dropped before PREADY");
  a_apb_stable :
  assert property (@(posedge pclk) disable iff (!prst_n) apb_wait |=> $stable(apb_req_bits))
  else $error("elb_regs: APB request changed during the access");
  a_apb_setup :
  assert property (@(posedge pclk) disable iff (!prst_n) (psel && !penable) |=> (psel && penable))
  else $error("elb_regs: APB setup phase not followed by the access phase");
  a_pready_pulse :
  assert property (@(posedge pclk) disable iff (!prst_n) pready |=> !pready)
  else $error("elb_regs: PREADY longer than one cycle");
`endif

endmodule : elb_regs
