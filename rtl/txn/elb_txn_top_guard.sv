// elb_txn_top_guard: the starvation guard of the pick's top level, one run counter per bank.
//
// Function: the top level of a bank's read pick holds the reads of class HIGH or REG at
//   insertion (doc/units/txn.rst, "Pick"). Per bank a run counter counts the column grants of
//   such reads made while another prio entry of the bank (a read of pick level 1, or an urgent
//   write) is eligible; a column grant of any other entry of the bank clears it. At
//   elb_pkg::ELB_TOP_RUN_BANK the bank's top level is off (top_off_o): its top reads rank with
//   the other prio entries, oldest first, and the read/write choice shows an urgent write first,
//   until a grant of another entry clears the counter.
// Latency: the counter changes at the end of the grant cycle; top_off_o is decoded from the
//   counter register alone (a compare with the limit, no input in its path): stage 1 of the pick
//   sees it in the next cycle.
// Handshakes: none. Timing: a bank compare of the column grant, a 4-bit increment per bank.
module elb_txn_top_guard #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG)
) (
    // Clock and reset
    input  logic              clk,
    input  logic              rst_n,
    // Column grant of this cycle: valid (RD, RDA, WR, WRA), bank, the entry is a top read
    input  logic              gnt_valid_i,
    input  logic [BANK_W-1:0] gnt_bank_i,
    input  logic              gnt_top_i,
    // Stage-1 summaries of this cycle: another prio entry of the bank is eligible
    input  logic [    NB-1:0] oth_i,
    // Banks whose top level is off (decoded from the counter register)
    output logic [    NB-1:0] top_off_o
);

  localparam int unsigned RUN = elb_pkg::ELB_TOP_RUN_BANK;
  localparam int unsigned RUN_W = $clog2(RUN + 1);

  if (RUN < 1) begin : g_chk_run
    $error("elb_txn_top_guard: ELB_TOP_RUN_BANK must be at least 1");
  end

  logic [NB-1:0][RUN_W-1:0] run_q;
  logic [NB-1:0][RUN_W-1:0] run_d;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      run_d[b] = run_q[b];
      if (gnt_valid_i && (gnt_bank_i == BANK_W'(b))) begin
        if (!gnt_top_i) begin
          run_d[b] = '0;
        end else if (oth_i[b] && (run_q[b] != RUN_W'(RUN))) begin
          run_d[b] = run_q[b] + RUN_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      run_q <= run_d;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      top_off_o[b] = (run_q[b] == RUN_W'(RUN));
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < NB; b++) begin : g_chk
    a_run_range :
    assert property (@(posedge clk) disable iff (!rst_n) run_q[b] <= RUN_W'(RUN))
    else $error("elb_txn_top_guard: bank %0d run counter above its limit", b);

    a_run_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(gnt_valid_i && (gnt_bank_i == BANK_W'(b))) |=> (run_q[b] == $past(
        run_q[b]
    )))
    else $error("elb_txn_top_guard: bank %0d run counter changed without a grant", b);
  end
`endif

endmodule : elb_txn_top_guard
