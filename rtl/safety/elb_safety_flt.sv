// elb_safety_flt: fault status, fault counters and fault outputs of the safety monitor.
// Function: each fault class c has NS detector bits src_i[c]; every set bit is one event, so
//   several events of a class in one cycle count as several. Per class: a status bit (set by any
//   event, cleared by clr_i; an event in the cycle of the clear keeps it set), a saturating
//   counter increased by the number of events (cleared by cnt_clr_i). fault_ce_o / fault_ue_o
//   are the OR of the set status bits of the correctable / uncorrectable classes (IS_UE; for
//   the programmable classes PROG_CLS, prog_ue_i instead); irq_o is the OR of the set status
//   bits whose irq_en_i bit is set.
// Latency: src_i in cycle t -> input register t+1 -> status and counter t+2 -> fault_ce_o,
//   fault_ue_o, irq_o at t+3, the same for every class.
// Handshakes: none; inputs are one-cycle events or levels, outputs are registered levels.
module elb_safety_flt #(
    parameter int unsigned NF = elb_pkg::ELB_NUM_FAULTS,  // fault classes
    parameter int unsigned NS = elb_pkg::ELB_FLT_SRC,  // detector bits per class
    parameter int unsigned CW = 32,  // counter width
    parameter logic [NF-1:0] IS_UE = elb_pkg::ELB_FAULT_IS_UE,  // class drives fault_ue
    parameter logic [NF-1:0] PROG_CLS = '0  // classes whose kind is prog_ue_i, not IS_UE
) (
    // Clock and reset
    input  logic                  clk,
    input  logic                  rst_n,
    // Detector bits, one per source and class
    input  logic [NF-1:0][NS-1:0] src_i,
    // Software: status clear (W1C pulse per class), counter clear, interrupt enables
    input  logic [NF-1:0]         clr_i,
    input  logic                  cnt_clr_i,
    input  logic [NF-1:0]         irq_en_i,
    // Kind of the programmable classes (1 = uncorrectable), read only under PROG_CLS
    input  logic [NF-1:0]         prog_ue_i,
    // Status and counters read back
    output logic [NF-1:0]         sts_o,
    output logic [NF-1:0][CW-1:0] cnt_o,
    // Fault outputs and the fault interrupt
    output logic                  fault_ce_o,
    output logic                  fault_ue_o,
    output logic                  irq_o
);

  localparam int unsigned NW = $clog2(NS + 1);  // width of an event count

  typedef logic [NW-1:0] num_t;
  typedef logic [CW-1:0] cnt_t;

  if (NF < 1 || NS < 1) begin : g_chk_size
    $error("elb_safety_flt: NF and NS must be at least 1");
  end
  if (CW < NW + 1 || CW > 32) begin : g_chk_cw
    $error("elb_safety_flt: counter width %0d out of range", CW);
  end

  // ------------------------------------------------------------------------------------------
  // Input register: the detectors are spread over the die.
  // ------------------------------------------------------------------------------------------
  logic [NF-1:0][NS-1:0] src_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_q <= '0;
    end else begin
      src_q <= src_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Events per class, status and saturating counters
  // ------------------------------------------------------------------------------------------
  num_t [NF-1:0] num;
  logic [NF-1:0] any;
  logic [NF-1:0] sts_q;
  cnt_t [NF-1:0] cnt_q;

  always_comb begin
    for (int unsigned c = 0; c < NF; c++) begin
      num[c] = '0;
      for (int unsigned s = 0; s < NS; s++) begin
        num[c] = num[c] + num_t'(src_q[c][s]);
      end
      any[c] = |src_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_q <= '0;
    end else begin
      sts_q <= (sts_q & ~clr_i) | any;
    end
  end

  for (genvar c = 0; c < NF; c++) begin : g_cnt
    logic [CW:0] sum;

    // The carry out of the sum saturates the counter at all ones.
    assign sum = {1'b0, cnt_q[c]} + (CW + 1)'(num[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[c] <= '0;
      end else if (cnt_clr_i) begin
        cnt_q[c] <= '0;
      end else if (any[c]) begin
        cnt_q[c] <= sum[CW] ? '1 : sum[CW-1:0];
      end
    end
  end

  assign sts_o = sts_q;
  assign cnt_o = cnt_q;

  // ------------------------------------------------------------------------------------------
  // Output register
  // ------------------------------------------------------------------------------------------
  logic [NF-1:0] is_ue;  // kind of each class in this cycle

  assign is_ue = (IS_UE & ~PROG_CLS) | (prog_ue_i & PROG_CLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_ce_o <= 1'b0;
      fault_ue_o <= 1'b0;
      irq_o <= 1'b0;
    end else begin
      fault_ce_o <= |(sts_q & ~is_ue);
      fault_ue_o <= |(sts_q & is_ue);
      irq_o <= |(sts_q & irq_en_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NF; c++) begin : g_sva
    // An event sets its status bit two cycles later and its class output one cycle after that.
    a_event_sets :
    assert property (@(posedge clk) disable iff (!rst_n) (|src_i[c]) |=> ##1 sts_q[c])
    else $error("elb_safety_flt: event of class %0d not in the status", c);
    if (PROG_CLS[c]) begin : g_prog
      // The kind programmed when the status is set decides the output a cycle later.
      a_prog_out :
      assert property (@(posedge clk) disable iff (!rst_n) (|src_i[c]) |=> ##2 ($past(
          prog_ue_i[c]
      ) ? fault_ue_o : fault_ce_o))
      else $error("elb_safety_flt: programmable class %0d did not raise its output", c);
    end else if (IS_UE[c]) begin : g_ue
      a_ue_out :
      assert property (@(posedge clk) disable iff (!rst_n) (|src_i[c]) |=> ##2 fault_ue_o)
      else $error("elb_safety_flt: class %0d did not raise fault_ue", c);
    end else begin : g_ce
      a_ce_out :
      assert property (@(posedge clk) disable iff (!rst_n) (|src_i[c]) |=> ##2 fault_ce_o)
      else $error("elb_safety_flt: class %0d did not raise fault_ce", c);
    end
    // The counter never decreases except by a clear.
    a_cnt_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !cnt_clr_i |=> (cnt_q[c] >= $past(
        cnt_q[c]
    )))
    else $error("elb_safety_flt: counter of class %0d decreased without a clear", c);
  end
`endif

endmodule : elb_safety_flt
