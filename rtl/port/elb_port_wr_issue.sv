// elb_port_wr_issue: write granules at the address map output of one port, and B generation.
// Function: a granule is dropped locally (its slot freed on wslot_free, nothing written) when
//   it has a decode error, when its burst is an unsupported exclusive write (drop flag), or
//   when it is the checked granule of an exclusive write and excl_pass_i is low in this cycle;
//   otherwise it is offered on wr_req. An exclusive write of several granules is collected in a
//   buffer of NGMAX - 1 granules until its last granule is at the map output; then its first
//   granule is checked and offered, and after that transfer the others follow under
//   wr_lock_o without a check (a failed first granule drops the whole burst). When a burst's
//   last granule is transferred or dropped, its B response {ID, BRESP} enters the B staging
//   FIFO: SLVERR if any granule had a decode error, EXOKAY for a successful exclusive write,
//   else OKAY. The whole path is in AW order, so B is too.
// Latency: 0 from the map output to wr_req_valid_o; B leaves through the fall-through staging
//   FIFO into the B async FIFO in the cycle of the last granule's transfer.
// Handshakes: wr_req is valid/ready, held with a stable payload, except that a checked
//   exclusive write granule whose check fails while it waits is withdrawn (the check is in the
//   transfer cycle, race-free against the snoop). A last granule, and the first granule of a
//   locked burst, is offered only while the staging FIFO has room, which only grows while it
//   waits. wr_lock_o is a register.
// Flush: B responses are discarded (staging flushed, none pushed).
// Reset: no burst response pending, staging FIFO empty, no collected granule, no lock.
module elb_port_wr_issue #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned PORT_IDX = 0,
    parameter type req_t = logic,
    parameter type dram_addr_t = logic,
    parameter type wpl_t = logic,
    parameter type b_t = logic,
    localparam int unsigned WS_W = elb_pkg::wslot_w(CFG)
) (
    // Clock, reset, flush
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush_i,
    // Write address map output
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  dram_addr_t            in_addr_i,
    input  logic                  in_decerr_i,
    input  wpl_t                  in_i,
    // Exclusive check of the offered granule (elb_port_excl), and clear after its transfer
    output dram_addr_t            chk_addr_o,
    output wpl_t                  chk_o,
    input  logic                  excl_pass_i,
    output logic                  excl_clear_o,
    // Multi-granule exclusive write in progress: the arbiter grants only this port
    output logic                  wr_lock_o,
    // Write request to the port arbiter
    output logic                  wr_req_valid_o,
    output req_t                  wr_req_o,
    input  logic                  wr_req_ready_i,
    // Slot free for dropped granules
    output logic                  wslot_free_valid_o,
    output logic       [WS_W-1:0] wslot_free_idx_o,
    // B responses towards the B async FIFO
    output logic                  b_valid_o,
    output b_t                    b_o,
    input  logic                  b_ready_i,
    // First decode-error granule of a burst
    output logic                  decerr_o
);

  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned BSTG_DEPTH = 2;

  localparam int unsigned EXCL_MAX_LOG = 7;  // exclusive bursts are at most 128 bytes
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned NGMAX = (EXCL_MAX_LOG > GOW) ? (1 << (EXCL_MAX_LOG - GOW)) : 1;
  localparam int unsigned NBUF = (NGMAX > 1) ? NGMAX - 1 : 1;  // collected granules
  localparam int unsigned CNT_W = $clog2(NBUF + 1);

  // ------------------------------------------------------------------------------------------
  // Collect buffer of a multi-granule exclusive write: every granule but the last waits here
  // until the last one is at the map output (then the whole burst's data is in its slots).
  // ------------------------------------------------------------------------------------------
  dram_addr_t buf_addr_q[NBUF];
  wpl_t buf_pl_q[NBUF];
  logic [CNT_W-1:0] buf_cnt_q;
  logic commit_q;  // the burst's first granule passed and is in the pool: lock
  logic fail_q;  // the burst's first granule failed: drop the rest
  logic use_buf;
  logic buf_drop;  // a collected granule is marked to drop (flush)
  logic multi_in;  // the input granule belongs to a multi-granule exclusive write
  logic collect;
  logic pop;
  logic issue_buf;

  assign use_buf   = (buf_cnt_q != '0);
  assign multi_in  = in_i.g.excl && !(in_i.g.first && in_i.g.last) && !in_decerr_i;
  assign collect   = in_valid_i && multi_in && !in_i.g.last && !commit_q && !fail_q;
  // The collected granules are offered once the last granule is at the input.
  assign issue_buf = use_buf && in_valid_i && in_i.g.last;

  always_comb begin
    buf_drop = 1'b0;
    for (int unsigned k = 0; k < NBUF; k++) begin
      if (CNT_W'(k) < buf_cnt_q) buf_drop = buf_drop || buf_pl_q[k].drop;
    end
  end

  // ------------------------------------------------------------------------------------------
  // The granule at hand: the buffer head while the buffer holds granules, else the input
  // ------------------------------------------------------------------------------------------
  logic cur_valid;
  dram_addr_t cur_addr;
  wpl_t cur;
  logic cur_decerr;
  logic cur_checked;  // an exclusive granule that needs the check (single, or first of a burst)
  logic cur_multi_first;

  assign cur_valid = use_buf ? issue_buf : (in_valid_i && !collect);
  assign cur_addr = use_buf ? buf_addr_q[0] : in_addr_i;
  assign cur = use_buf ? buf_pl_q[0] : in_i;
  assign cur_decerr = !use_buf && in_decerr_i;
  assign cur_checked = cur.g.excl && !commit_q && !fail_q;
  assign cur_multi_first = cur_checked && cur.g.first && !cur.g.last;

  assign chk_addr_o = cur_addr;
  assign chk_o = cur;

  logic excl_fail;
  logic local_drop;
  logic need_b;
  logic b_room;
  logic b_ok;
  logic req_fire;
  logic drop_fire;
  logic done;
  logic slverr_q;  // a granule of the current burst had a decode error
  logic slverr;
  b_t b_new;
  logic b_push;
  logic [$clog2(BSTG_DEPTH+1)-1:0] b_stage_cnt_unused;

  // A collected burst with a granule to drop (flush) fails as a whole at its first granule.
  assign excl_fail = cur_checked && (!excl_pass_i || (cur_multi_first && (buf_drop || in_i.drop)));
  assign local_drop = cur_decerr || cur.drop || excl_fail || fail_q;
  assign need_b = cur.g.last && !flush_i;
  // The first granule of a locked burst waits for B room too, so that the lock never waits
  // for the master's B channel; nothing else enters the staging FIFO before the burst's B.
  assign b_ok = !(need_b || (cur_multi_first && !flush_i)) || b_room;

  assign wr_req_valid_o = cur_valid && !local_drop && b_ok;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;
  assign drop_fire = cur_valid && local_drop && b_ok;
  assign done = req_fire || drop_fire;
  assign pop = use_buf && done;
  assign in_ready_o = collect || (!use_buf && done);

  assign wslot_free_valid_o = drop_fire;
  assign wslot_free_idx_o = cur.slot;
  assign excl_clear_o = req_fire && cur_checked;
  assign wr_lock_o = commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      fail_q   <= 1'b0;
    end else if (done) begin
      commit_q <= (req_fire && cur_multi_first) || (commit_q && !cur.g.last);
      fail_q   <= (drop_fire && cur_multi_first) || (fail_q && !cur.g.last);
    end
  end

  // Buffer: push at the tail while collecting, pop the head when it is done (never both: the
  // buffer is drained only while the last granule waits at the input).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_cnt_q <= '0;
    end else if (collect) begin
      buf_cnt_q <= buf_cnt_q + CNT_W'(1);
    end else if (pop) begin
      buf_cnt_q <= buf_cnt_q - CNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (collect) begin
      for (int unsigned k = 0; k < NBUF; k++) begin
        if (buf_cnt_q == CNT_W'(k)) begin
          buf_addr_q[k] <= in_addr_i;
          buf_pl_q[k]   <= in_i;
        end
      end
    end else if (pop) begin
      for (int unsigned k = 0; k + 1 < NBUF; k++) begin
        buf_addr_q[k] <= buf_addr_q[k+1];
        buf_pl_q[k]   <= buf_pl_q[k+1];
      end
    end
  end

  always_comb begin
    wr_req_o = '0;
    wr_req_o.port = PORT_W'(PORT_IDX);
    wr_req_o.id = cur.g.id;
    wr_req_o.qos = cur.g.qos;
    wr_req_o.cls = elb_pkg::ELB_CLS_LOW;
    wr_req_o.addr = cur_addr;
    wr_req_o.buf_idx = BUF_W'(cur.slot);
    wr_req_o.full = cur.full;
    wr_req_o.excl = cur.g.excl;
  end

  // Burst response
  // A decode error, or a W parity error in a granule (written poisoned), fails the whole burst.
  assign slverr = slverr_q || cur_decerr || cur.werr;

  always_comb begin
    b_new = '0;
    b_new.id = cur.g.id;
    if (slverr) begin
      b_new.resp = elb_pkg::ELB_RESP_SLVERR;
    end else if (cur.g.excl && !excl_fail && !fail_q && !cur.drop) begin
      b_new.resp = elb_pkg::ELB_RESP_EXOKAY;
    end else begin
      b_new.resp = elb_pkg::ELB_RESP_OKAY;
    end
  end

  assign b_push   = done && need_b;
  assign decerr_o = done && cur_decerr && !slverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slverr_q <= 1'b0;
    end else if (done) begin
      slverr_q <= !cur.g.last && slverr;
    end
  end

  elb_fifo_sync #(
      .T           (b_t),
      .DEPTH       (BSTG_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_b_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush_i),
      .in_valid_i (b_push),
      .in_ready_o (b_room),
      .in_data_i  (b_new),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_o),
      .count_o    (b_stage_cnt_unused)
  );

`ifndef SYNTHESIS
  // Write request handshake: valid held and payload stable until ready, except the withdrawal
  // of a checked exclusive write granule that lost its reservation.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_req_valid_o && !wr_req_ready_i && !cur_checked) |=> wr_req_valid_o)
  else $error("elb_port_wr_issue: wr_req_valid_o dropped before ready");
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_req_valid_o && !wr_req_ready_i) |=> ($stable(
      wr_req_o
  ) || !wr_req_valid_o))
  else $error("elb_port_wr_issue: wr_req_o changed before ready");
  // A slot is freed only for a granule that is not written.
  a_free_drop :
  assert property (@(posedge clk) disable iff (!rst_n) wslot_free_valid_o |-> !wr_req_valid_o)
  else $error("elb_port_wr_issue: slot freed for a granule that is offered");
  // B staging never overflows.
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> b_room)
  else $error("elb_port_wr_issue: B staging overflow");
  // The collect buffer never overflows, and is never pushed and popped at once.
  a_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n) collect |-> (buf_cnt_q < CNT_W'(NBUF)))
  else $error("elb_port_wr_issue: exclusive collect buffer overflow");
  a_buf_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(collect && pop))
  else $error("elb_port_wr_issue: collect buffer pushed and popped in one cycle");
  // Lock and failure are exclusive, and a locked granule is always offered (never dropped).
  a_commit_fail :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_q && fail_q))
  else $error("elb_port_wr_issue: locked burst marked failed");
  a_commit_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_q && drop_fire))
  else $error("elb_port_wr_issue: granule of a locked exclusive burst dropped");
`endif

endmodule : elb_port_wr_issue
