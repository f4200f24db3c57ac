// elb_ecc_log: ECC error log of Elbe-DDRC (doc/units/ecc.rst, "Error log").
// Function: takes every record of the ECC decoder (one CE or UE granule with its DRAM address,
//   beats in error, first syndrome and class) and keeps the first record until software clears
//   it (a record meanwhile sets the overflow flag), the last record (every record replaces it;
//   its valid bit is W1C), saturating 32-bit counts per error class, and the interrupt status
//   (one W1C bit per class and one for a completed scrub pass) with its enables. A clear and a
//   record in one cycle: the first and last records take the record, the counts are zeroed.
// Latency: a record in cycle t is in the registers and the interrupt status at t+1; the
//   interrupt level (registered) follows the status and enables at t+2.
// Handshakes: none; log_i and pass_i are one-cycle pulses, the clears one-cycle pulses of the
//   register file.
module elb_ecc_log (
    // Clock and reset
    input  logic                      clk,
    input  logic                      rst_n,
    // Registers: csr.scrub (clears, interrupt enables); CNT_CTRL.CLEAR pulse
    input  elb_pkg::elb_csr_t         csr_i,
    input  logic                      cnt_clr_i,
    // Record of the ECC decoder, completed scrub pass
    input  elb_pkg::elb_ecc_log_t     log_i,
    input  logic                      pass_i,
    // Records, counts, interrupt status and level
    output elb_pkg::elb_ecc_log_sts_t sts_o
);

  localparam int unsigned NCLS = elb_pkg::ELB_ECC_NUM_CLS;
  localparam int unsigned IRQ_W = elb_pkg::ELB_ECC_IRQ_W;

  if (IRQ_W != NCLS + 1 || elb_pkg::ELB_ECC_IRQ_PASS != NCLS) begin : g_chk_irq
    $error("elb_ecc_log: interrupt status must hold one bit per class, then the scrub pass");
  end

  // Only the scrub and log fields of the register outputs are used here.
  logic unused_csr;
  assign unused_csr = ^csr_i;

  // ------------------------------------------------------------------------------------------
  // First record: held until cleared; a clear and a record in one cycle capture the record
  // ------------------------------------------------------------------------------------------
  elb_pkg::elb_ecc_log_t first_q;
  logic first_ovf_q;
  logic first_free;

  assign first_free = !first_q.valid || csr_i.scrub.first_clr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (log_i.valid && first_free) begin
      first_q <= log_i;
    end else if (csr_i.scrub.first_clr) begin
      first_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_ovf_q <= 1'b0;
    end else if (csr_i.scrub.first_clr) begin
      first_ovf_q <= 1'b0;
    end else if (log_i.valid && first_q.valid) begin
      first_ovf_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Last record: every record replaces it; the clear drops only its valid bit
  // ------------------------------------------------------------------------------------------
  elb_pkg::elb_ecc_log_t last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (log_i.valid) begin
      last_q <= log_i;
    end else if (csr_i.scrub.last_clr) begin
      last_q.valid <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counts per class, saturating; a clear wins over a record in the same cycle
  // ------------------------------------------------------------------------------------------
  logic cnt_clr;
  logic [NCLS-1:0] rec_cls;
  logic [NCLS-1:0][31:0] cnt_q;

  assign cnt_clr = csr_i.scrub.cnt_clr || cnt_clr_i;

  for (genvar c = 0; c < NCLS; c++) begin : g_cnt
    assign rec_cls[c] = log_i.valid && (log_i.cls == elb_pkg::elb_ecc_cls_e'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[c] <= '0;
      end else if (cnt_clr) begin
        cnt_q[c] <= '0;
      end else begin
        cnt_q[c] <= elb_pkg::cnt_step(cnt_q[c], rec_cls[c]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Interrupt status (W1C, a set wins over the clear) and level
  // ------------------------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_sts_q;
  logic irq_q;

  assign irq_set = {pass_i, rec_cls};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_sts_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_sts_q <= (irq_sts_q & ~csr_i.scrub.irq_clr) | irq_set;
      irq_q <= |(irq_sts_q & csr_i.scrub.irq_en);
    end
  end

  always_comb begin
    sts_o = '0;
    sts_o.first = first_q;
    sts_o.first_ovf = first_ovf_q;
    sts_o.last = last_q;
    sts_o.cnt = cnt_q;
    sts_o.irq_sts = irq_sts_q;
    sts_o.irq = irq_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic first_held;
  assign first_held = first_q.valid && !csr_i.scrub.first_clr;

  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n) first_held |=> $stable(first_q))
  else $error("elb_ecc_log: first record changed while held");

  a_record_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_cls))
  else $error("elb_ecc_log: record counted in more than one class");

  for (genvar c = 0; c < NCLS; c++) begin : g_chk_cnt
    a_cnt_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !cnt_clr |=> (cnt_q[c] >= $past(cnt_q[c])))
    else $error("elb_ecc_log: count of class %0d decreased without a clear", c);
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (irq_q == $past(
      |(irq_sts_q & csr_i.scrub.irq_en)
  )))
  else $error("elb_ecc_log: interrupt level does not follow status and enables");
`endif

endmodule : elb_ecc_log
