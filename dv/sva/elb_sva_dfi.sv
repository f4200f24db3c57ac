// elb_sva_dfi: DFI protocol assertions (testbench only), with the DFI signals as inputs under the
// port names of elb_ddrc and elb_tb_mem, so that it binds by name into either (it is
// instantiated in elb_tb_mem). Phase p of a core cycle is DRAM clock p; the enables are checked
// as one phase-serial stream across cycles.
// - ACT and column commands select exactly one rank per phase (all-rank commands such as PREA,
//   REF, MRS and ZQ may select several).
// - dfi_rddata_en and dfi_wrdata_en come in runs of a multiple of 4 phases (BL8, back-to-back
//   bursts merge); dfi_wrdata_en of 5 phases with write CRC on (wr_crc_on: MR2 A12 of the
//   device model, 10-UI bursts).
// - RESET_n the same on every phase; while RESET_n is low, CKE low and no command; CKE rises only
//   after RESET_n has been high for a cycle.
// - No command before dfi_init_complete.
// - dfi_phyupd_ack rises only with dfi_phyupd_req; dfi_ctrlupd_req falls only after a cycle
//   with dfi_ctrlupd_ack low, unless the PHY model holds its acknowledge past tctrlupd_max on a
//   test's request (phy_ctrlupd_overlong: the controller then drops the request at its maximum);
//   dfi_init_start held until dfi_init_complete unless the PHY model withholds it past the
//   controller's init timeout on a test's request (phy_init_overlong).
module elb_sva_dfi #(
    parameter string CFG_NAME = "vision_main",
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::elb_cfg_by_name(CFG_NAME)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    // Command interface
    input logic [CFG.dfi_ratio-1:0]                    dfi_act_n,
    input logic [CFG.dfi_ratio-1:0]                    dfi_ras_n,
    input logic [CFG.dfi_ratio-1:0]                    dfi_cas_n,
    input logic [CFG.dfi_ratio-1:0][CFG.num_ranks-1:0] dfi_cs_n,
    input logic [CFG.dfi_ratio-1:0][CFG.num_ranks-1:0] dfi_cke,
    input logic [CFG.dfi_ratio-1:0]                    dfi_reset_n,
    // Data enables
    input logic [CFG.dfi_ratio-1:0]                    dfi_wrdata_en,
    input logic [CFG.dfi_ratio-1:0]                    dfi_rddata_en,
    // Update and status
    input logic                                        dfi_ctrlupd_req,
    input logic                                        dfi_ctrlupd_ack,
    input logic                                        dfi_phyupd_req,
    input logic                                        dfi_phyupd_ack,
    input logic                                        dfi_init_start,
    input logic                                        dfi_init_complete,
    // PHY model: acknowledge held past tctrlupd_max, dfi_init_complete withheld past the
    // controller's init timeout (faults injected by a test)
    input logic                                        phy_ctrlupd_overlong,
    input logic                                        phy_init_overlong,
    // Device model: write CRC on (10-UI write bursts, 5 phases of dfi_wrdata_en)
    input logic                                        wr_crc_on
);
  localparam int unsigned NPH = CFG.dfi_ratio;
  localparam int unsigned NR = CFG.num_ranks;

  // ------------------------------------------------------------------------------------------
  // Run length (modulo 4) of the phase-serial enable streams
  // ------------------------------------------------------------------------------------------
  logic [1:0] rd_run_q;
  logic [1:0] rd_run_d;
  logic rd_last_q;
  logic rd_bad;
  logic [2:0] wr_run_q;  // modulo the write burst's phases (4, or 5 with write CRC)
  logic [2:0] wr_run_d;
  logic wr_last_q;
  logic wr_bad;

  // A run ends at a 1 -> 0 step of the stream; its length must be 0 modulo 4 there.
  always_comb begin
    logic [1:0] r;
    logic last;
    r = rd_run_q;
    last = rd_last_q;
    rd_bad = 1'b0;
    for (int unsigned p = 0; p < NPH; p++) begin
      if (dfi_rddata_en[p]) begin
        r = r + 2'd1;
      end else begin
        if (last && r != 2'd0) rd_bad = 1'b1;
        r = 2'd0;
      end
      last = dfi_rddata_en[p];
    end
    rd_run_d = r;
  end

  // Write runs: BL8 bursts of 4 phases, or 10-UI bursts of 5 phases with write CRC (counted
  // modulo the burst's phases).
  always_comb begin
    logic [2:0] r;
    logic last;
    r = wr_run_q;
    last = wr_last_q;
    wr_bad = 1'b0;
    for (int unsigned p = 0; p < NPH; p++) begin
      if (dfi_wrdata_en[p]) begin
        r = (r == (wr_crc_on ? 3'd4 : 3'd3)) ? 3'd0 : r + 3'd1;
      end else begin
        if (last && r != 3'd0) wr_bad = 1'b1;
        r = 3'd0;
      end
      last = dfi_wrdata_en[p];
    end
    wr_run_d = r;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q  <= 2'd0;
      rd_last_q <= 1'b0;
      wr_run_q  <= 3'd0;
      wr_last_q <= 1'b0;
    end else begin
      rd_run_q  <= rd_run_d;
      rd_last_q <= dfi_rddata_en[NPH-1];
      wr_run_q  <= wr_run_d;
      wr_last_q <= dfi_wrdata_en[NPH-1];
    end
  end

  // Per-rank CKE, any phase high; every phase's CS_n high.
  logic [NR-1:0] cke_any;
  logic no_cmd;
  always_comb begin
    cke_any = '0;
    no_cmd  = 1'b1;
    for (int unsigned p = 0; p < NPH; p++) begin
      cke_any |= dfi_cke[p];
      no_cmd &= &dfi_cs_n[p];
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NPH; p++) begin : g_phase
    logic [NR-1:0] cs;
    logic one_rank_cmd;
    assign cs = ~dfi_cs_n[p];
    // ACT, or a column command (RAS_n high, CAS_n low), with some CS_n low.
    assign one_rank_cmd = (cs != '0) && (!dfi_act_n[p] || (dfi_ras_n[p] && !dfi_cas_n[p]));
    a_cs_one_rank :
    assert property (@(posedge clk) disable iff (!rst_n) one_rank_cmd |-> $onehot0(cs))
    else $error("DFI phase %0d: ACT or column command with several CS_n low", p);
  end

  a_rddata_en_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_bad)
  else $error("DFI: dfi_rddata_en run not a multiple of 4 phases");

  a_wrdata_en_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_bad)
  else $error("DFI: dfi_wrdata_en run not a multiple of the write burst (4 phases, 5 with CRC)");

  a_reset_n_phases :
  assert property (@(posedge clk) disable iff (!rst_n) (&dfi_reset_n) || !(|dfi_reset_n))
  else $error("DFI: dfi_reset_n differs between phases");

  a_cke_low_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_reset_n[0] |-> (cke_any == '0))
  else $error("DFI: CKE high while RESET_n is low");

  a_no_cmd_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_reset_n[0] |-> no_cmd)
  else $error("DFI: command while RESET_n is low");

  for (genvar r = 0; r < NR; r++) begin : g_rank
    a_cke_after_reset :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cke_any[r]
    ) |-> $past(
        dfi_reset_n[NPH-1]
    ))
    else $error("DFI: CKE of rank %0d rises without RESET_n high in the cycle before", r);
  end

  a_no_cmd_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_init_complete |-> no_cmd)
  else $error("DFI: command before dfi_init_complete");

  a_init_start_held :
  assert property (@(posedge clk) disable iff (!rst_n || phy_init_overlong) $fell(
      dfi_init_start
  ) |-> $past(
      dfi_init_complete
  ))
  else $error("DFI: dfi_init_start fell before dfi_init_complete");

  a_phyupd_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_phyupd_ack) |-> dfi_phyupd_req)
  else $error("DFI: dfi_phyupd_ack without dfi_phyupd_req");

  a_ctrlupd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || phy_ctrlupd_overlong) $fell(
      dfi_ctrlupd_req
  ) |-> !$past(
      dfi_ctrlupd_ack
  ))
  else $error("DFI: dfi_ctrlupd_req fell while dfi_ctrlupd_ack was high");
`endif

endmodule : elb_sva_dfi
