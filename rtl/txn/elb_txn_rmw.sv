// elb_txn_rmw: internal requests of the transaction scheduler (doc/units/txn.rst, "Internal
// requests"): read-modify-write state of the write entries and their RMW reads, the scrub port,
// the read-pool insertion slot of internal reads, the write-back insertion and its drop, and the
// counters and status of read-modify-write and write-back.
// Function: a partial write past its insertion stage and without WAW wait requests its RMW read
//   (lowest entry first, at most ELB_RMW_MAX in wait); the request register and a scrub read
//   compete for the read insertion slot reserved one cycle ahead (intl_slot_q), a scrub read
//   waiting csr.scrub.age_limit cycles first (escalated, never into the reserve); the merge-done
//   event of a slot sets its write's full flag; the retry event of a slot (its RMW read lost
//   before a fill was taken) returns its write to need. A write-back is offered to the write
//   pool in a cycle without a port write; one that finds another write of its granule in the
//   pool in its insertion stage (queued, or granted in that cycle) is retired there (dropped).
// Latency: need -> request register 1 cycle -> slot register 1 cycle -> insertion. Merge done in
//   t -> full flag and eligibility from t + 1; retry in t -> need from t + 1.
//   scrub_done_* combinational from the fill register.
// Handshakes: scrub_rd valid/ready, wb valid/ready, both readies from registers and the arbiter's
//   write valid only; port_rd_ready_o is the read pool's ready masked by the slot register.
module elb_txn_rmw #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type dram_addr_t = logic,
    parameter type rd_fill_t = logic,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool),
    localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG),
    localparam int unsigned ID_W = CFG.axi_id_w,
    localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned RCNT_W = $clog2(CFG.rd_pool + 1)
) (
    // Clock and reset
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Registers and counter clear
    input  elb_pkg::elb_csr_t                              csr_i,
    input  logic                                           cnt_clr_i,
    // Read insertion: port read offered, read pool ready and free entries
    input  logic                                           ins_rd_valid_i,
    input  logic                                           rd_ready_i,
    input  logic                  [RCNT_W-1:0]             rd_free_i,
    output logic                                           port_rd_ready_o,
    // Internal read into the read pool (fires in this cycle)
    output logic                                           intl_fire_o,
    output req_t                                           intl_req_o,
    output elb_pkg::elb_src_e                              intl_src_o,
    // Write pool state
    input  logic                  [    WN-1:0]             wr_valid_i,
    input  logic                  [    WN-1:0]             wr_alloc_i,
    input  logic                  [    WN-1:0]             wr_new_i,
    input  logic                  [    WN-1:0]             wr_full_i,
    input  logic                  [    WN-1:0]             wr_waw_i,
    input  logic                  [    WN-1:0]             wr_wb_i,
    input  dram_addr_t            [    WN-1:0]             wr_addr_i,
    input  logic                  [    WN-1:0][ BUF_W-1:0] wr_buf_i,
    input  logic                  [    WN-1:0][PORT_W-1:0] wr_port_i,
    input  logic                  [    WN-1:0][  ID_W-1:0] wr_id_i,
    input  logic                                           wr_new_waw_i,
    // Read-modify-write: block, merged flag, arm, merge-done and lost-read retry events
    output logic                  [    WN-1:0]             wr_block_o,
    output logic                  [    WN-1:0]             wr_full_set_o,
    output logic                                           arm_valid_o,
    output logic                  [SLOT_W-1:0]             arm_slot_o,
    input  logic                                           done_valid_i,
    input  logic                  [SLOT_W-1:0]             done_slot_i,
    input  logic                                           done_ue_i,
    input  logic                                           retry_valid_i,
    input  logic                  [SLOT_W-1:0]             retry_slot_i,
    // Scrub port
    input  logic                                           scrub_rd_valid_i,
    input  dram_addr_t                                     scrub_rd_addr_i,
    output logic                                           scrub_rd_ready_o,
    output logic                                           scrub_done_valid_o,
    output logic                                           scrub_done_ce_o,
    output logic                                           scrub_done_ue_o,
    input  logic                                           fill_valid_i,
    input  rd_fill_t                                       fill_i,
    // Write-back insertion and drop
    input  logic                                           ins_wr_valid_i,
    input  logic                                           wr_ready_i,
    input  logic                                           wb_valid_i,
    input  dram_addr_t                                     wb_addr_i,
    input  logic                  [PORT_W-1:0]             wb_port_i,
    input  logic                  [SLOT_W-1:0]             wb_slot_i,
    input  logic                                           wb_stale_i,
    input  logic                                           col_wr_i,
    input  dram_addr_t                                     col_wr_addr_i,
    output logic                                           wb_ready_o,
    output req_t                                           wb_req_o,
    output logic                  [    WN-1:0]             wb_drop_o,
    output logic                                           wb_drop_valid_o,
    output logic                  [SLOT_W-1:0]             wb_drop_slot_o,
    input  logic                                           wb_lost_i,
    input  logic                                           wb_pend_i,
    // Status and counters
    output elb_pkg::elb_rmw_sts_t                          sts_o
);

  localparam int unsigned WAIT_W = $clog2(elb_pkg::ELB_RMW_MAX + 1);

  typedef logic [WN-1:0] wvec_t;

  if (SLOT_W > BUF_W) begin : g_chk_slot
    $error("elb_txn_rmw: buf_idx narrower than a write slot index");
  end
  if (WN < 2) begin : g_chk_wn
    $error("elb_txn_rmw: wr_pool must be >= 2");
  end

  // Lowest set bit of v, one-hot.
  function automatic wvec_t lowest(input wvec_t v);
    return v & ~(v - wvec_t'(1));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Read-modify-write state of the write entries
  // ------------------------------------------------------------------------------------------
  // sent_q[w]: the RMW read of write w has entered the read pool; the write waits for its merge.
  wvec_t sent_q;
  wvec_t need;
  wvec_t pick;
  wvec_t done_vec;
  wvec_t retry_vec;
  logic req_valid_q;
  logic [WR_IW-1:0] req_idx_q;
  dram_addr_t req_addr_q;
  logic [PORT_W-1:0] req_port_q;
  logic [ID_W-1:0] req_id_q;
  logic [SLOT_W-1:0] req_slot_q;
  logic [WAIT_W-1:0] wait_q;
  logic rmw_fire;
  logic req_load;
  logic [WR_IW-1:0] pick_idx;
  wvec_t req_vec;

  assign req_vec = req_valid_q ? (wvec_t'(1) << req_idx_q) : '0;

  // A partial write may read once every older write of its granule has its column command
  // granted (no WAW wait): the DRAM read then returns their data.
  assign need = wr_valid_i & ~wr_full_i & ~wr_new_i & ~wr_waw_i & ~sent_q & ~req_vec;
  assign pick = lowest(need);

  always_comb begin
    pick_idx = '0;
    for (int unsigned w = 0; w < WN; w++) begin
      if (pick[w]) begin
        pick_idx = pick_idx | WR_IW'(w);
      end
    end
  end

  // The merge of slot S completes for the waiting write that holds S (at most one).
  always_comb begin
    for (int unsigned w = 0; w < WN; w++) begin
      done_vec[w] = done_valid_i && wr_valid_i[w] && sent_q[w] && !wr_full_i[w]
          && (SLOT_W'(wr_buf_i[w]) == done_slot_i);
    end
  end

  // The RMW read of the waiting write that holds slot S was lost (released with its data lost
  // at an uncorrectable stop or after a lost read) before a fill was taken for its merge: the
  // write returns to need and requests its read again. Its slot cannot have changed owner: the
  // write is neither merged nor issued.
  always_comb begin
    for (int unsigned w = 0; w < WN; w++) begin
      retry_vec[w] = retry_valid_i && wr_valid_i[w] && sent_q[w] && !wr_full_i[w]
          && (SLOT_W'(wr_buf_i[w]) == retry_slot_i);
    end
  end

  // A request in the register counts against the bound also in its insertion cycle, when the
  // wait counter has not yet counted it.
  assign req_load = (!req_valid_q || rmw_fire) && (|need)
      && (32'(wait_q) + 32'(req_valid_q) < elb_pkg::ELB_RMW_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      req_valid_q <= 1'b0;
      wait_q <= '0;
    end else begin
      sent_q <= (sent_q & ~done_vec & ~retry_vec & ~wr_alloc_i) | (rmw_fire ? req_vec : '0);
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (rmw_fire) begin
        req_valid_q <= 1'b0;
      end
      wait_q <= wait_q + WAIT_W'(rmw_fire) - WAIT_W'(|done_vec) - WAIT_W'(|retry_vec);
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_idx_q  <= pick_idx;
      req_addr_q <= wr_addr_i[pick_idx];
      req_port_q <= wr_port_i[pick_idx];
      req_id_q   <= wr_id_i[pick_idx];
      req_slot_q <= SLOT_W'(wr_buf_i[pick_idx]);
    end
  end

  // A partial write is eligible only once merged (full set by the merge-done event).
  assign wr_block_o = wr_valid_i & ~wr_full_i;
  assign wr_full_set_o = done_vec;
  assign arm_valid_o = rmw_fire;
  assign arm_slot_o = req_slot_q;

  // ------------------------------------------------------------------------------------------
  // Read insertion slot of internal reads, reserved one cycle ahead
  // ------------------------------------------------------------------------------------------
  // A scrub read takes a slot only after a cycle without a port read offer and while more than
  // the high-priority reserve of read entries is free, so it never goes ahead of a port read,
  // until it has waited csr.scrub.age_limit cycles (escalated): then it claims the next slot
  // even while port reads wait, goes before a pending RMW read, and keeps the last entry outside
  // the reserve from port reads. It never takes a reserved entry: it enters only while more than
  // the reserve is free in its insertion cycle.
  localparam int unsigned AGE_W = elb_pkg::ELB_SCRUB_INT_W;

  logic intl_slot_q;
  logic req_next;
  logic scrub_claim;
  logic scrub_fire;
  logic [AGE_W-1:0] scrub_age_q;
  logic scrub_esc;
  logic scrub_room;
  logic scrub_first;
  logic scrub_keep;
  logic [RCNT_W-1:0] free_next;

  assign scrub_esc = scrub_rd_valid_i && (csr_i.scrub.age_limit != '0)
      && (scrub_age_q >= csr_i.scrub.age_limit);
  assign scrub_room = (32'(rd_free_i) > 32'(csr_i.port.rd_hp_reserve));
  assign scrub_first = scrub_esc && scrub_room;
  assign scrub_keep = scrub_esc && (32'(rd_free_i) == 32'(csr_i.port.rd_hp_reserve) + 1);
  // Free entries after this cycle's insertion (retirements aside): one insertion per cycle.
  assign free_next = rd_free_i - RCNT_W'(intl_fire_o) - RCNT_W'(ins_rd_valid_i && port_rd_ready_o);

  assign req_next = req_load || (req_valid_q && !rmw_fire);
  assign scrub_claim = scrub_rd_valid_i && !scrub_fire && ((!ins_rd_valid_i && scrub_room)
      || (scrub_esc && (32'(free_next) > 32'(csr_i.port.rd_hp_reserve))));

  // Cycles the offered scrub read has waited: cleared without an offer and when it is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_age_q <= '0;
    end else if (!scrub_rd_valid_i || scrub_fire) begin
      scrub_age_q <= '0;
    end else if (scrub_age_q != '1) begin
      scrub_age_q <= scrub_age_q + AGE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intl_slot_q <= 1'b0;
    end else begin
      intl_slot_q <= req_next || scrub_claim;
    end
  end

  // The last free read entry is kept for an RMW read while a partial write is not merged: port
  // reads that wait for an unmerged write could otherwise fill the pool and block its RMW read.
  // A write whose RMW read is out counts too: that read can be lost (an uncorrectable stop, a
  // lost read), and the write then requests it again; it waits in the pool and issues after the
  // new init, while the port reads queued behind the write may hold every other entry.
  logic keep_last;

  assign keep_last = (|wr_block_o) && (rd_free_i == RCNT_W'(1));
  assign port_rd_ready_o = rd_ready_i && !intl_slot_q && !keep_last && !scrub_keep;
  assign rmw_fire = intl_slot_q && rd_ready_i && req_valid_q && !scrub_first;
  assign scrub_rd_ready_o = intl_slot_q && rd_ready_i && scrub_room && (!req_valid_q || scrub_esc);
  assign scrub_fire = scrub_rd_ready_o && scrub_rd_valid_i;
  assign intl_fire_o = rmw_fire || scrub_fire;

  always_comb begin
    intl_req_o = '0;
    intl_req_o.cls = elb_pkg::ELB_CLS_LOW;
    if (req_valid_q && !scrub_first) begin
      // The RMW read belongs to its write's port and ID (statistics, interference monitor).
      intl_req_o.addr = req_addr_q;
      intl_req_o.port = req_port_q;
      intl_req_o.id = req_id_q;
      intl_req_o.buf_idx = BUF_W'(req_slot_q);
      intl_src_o = elb_pkg::ELB_SRC_RMW;
    end else begin
      intl_req_o.addr = scrub_rd_addr_i;
      intl_req_o.cls = scrub_esc ? elb_pkg::ELB_CLS_NORMAL : elb_pkg::ELB_CLS_LOW;
      intl_src_o = elb_pkg::ELB_SRC_SCRUB;
    end
  end

  // Scrub results in issue order: the decoded granules of scrub reads.
  assign scrub_done_valid_o = fill_valid_i && (fill_i.src == elb_pkg::ELB_SRC_SCRUB);
  assign scrub_done_ce_o = scrub_done_valid_o && fill_i.ce;
  assign scrub_done_ue_o = scrub_done_valid_o && fill_i.ue;

  // ------------------------------------------------------------------------------------------
  // Write-back insertion (lowest priority at the write pool) and drop in the insertion stage
  // ------------------------------------------------------------------------------------------
  wvec_t wb_new;
  logic  wb_fire;
  logic  wb_late_q;

  assign wb_ready_o = wr_ready_i && !ins_wr_valid_i;
  assign wb_fire = wb_valid_i && wb_ready_o;

  // A write of the granule granted in the write-back's insertion cycle is no longer queued in
  // its insertion stage but issues before it: the write-back is stale, like one the capture
  // marked stale (a write of the granule issued while it was held).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_late_q <= 1'b0;
    end else begin
      wb_late_q <= wb_fire && (wb_stale_i || (col_wr_i && (col_wr_addr_i == wb_addr_i)));
    end
  end

  always_comb begin
    wb_req_o = '0;
    wb_req_o.cls = elb_pkg::ELB_CLS_LOW;
    wb_req_o.addr = wb_addr_i;
    wb_req_o.port = wb_port_i;
    wb_req_o.buf_idx = BUF_W'(wb_slot_i);
    wb_req_o.full = 1'b1;
  end

  // Another write of the granule in the pool in the insertion stage (queued, or granted in this
  // cycle: it issues before the write-back) makes the write-back stale: retire it. With the
  // grant of the transfer cycle (wb_late_q) and the queue's marks up to the transfer, every
  // write of the granule issued after the read's column command is covered.
  assign wb_new = wr_new_i & wr_wb_i;
  assign wb_drop_o = (wr_new_waw_i || wb_late_q) ? wb_new : '0;
  assign wb_drop_valid_o = |wb_drop_o;

  always_comb begin
    wb_drop_slot_o = '0;
    for (int unsigned w = 0; w < WN; w++) begin
      if (wb_new[w]) begin
        wb_drop_slot_o = wb_drop_slot_o | SLOT_W'(wr_buf_i[w]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counters (32-bit, saturating, cleared with the statistics) and status
  // ------------------------------------------------------------------------------------------
  logic [31:0] rmw_cnt_q;
  logic [31:0] rmw_ue_cnt_q;
  logic [31:0] wb_cnt_q;
  logic [31:0] wb_drop_cnt_q;
  logic wb_kept;
  logic wb_dropped;

  assign wb_kept = (|wb_new) && !wb_drop_valid_o;
  assign wb_dropped = wb_drop_valid_o || wb_lost_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_cnt_q <= '0;
      rmw_ue_cnt_q <= '0;
      wb_cnt_q <= '0;
      wb_drop_cnt_q <= '0;
    end else if (cnt_clr_i) begin
      rmw_cnt_q <= '0;
      rmw_ue_cnt_q <= '0;
      wb_cnt_q <= '0;
      wb_drop_cnt_q <= '0;
    end else begin
      rmw_cnt_q <= elb_pkg::cnt_step(rmw_cnt_q, |done_vec);
      rmw_ue_cnt_q <= elb_pkg::cnt_step(rmw_ue_cnt_q, (|done_vec) && done_ue_i);
      wb_cnt_q <= elb_pkg::cnt_step(wb_cnt_q, wb_kept);
      wb_drop_cnt_q <= elb_pkg::cnt_step(wb_drop_cnt_q, wb_dropped);
    end
  end

  always_comb begin
    sts_o = '0;
    sts_o.rmw_wait = 7'(wait_q);
    sts_o.wb_pend = wb_pend_i;
    sts_o.rmw_cnt = rmw_cnt_q;
    sts_o.rmw_ue_cnt = rmw_ue_cnt_q;
    sts_o.wb_cnt = wb_cnt_q;
    sts_o.wb_drop_cnt = wb_drop_cnt_q;
  end

  // Register fields of other units; fill fields other than the source and class.
  logic unused;
  assign unused = ^{csr_i, fill_i};

`ifndef SYNTHESIS
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= elb_pkg::ELB_RMW_MAX)
  else $error("elb_txn_rmw: more than ELB_RMW_MAX read-modify-write reads in wait");

  a_wait_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) == $countones(
      sent_q & wr_valid_i & ~wr_full_i
  ))
  else $error("elb_txn_rmw: wait counter differs from the waiting entries");

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_vec))
  else $error("elb_txn_rmw: merge done matches more than one write");

  a_retry_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) retry_valid_i |-> $onehot(retry_vec))
  else $error("elb_txn_rmw: retry of a lost RMW read matches no waiting write, or several");

  a_retry_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(retry_vec & done_vec)))
  else $error("elb_txn_rmw: lost RMW read and its merge done in one cycle");

  a_req_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_q |-> (wr_valid_i[req_idx_q] && !wr_full_i[req_idx_q] && !sent_q[req_idx_q]))
  else $error("elb_txn_rmw: RMW read request for a write that is not partial and waiting");

  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (scrub_rd_valid_i && !scrub_rd_ready_o) |=> (scrub_rd_valid_i && $stable(
      scrub_rd_addr_i
  )))
  else $error("elb_txn_rmw: scrub read request dropped or changed before ready");

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wb_valid_i && !wb_ready_o) |=> (wb_valid_i && $stable(
      wb_addr_i
  ) && $stable(
      wb_slot_i
  )))
  else $error("elb_txn_rmw: write-back request dropped or changed before ready");

  a_wb_late_new :
  assert property (@(posedge clk) disable iff (!rst_n) wb_late_q |-> (|wb_new))
  else $error("elb_txn_rmw: stale write-back without its insertion stage");

  // No write-back enters the pool after a write of its granule granted in its insertion cycle
  // or in the cycle of its transfer (that write would be overwritten).
  dram_addr_t wb_new_addr;

  always_comb begin
    wb_new_addr = '0;
    for (int unsigned w = 0; w < WN; w++) begin
      if (wb_new[w]) begin
        wb_new_addr = wb_new_addr | wr_addr_i[w];
      end
    end
  end

  a_wb_no_newer_gnt :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|wb_new) && col_wr_i && (col_wr_addr_i == wb_new_addr)) |-> wb_drop_valid_o)
  else $error("elb_txn_rmw: write-back kept after a write of its granule granted with it");

  a_wb_no_late_gnt :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wb_fire && col_wr_i && (col_wr_addr_i == wb_addr_i)) |=> wb_drop_valid_o)
  else $error("elb_txn_rmw: write-back kept after a write of its granule granted at its transfer");

  a_scrub_no_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_fire |-> (32'(rd_free_i) > 32'(csr_i.port.rd_hp_reserve)))
  else $error("elb_txn_rmw: scrub read takes a reserved high-priority entry");

  a_intl_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rmw_fire && scrub_fire))
  else $error("elb_txn_rmw: two internal reads in one insertion");
`endif

endmodule : elb_txn_rmw
