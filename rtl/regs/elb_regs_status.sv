// elb_regs_status: interrupt status and the wrapping event counters.
// Function: registers the event pulses of the units, counts events (wrapping), sets the
//   interrupt status on the rising edges of init-done and training-done and on an apply pulse,
//   and drives irq_o from the enabled interrupt status and the interrupt levels of the units
//   (the safety monitor's fault interrupt, the error log's, the interference monitor's). Fault
//   status and fault counters live in the safety monitor (elb_safety), the ECC error log in the
//   ECC unit (elb_ecc_log).
// Latency: fault_irq_i in cycle t -> irq_o at t+1 (output register).
// Handshakes: none; all inputs are one-cycle pulses or levels, all outputs are registered.
module elb_regs_status
  import elb_pkg::*;
#(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN
) (
    // Clock and reset
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Events from the units
    input  elb_event_t                           evt_i,
    // Sequencer and apply status
    input  logic                                 init_done_i,
    input  logic                                 train_done_i,
    input  logic                                 apply_done_i,
    input  logic                                 fault_irq_i,
    // Software actions (one-cycle pulses) and enables
    input  logic       [              2:0]       irq_clr_i,
    input  logic                                 cnt_clr_i,
    input  logic       [              2:0]       irq_en_i,
    // Values read back
    output logic       [              2:0]       irq_sts_o,
    output logic       [ELB_MAX_PORTS-1:0][31:0] rd_cnt_o,
    output logic       [ELB_MAX_PORTS-1:0][31:0] wr_cnt_o,
    output logic       [             31:0]       hit_cnt_o,
    output logic       [             31:0]       miss_cnt_o,
    // Interrupt output
    output logic                                 irq_o
);

  localparam int unsigned CW = CFG.cnt_w;
  localparam int unsigned NP = CFG.num_ports;

  if (CW < 1 || CW > 32) begin : g_chk_cnt
    $error("elb_regs_status: cnt_w must be 1 to 32");
  end
  if (NP > ELB_MAX_PORTS) begin : g_chk_ports
    $error("elb_regs_status: more ports than the register layout holds");
  end

  // ------------------------------------------------------------------------------------------
  // Input register: the event sources are spread over the die.
  // ------------------------------------------------------------------------------------------
  elb_event_t evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Interrupt status and output
  // ------------------------------------------------------------------------------------------
  logic [2:0] irq_sts_q;
  logic init_done_q;
  logic train_done_q;
  logic [2:0] irq_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      train_done_q <= 1'b0;
    end else begin
      init_done_q  <= init_done_i;
      train_done_q <= train_done_i;
    end
  end

  assign irq_set = {apply_done_i, train_done_i && !train_done_q, init_done_i && !init_done_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sts_q <= '0;
    end else begin
      irq_sts_q <= (irq_sts_q & ~irq_clr_i) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_o <= 1'b0;
    end else begin
      irq_o <= fault_irq_i || |(irq_sts_q & irq_en_i);
    end
  end

  assign irq_sts_o = irq_sts_q;

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------
  logic [CW-1:0] hit_cnt_q;
  logic [CW-1:0] miss_cnt_q;

  for (genvar p = 0; p < ELB_MAX_PORTS; p++) begin : g_port_cnt
    if (p < NP) begin : g_cnt
      logic [CW-1:0] rd_q;
      logic [CW-1:0] wr_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_q <= '0;
          wr_q <= '0;
        end else if (cnt_clr_i) begin
          rd_q <= '0;
          wr_q <= '0;
        end else begin
          rd_q <= rd_q + CW'(evt_q.rd_gran[p]);
          wr_q <= wr_q + CW'(evt_q.wr_gran[p]);
        end
      end
      assign rd_cnt_o[p] = 32'(rd_q);
      assign wr_cnt_o[p] = 32'(wr_q);
    end else begin : g_none
      assign rd_cnt_o[p] = '0;
      assign wr_cnt_o[p] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_cnt_q  <= '0;
      miss_cnt_q <= '0;
    end else if (cnt_clr_i) begin
      hit_cnt_q  <= '0;
      miss_cnt_q <= '0;
    end else begin
      hit_cnt_q  <= hit_cnt_q + CW'(evt_q.row_hit);
      miss_cnt_q <= miss_cnt_q + CW'(evt_q.row_miss);
    end
  end

  assign hit_cnt_o  = 32'(hit_cnt_q);
  assign miss_cnt_o = 32'(miss_cnt_q);

  // The grouping-cap and statistics events are counted in elb_regs_cnt, fault pulses in the
  // safety monitor.
  logic unused_evt;
  assign unused_evt = ^{
    evt_q.grp_cap_hit,
    evt_q.st_ar,
    evt_q.st_flush,
    evt_q.st_alloc,
    evt_q.st_alloc_first,
    evt_q.st_alloc_idx,
    evt_q.st_derr_first,
    evt_q.st_rout,
    evt_q.st_rout_fire,
    evt_q.st_rout_idx,
    evt_q.st_rd,
    evt_q.st_rd_bytes,
    evt_q.st_wr,
    evt_q.st_wr_bytes,
    evt_q.st_col,
    evt_q.st_col_port,
    evt_q.st_col_bank,
    evt_q.st_act,
    evt_q.st_pre,
    evt_q.st_row_bank,
    evt_q.fault
  };

`ifndef SYNTHESIS
  // The fault interrupt reaches irq_o one cycle later.
  a_fault_irq :
  assert property (@(posedge clk) disable iff (!rst_n) fault_irq_i |=> irq_o)
  else $error("elb_regs_status: fault interrupt not on irq_o");

`endif

endmodule : elb_regs_status
