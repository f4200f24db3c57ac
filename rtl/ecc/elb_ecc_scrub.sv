// elb_ecc_scrub: ECC patrol scrubber of Elbe-DDRC (doc/units/ecc.rst, "Patrol scrubber").
// Function: walks the packed granule addresses {rank, bg, ba, row, gcol} from
//   csr.scrub.start_addr to csr.scrub.end_addr in increasing order (granule column fastest, so
//   consecutive reads hit the open row), offering one granule read every csr.scrub.interval core
//   cycles while on (interval nonzero, ECC enabled) and not held; it wraps to the start after
//   the end address or before a rank that is not enabled. At most ELB_SCRUB_INFLIGHT reads are
//   in flight; their decode results return in issue order and are counted (results, corrected,
//   uncorrectable, passes completed; 32 bits, saturating). A read lost at an uncorrectable stop
//   (lost_i) is taken out of the reads in flight uncounted; an init start (flush_i) restarts the
//   walk (after an offer not yet taken) and keeps the reads in flight, which issue after the new
//   init. The reads, their priority and the write-back belong to the read plumbing behind the
//   port.
// Latency: a read is offered at the earliest interval cycles after the previous read's transfer
//   (registered offer and address); a result is in the counts one cycle after it arrives.
// Handshakes: scrub_rd_valid_o / scrub_rd_ready_i valid/ready: the offer is held with a stable
//   address until taken, also over an init start; no path from ready to valid.
//   scrub_done_valid_i or lost_i: one per taken read, not in the cycle of its own transfer
//   (a loss in a result's cycle waits one cycle).
module elb_ecc_scrub #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type dram_addr_t = logic
) (
    // Clock and reset
    input  logic                     clk,
    input  logic                     rst_n,
    // Registers: csr.scrub, csr.init.ecc_en, csr.init.rank_en; CNT_CTRL.CLEAR pulse
    input  elb_pkg::elb_csr_t        csr_i,
    input  logic                     cnt_clr_i,
    // No new read (initialization, quiesce, timing apply, safety stop); walk restart (init start)
    input  logic                     hold_i,
    input  logic                     flush_i,
    // Scrub read: one granule, lowest priority of the read pool
    output logic                     scrub_rd_valid_o,
    input  logic                     scrub_rd_ready_i,
    output dram_addr_t               scrub_rd_addr_o,
    // Decode result of the oldest scrub read in flight
    input  logic                     scrub_done_valid_i,
    input  logic                     scrub_done_ce_i,
    input  logic                     scrub_done_ue_i,
    // A scrub read released with its data lost (uncorrectable stop): no result comes for it
    input  logic                     lost_i,
    // A pass completed (pulse, to the error log), status
    output logic                     pass_o,
    output elb_pkg::elb_scrub_walk_t sts_o
);

  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned ADDR_W = RANK_W + elb_pkg::bg_w(
      CFG
  ) + elb_pkg::ba_w(
      CFG
  ) + CFG.row_w + elb_pkg::gcol_w(
      CFG
  );
  localparam int unsigned INT_W = elb_pkg::ELB_SCRUB_INT_W;
  localparam int unsigned DEPTH = elb_pkg::ELB_SCRUB_INFLIGHT;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [INT_W-1:0] int_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_ecc_scrub: configuration outside the supported bounds");
  end
  if ($bits(dram_addr_t) != int'(ADDR_W)) begin : g_chk_addr_t
    $error("elb_ecc_scrub: dram_addr_t width does not match the configuration");
  end
  if (ADDR_W > elb_pkg::ELB_SCRUB_ADDR_W) begin : g_chk_addr_w
    $error("elb_ecc_scrub: packed DRAM address wider than the scrub address registers");
  end
  if (elb_pkg::ELB_MAX_RANKS < (1 << RANK_W)) begin : g_chk_rank
    $error("elb_ecc_scrub: rank field wider than the rank enables");
  end

  // Only the scrub fields and the ECC and rank enables of the register outputs are used here.
  logic unused_csr;
  assign unused_csr = ^csr_i;

  // ------------------------------------------------------------------------------------------
  // State and the read handshake
  // ------------------------------------------------------------------------------------------
  logic  on;
  logic  xfer;
  logic  offer_q;
  addr_t cur_q;
  int_t  wait_q;
  cnt_t  inflight;
  logic  head_valid;
  logic  head_last;
  addr_t start_addr;
  addr_t end_addr;

  assign on = (csr_i.scrub.interval != '0) && csr_i.init.ecc_en;
  assign xfer = offer_q && scrub_rd_ready_i;
  assign start_addr = csr_i.scrub.start_addr[ADDR_W-1:0];
  assign end_addr = csr_i.scrub.end_addr[ADDR_W-1:0];


  // ------------------------------------------------------------------------------------------
  // Address walk: the granule after cur_q, and whether cur_q is the last of its pass
  // ------------------------------------------------------------------------------------------
  addr_t inc_addr;
  logic [RANK_W-1:0] inc_rank;
  logic cur_last;
  addr_t next_addr;
  addr_t cur_d;

  assign inc_addr  = cur_q + addr_t'(1);
  assign inc_rank  = inc_addr[ADDR_W-1-:RANK_W];
  assign cur_last  = (cur_q >= end_addr) || !csr_i.init.rank_en[inc_rank];
  assign next_addr = cur_last ? start_addr : inc_addr;

  // Off (and nothing offered) or flushed: the walk restarts at the start address. An offer not
  // yet taken at the init start stays (valid/ready: the read pool may have it in its handshake,
  // as after an uncorrectable stop); the walk restarts once it is taken (restart_q).
  logic restart_q;
  logic restart;

  assign restart = flush_i || restart_q;

  always_comb begin
    cur_d = cur_q;
    if (offer_q && !xfer) begin
      cur_d = cur_q;
    end else if (restart || (!on && !offer_q)) begin
      cur_d = start_addr;
    end else if (xfer) begin
      cur_d = next_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart && offer_q && !xfer;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rate: wait_q counts the cycles still to wait before a new offer may be raised
  // ------------------------------------------------------------------------------------------
  int_t wait_d;

  always_comb begin
    wait_d = wait_q;
    if (flush_i) begin
      wait_d = '0;
    end else if (xfer) begin
      wait_d = (csr_i.scrub.interval == '0) ? '0 : csr_i.scrub.interval - int_t'(1);
    end else if (wait_q != '0) begin
      wait_d = wait_q - int_t'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Offer: held until taken; a new one when on, not held, the interval elapsed, room in flight
  // ------------------------------------------------------------------------------------------
  cnt_t inflight_d;
  logic retire;  // a read in flight leaves: its result or its loss
  logic [RANK_W-1:0] cur_d_rank;
  logic offer_d;

  // Reads in flight after this cycle (the offer being raised transfers later, so it needs room
  // then; the count only falls until its own transfer).
  assign inflight_d = inflight + cnt_t'(xfer) - cnt_t'(retire);

  assign cur_d_rank = cur_d[ADDR_W-1-:RANK_W];

  always_comb begin
    if (offer_q && !xfer) begin
      offer_d = 1'b1;
    end else if (flush_i) begin
      offer_d = 1'b0;
    end else begin
      offer_d = on && !hold_i && (wait_d == '0) && (inflight_d < cnt_t'(DEPTH)) &&
          csr_i.init.rank_en[cur_d_rank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      wait_q  <= '0;
    end else begin
      offer_q <= offer_d;
      wait_q  <= wait_d;
    end
  end

  // The walk position is control state: reset, and loaded with the start address while off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
    end else begin
      cur_q <= cur_d;
    end
  end

  assign scrub_rd_valid_o = offer_q;
  assign scrub_rd_addr_o  = dram_addr_t'(cur_q);

  // ------------------------------------------------------------------------------------------
  // Reads in flight, in issue order: one bit each, the last read of a pass
  // ------------------------------------------------------------------------------------------
  // An entry leaves with its read's result or with its loss, one per cycle: a loss that meets a
  // result (results of reads released before the stop can still be on their way when the
  // uncorrectable release begins) waits in lost_q for a cycle without one. The init start does
  // not flush the entries: the scrub reads queued in the read pool at a stop issue after the new
  // init and their results retire them then. A loss retires the oldest entry: the counts come
  // from the results, only the pass flag rides the entries, so a pass whose last read is lost
  // is not counted, or is counted at a neighbouring read when an older result is still on its
  // way.
  logic fifo_in_ready;
  cnt_t lost_q;  // losses not yet retired
  cnt_t lost_n;
  logic retire_loss;

  assign lost_n = lost_q + cnt_t'(lost_i);
  assign retire_loss = head_valid && !scrub_done_valid_i && (lost_n != '0);
  assign retire = (scrub_done_valid_i && head_valid) || retire_loss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_n - cnt_t'(retire_loss);
    end
  end

  elb_fifo_sync #(
      .T           (logic),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_inflight (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (xfer),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (cur_last),
      .out_valid_o(head_valid),
      .out_ready_i(retire),
      .out_data_o (head_last),
      .count_o    (inflight)
  );

  // ------------------------------------------------------------------------------------------
  // Counts, saturating; a clear wins over a result in the same cycle
  // ------------------------------------------------------------------------------------------
  logic clr;
  logic done;
  logic [31:0] passes_q;
  logic [31:0] granules_q;
  logic [31:0] ce_q;
  logic [31:0] ue_q;

  assign clr  = csr_i.scrub.scrub_clr || cnt_clr_i;
  assign done = scrub_done_valid_i && head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q   <= '0;
      granules_q <= '0;
      ce_q       <= '0;
      ue_q       <= '0;
    end else if (clr) begin
      passes_q   <= '0;
      granules_q <= '0;
      ce_q       <= '0;
      ue_q       <= '0;
    end else begin
      passes_q   <= elb_pkg::cnt_step(passes_q, done && head_last);
      granules_q <= elb_pkg::cnt_step(granules_q, done);
      ce_q       <= elb_pkg::cnt_step(ce_q, done && scrub_done_ce_i);
      ue_q       <= elb_pkg::cnt_step(ue_q, done && scrub_done_ue_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_o <= 1'b0;
    end else begin
      pass_o <= done && head_last;
    end
  end

  always_comb begin
    sts_o = '0;
    sts_o.active = on;
    sts_o.waiting = offer_q;
    sts_o.in_flight = $bits(sts_o.in_flight)'(inflight);
    sts_o.addr = elb_pkg::ELB_SCRUB_ADDR_W'(cur_q);
    sts_o.passes = passes_q;
    sts_o.granules = granules_q;
    sts_o.ce = ce_q;
    sts_o.ue = ue_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Cycles since the last transfer and the interval programmed at it (independent of wait_q).
  int_t since_q;
  int_t int_at_xfer_q;
  logic seen_xfer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
      int_at_xfer_q <= '0;
      seen_xfer_q <= 1'b0;
    end else if (flush_i) begin
      seen_xfer_q <= 1'b0;
    end else if (xfer) begin
      since_q <= int_t'(1);
      int_at_xfer_q <= csr_i.scrub.interval;
      seen_xfer_q <= 1'b1;
    end else if (since_q != '1) begin
      since_q <= since_q + int_t'(1);
    end
  end

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (scrub_rd_valid_o && !scrub_rd_ready_i) |=>
        (scrub_rd_valid_o && $stable(
      scrub_rd_addr_o
  )))
  else $error("elb_ecc_scrub: scrub read offer dropped or changed before it was taken");

  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= cnt_t'(DEPTH))
  else $error("elb_ecc_scrub: more than %0d scrub reads in flight", DEPTH);

  a_room_at_xfer :
  assert property (@(posedge clk) disable iff (!rst_n) xfer |-> fifo_in_ready)
  else $error("elb_ecc_scrub: scrub read taken without room in flight");

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_done_valid_i |-> head_valid)
  else $error("elb_ecc_scrub: scrub result without a scrub read in flight");

  a_lost_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(lost_n) + 32'(scrub_done_valid_i) <= 32'(inflight)))
  else $error("elb_ecc_scrub: more scrub reads lost than in flight");

  a_done_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_done_valid_i |-> !(scrub_done_ce_i && scrub_done_ue_i))
  else $error("elb_ecc_scrub: scrub result both corrected and uncorrectable");

  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
    (xfer && seen_xfer_q) |-> (since_q >= int_at_xfer_q))
  else $error("elb_ecc_scrub: scrub reads closer than the programmed interval");

  a_offer_only_on :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      scrub_rd_valid_o
  )) |-> $past(
      on && !hold_i
  ))
  else $error("elb_ecc_scrub: scrub read offered while off or held");
`endif

endmodule : elb_ecc_scrub
