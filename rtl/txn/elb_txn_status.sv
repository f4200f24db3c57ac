// elb_txn_status: exclusive snoop, empty, pending ranks, write-timeout pulse and status of the
// transaction scheduler.
//
// Function: snoop_valid_o / snoop_addr_o for each port write inserted (register; a write-back
//   clears no exclusive monitor); empty_o = no valid entry in either pool; rank_pend_o[r] = some
//   valid entry targets rank r, both from the entry state of the next cycle (kept entries and
//   this cycle's insertions); flt_wr_timeout_o one
//   cycle after the write-timeout monitor flags an entry; sts_o (drain, used entries).
// Latency: every output but sts_o is a register loaded from the state of the cycle before.
// Handshakes: none; snoop_valid_o and flt_wr_timeout_o are one-cycle pulses.
module elb_txn_status #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned RCNT_W = $clog2(CFG.rd_pool + 1),
    localparam int unsigned WCNT_W = $clog2(CFG.wr_pool + 1)
) (
    // Clock and reset
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Insertions of this cycle
    input  logic                                 rd_fire_i,
    input  req_t                                 ins_rd_i,
    input  logic                                 wr_fire_i,
    input  req_t                                 ins_wr_i,
    input  logic                                 snoop_fire_i,       // a port write is inserted
    // Pool state: valid, retired in this cycle, valid in the next cycle, addresses, counts
    input  logic                    [    RN-1:0] rd_valid_i,
    input  logic                    [    RN-1:0] rd_retire_i,
    input  logic                    [    RN-1:0] rd_valid_next_i,
    input  dram_addr_t              [    RN-1:0] rd_addr_i,
    input  logic                    [RCNT_W-1:0] rd_cnt_i,
    input  logic                    [    WN-1:0] wr_valid_i,
    input  logic                    [    WN-1:0] wr_retire_i,
    input  logic                    [    WN-1:0] wr_valid_next_i,
    input  dram_addr_t              [    WN-1:0] wr_addr_i,
    input  logic                    [WCNT_W-1:0] wr_cnt_i,
    // Write-timeout flag of this cycle, drain state
    input  logic                                 wr_timeout_fire_i,
    input  logic                                 drain_i,
    // Outputs
    output logic                                 snoop_valid_o,
    output dram_addr_t                           snoop_addr_o,
    output logic                                 empty_o,
    output logic                    [    NR-1:0] rank_pend_o,
    output logic                                 flt_wr_timeout_o,
    output elb_pkg::elb_sched_sts_t              sts_o
);

  logic snoop_valid_q;
  dram_addr_t snoop_addr_q;
  logic empty_q;
  logic flt_q;
  logic [NR-1:0] rank_pend_q;
  logic [NR-1:0] rank_pend_next;

  // Ranks of the entries valid in the next cycle: kept entries and this cycle's insertions.
  always_comb begin
    rank_pend_next = '0;
    for (int unsigned i = 0; i < RN; i++) begin
      if (rd_valid_i[i] && !rd_retire_i[i]) begin
        rank_pend_next = rank_pend_next | (NR'(1) << rd_addr_i[i].rank);
      end
    end
    for (int unsigned i = 0; i < WN; i++) begin
      if (wr_valid_i[i] && !wr_retire_i[i]) begin
        rank_pend_next = rank_pend_next | (NR'(1) << wr_addr_i[i].rank);
      end
    end
    if (rd_fire_i) begin
      rank_pend_next = rank_pend_next | (NR'(1) << ins_rd_i.addr.rank);
    end
    if (wr_fire_i) begin
      rank_pend_next = rank_pend_next | (NR'(1) << ins_wr_i.addr.rank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_q <= 1'b0;
      empty_q <= 1'b1;
      flt_q <= 1'b0;
      rank_pend_q <= '0;
    end else begin
      snoop_valid_q <= snoop_fire_i;
      empty_q <= !(|rd_valid_next_i) && !(|wr_valid_next_i);
      flt_q <= wr_timeout_fire_i;
      rank_pend_q <= rank_pend_next;
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_fire_i) begin
      snoop_addr_q <= ins_wr_i.addr;
    end
  end

  // Request fields other than the address.
  logic unused;
  assign unused = ^{ins_rd_i, ins_wr_i};

  assign snoop_valid_o = snoop_valid_q;
  assign snoop_addr_o = snoop_addr_q;
  assign empty_o = empty_q;
  assign rank_pend_o = rank_pend_q;
  assign flt_wr_timeout_o = flt_q;

  always_comb begin
    sts_o = '0;
    sts_o.drain = drain_i;
    sts_o.rd_used = 7'(rd_cnt_i);
    sts_o.wr_used = 7'(wr_cnt_i);
  end

endmodule : elb_txn_status
