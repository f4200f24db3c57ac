// elb_port_rresp: R beat rebuild of one port from returned granules and decode-error granules.
// Function: an entry table (one line per return-buffer entry: valid, stale, ID, beat map, last,
//   exclusive) is written at the reservation and cleared when the granule leaves rob_out. The
//   rebuild writes a granule's beats into the R FIFO two per entry (one for the last entry of
//   an odd count), each beat the granule's bus word at the beat's offset. RRESP: SLVERR for
//   rob_out.err or a decode-error granule (data 0), else EXOKAY for an exclusive read, else
//   OKAY; RLAST on the burst's final beat. The pending decode-error granule (one at a time) is
//   eligible once no valid, non-stale line has its ID, and is taken before rob_out between
//   granules; a granule is never interleaved with another in the R FIFO.
// Latency: the first entry of a granule is formed combinationally from rob_out_i and its table
//   line and written at the next edge; rob_out_ready_o is high in the cycle of its last entry.
// Handshakes: valid/ready on rob_out and on the R FIFO; the granule source is held from its first
//   offer until its last entry is written, so r_valid_o / r_o stay stable while waiting.
// Flush: every line valid during the flush becomes stale; stale granules and all granules in a
//   flush are taken and discarded (no R beat); the pending decode-error granule is dropped.
// Reset: table empty, no pending decode-error granule, rebuild idle; line data not reset.
module elb_port_rresp #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type gpl_t = logic,
    parameter type rob_out_t = logic,
    parameter type rpair_t = logic,
    localparam int unsigned IW = CFG.axi_id_w,
    localparam int unsigned ROB_W = elb_pkg::rob_idx_w(CFG)
) (
    // Clock, reset, flush
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush_i,
    // Entry table write at the reservation
    input  logic                 tbl_we_i,
    input  logic     [ROB_W-1:0] tbl_idx_i,
    input  gpl_t                 tbl_i,
    // Decode-error granule
    input  logic                 derr_push_i,
    input  gpl_t                 derr_i,
    output logic                 derr_busy_o,
    output logic     [   IW-1:0] derr_id_o,
    // Returned granules
    input  logic                 rob_out_valid_i,
    input  rob_out_t             rob_out_i,
    output logic                 rob_out_ready_o,
    // R FIFO write side
    output logic                 r_valid_o,
    output rpair_t               r_o,
    input  logic                 r_ready_i,
    // Nothing pending
    output logic                 idle_o
);

  localparam int unsigned ROBN = CFG.rob_depth;
  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned BPG = elb_pkg::axi_beats_per_gran(CFG);
  localparam int unsigned LANE_W = $clog2(DW / 8);
  localparam int unsigned WIDX_W = GOW - LANE_W;
  localparam int unsigned NBW = GOW + 1;

  // ------------------------------------------------------------------------------------------
  // Entry table
  // ------------------------------------------------------------------------------------------
  logic [ROBN-1:0] tv_q;  // line valid (entry reserved, granule not yet out)
  logic [ROBN-1:0] ts_q;  // line stale (reserved before or during a flush)
  gpl_t tl_q[ROBN];
  logic rob_fire;
  logic [ROB_W-1:0] out_idx;

  assign out_idx = rob_out_i.idx;

  for (genvar i = 0; i < ROBN; i++) begin : g_line
    logic write;
    logic clear;

    assign write = tbl_we_i && (tbl_idx_i == ROB_W'(i));
    assign clear = rob_fire && (out_idx == ROB_W'(i));

    // The return buffer does not reserve an entry in the cycle it frees it; a write still wins.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tv_q[i] <= 1'b0;
        ts_q[i] <= 1'b0;
      end else if (write) begin
        tv_q[i] <= 1'b1;
        ts_q[i] <= flush_i;
      end else begin
        if (clear) begin
          tv_q[i] <= 1'b0;
        end
        ts_q[i] <= (ts_q[i] || (flush_i && tv_q[i])) && !clear;
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        tl_q[i] <= tbl_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pending decode-error granule and its eligibility (registered ID compare over the table)
  // ------------------------------------------------------------------------------------------
  logic dv_q;
  gpl_t dl_q;
  logic delig_q;
  logic derr_done;
  logic [ROBN-1:0] id_match;

  always_comb begin
    for (int unsigned i = 0; i < ROBN; i++) begin
      id_match[i] = tv_q[i] && !ts_q[i] && (tl_q[i].id == dl_q.id);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dv_q <= 1'b0;
      delig_q <= 1'b0;
    end else begin
      if (flush_i || derr_done) begin
        dv_q <= 1'b0;
      end else if (derr_push_i) begin
        dv_q <= 1'b1;
      end
      delig_q <= dv_q && !derr_done && !flush_i && (id_match == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (derr_push_i) begin
      dl_q <= derr_i;
    end
  end

  assign derr_busy_o = dv_q;
  assign derr_id_o   = dl_q.id;

  // ------------------------------------------------------------------------------------------
  // Rebuild: source selection (held from the first offer), beat positions, R FIFO entry
  // ------------------------------------------------------------------------------------------
  logic lock_q;  // the source is held (granule offered, not finished)
  logic src_derr_q;  // held source is the decode-error granule
  logic mid_q;  // entries of the granule have been written
  logic [NBW-1:0] cnt_q;  // beats of the granule written
  logic [GOW-1:0] addr_q;  // offset of the next beat
  logic use_derr;
  logic use_rob;
  gpl_t line;
  logic stale_line;
  logic discard;

  always_comb begin
    if (lock_q) begin
      use_derr = src_derr_q;
      use_rob  = !src_derr_q;
    end else begin
      use_derr = delig_q;
      use_rob  = !delig_q && rob_out_valid_i;
    end
  end

  assign line = use_derr ? dl_q : tl_q[out_idx];

  // QoS, the first flag and the exclusive-match fields are not needed for the beats.
  logic unused_line;
  assign unused_line = ^{line.qos, line.first, line.excl_bad, line.len4, line.perr, line.prot};
  assign stale_line = use_rob && ts_q[out_idx];
  assign discard = flush_i || stale_line;

  logic [GOW-1:0] a0;
  logic [GOW-1:0] a1;
  logic [GOW-1:0] a2;
  logic [NBW-1:0] rem;
  logic two;
  logic fin;  // this entry holds the granule's final beat

  assign a0  = mid_q ? addr_q : line.bmap.offs;
  assign rem = line.bmap.nbeats - (mid_q ? cnt_q : '0);
  assign two = (rem > NBW'(1));
  assign fin = (rem <= NBW'(2));

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step_a1 (
      .a_i    (a0),
      .size_i (line.bmap.size),
      .wmask_i(line.bmap.wmask),
      .next_o (a1)
  );

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step_a2 (
      .a_i    (a1),
      .size_i (line.bmap.size),
      .wmask_i(line.bmap.wmask),
      .next_o (a2)
  );

  // Bus word of the granule at a beat offset.
  logic [DW-1:0] word0;
  logic [DW-1:0] word1;

  always_comb begin
    word0 = '0;
    word1 = '0;
    for (int unsigned k = 0; k < BPG; k++) begin
      if (a0[GOW-1:LANE_W] == WIDX_W'(k)) begin
        word0 = rob_out_i.data[k*DW+:DW];
      end
      if (a1[GOW-1:LANE_W] == WIDX_W'(k)) begin
        word1 = rob_out_i.data[k*DW+:DW];
      end
    end
  end

  always_comb begin
    r_o = '0;
    r_o.id = line.id;
    r_o.two = two;
    r_o.last = line.last && fin;
    if (use_derr || rob_out_i.err) begin
      r_o.resp = elb_pkg::ELB_RESP_SLVERR;
    end else if (line.excl) begin
      r_o.resp = elb_pkg::ELB_RESP_EXOKAY;
    end else begin
      r_o.resp = elb_pkg::ELB_RESP_OKAY;
    end
    if (!use_derr) begin
      r_o.d0 = word0;
      r_o.d1 = two ? word1 : '0;
    end
  end

  logic adv;  // an entry is written (or the granule is discarded)
  logic gran_done;

  assign r_valid_o = (use_derr || use_rob) && !discard;
  assign adv = (use_derr || use_rob) && (discard || r_ready_i);
  assign gran_done = adv && (discard || fin);
  assign rob_fire = use_rob && gran_done;
  assign rob_out_ready_o = rob_fire;
  assign derr_done = use_derr && gran_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      mid_q  <= 1'b0;
    end else begin
      lock_q <= (use_derr || use_rob) && !gran_done;
      if (gran_done) begin
        mid_q <= 1'b0;
      end else if (adv) begin
        mid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!lock_q) begin
      src_derr_q <= use_derr;
    end
    if (adv) begin
      cnt_q  <= (mid_q ? cnt_q : '0) + (two ? NBW'(2) : NBW'(1));
      addr_q <= two ? a2 : a1;
    end
  end

  assign idle_o = !lock_q && !dv_q;

`ifndef SYNTHESIS
  // A returned granule has a valid table line.
  a_rob_line :
  assert property (@(posedge clk) disable iff (!rst_n) rob_out_valid_i |-> tv_q[out_idx])
  else $error("elb_port_rresp: rob_out for an entry without a table line");
  // The table line of a reservation is free.
  a_tbl_free :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_we_i |-> !tv_q[tbl_idx_i])
  else $error("elb_port_rresp: reservation of an entry with a valid table line");
  // A held rob_out source keeps its granule offered (return-buffer handshake).
  a_rob_held :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_q && !src_derr_q) |-> rob_out_valid_i)
  else $error("elb_port_rresp: rob_out withdrawn during a granule");
  // R FIFO handshake: valid held and payload stable until ready (outside a flush).
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (r_valid_o && !r_ready_i) |=> (r_valid_o || flush_i))
  else $error("elb_port_rresp: R entry withdrawn");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
    (r_valid_o && !r_ready_i) |=> ($stable(
      r_o
  ) || flush_i))
  else $error("elb_port_rresp: R entry changed while waiting");
  // One pending decode-error granule at a time.
  a_derr_single :
  assert property (@(posedge clk) disable iff (!rst_n) derr_push_i |-> !dv_q)
  else $error("elb_port_rresp: decode-error granule pushed while one is pending");
`endif

endmodule : elb_port_rresp
