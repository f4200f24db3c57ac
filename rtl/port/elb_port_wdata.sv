// elb_port_wdata: write-slot prefetch, granule descriptors and W beat placement of one port.
// Function: every write granule record of the split takes a write-data slot (slot FIFO,
//   filled by wslot_gnt_i) and becomes a descriptor. The assembly places the W beats of the
//   current descriptor into its granule (strobe merge at the beat's bus word) and completes at
//   most one granule per cycle into the wd output register; at the wd transfer the granule's
//   record enters the done FIFO, the input of the write address map.
//   Per cycle the W FIFO head gives one or two beats: both go into the current granule, or the
//   second starts the next descriptor when the first completes the current one (if that
//   descriptor is present and has more than one beat); otherwise the second beat waits. A
//   granule that takes a beat of a W FIFO entry with a parity error is written poisoned.
// Latency: descriptor FIFO 1 cycle; a granule completed in cycle t is offered on wd_o in t + 1;
//   its record is on out_o in the cycle of the wd transfer (done FIFO fall-through).
// Handshakes: valid/ready; wslot_req_o = a record waits and no spare slot (independent of
//   wslot_gnt_i); wd_valid_o needs room in the done FIFO (that room only grows while waiting).
// Flush: records are taken and discarded; the current and queued descriptors are completed
//   without W beats as dropped granules; spare slots are kept for later bursts.
// Reset: no descriptor, no granule, no spare slot; data registers are not reset.
module elb_port_wdata #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type gran_t = logic,
    parameter type wdesc_t = logic,
    parameter type wpair_t = logic,
    parameter type wrec_t = logic,
    parameter type wd_t = logic,
    localparam int unsigned WS_W = elb_pkg::wslot_w(CFG)
) (
    // Clock, reset, flush
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush_i,
    // Granule records from the split
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  gran_t             in_i,
    // Write-data slot allocation
    output logic              wslot_req_o,
    input  logic              wslot_gnt_i,
    input  logic   [WS_W-1:0] wslot_idx_i,
    // W beat pairs from the W FIFO
    input  logic              w_valid_i,
    input  wpair_t            w_i,
    input  logic              w_perr_i,     // the W FIFO head has a parity error
    output logic              w_ready_o,
    // Write-data SRAM
    output logic              wd_valid_o,
    output wd_t               wd_o,
    input  logic              wd_ready_i,
    // Data-complete granules to the write address map
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output wrec_t             out_o,
    // Nothing of a burst held (spare slots excepted)
    output logic              idle_o
);

  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned SW = DW / 8;
  localparam int unsigned GB = elb_pkg::gran_bytes(CFG);
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned GBITS = elb_pkg::gran_bits(CFG);
  localparam int unsigned BPG = elb_pkg::axi_beats_per_gran(CFG);
  localparam int unsigned LANE_W = $clog2(SW);
  localparam int unsigned WIDX_W = GOW - LANE_W;  // bus word index inside a granule
  localparam int unsigned NBW = GOW + 1;
  localparam int unsigned SLOT_DEPTH = 4;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 2;

  typedef logic [WS_W-1:0] slot_t;

  // Granule being assembled: strobes and data.
  typedef struct packed {
    logic [GB-1:0]    strb;
    logic [GBITS-1:0] data;
  } gacc_t;

  // Merges one beat (its strobed bytes) into bus word widx of a granule.
  function automatic gacc_t place(input gacc_t acc, input logic [WIDX_W-1:0] widx,
                                  input logic [DW-1:0] d, input logic [SW-1:0] s);
    gacc_t r;
    r = acc;
    for (int unsigned k = 0; k < BPG; k++) begin
      if (widx == WIDX_W'(k)) begin
        for (int unsigned j = 0; j < SW; j++) begin
          if (s[j]) begin
            r.data[k*DW+j*8+:8] = d[j*8+:8];
            r.strb[k*SW+j] = 1'b1;
          end
        end
      end
    end
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Slot prefetch and descriptors
  // ------------------------------------------------------------------------------------------
  logic slot_valid;
  slot_t slot_head;
  logic slot_in_ready;
  logic [$clog2(SLOT_DEPTH+1)-1:0] slot_cnt;
  logic desc_push;
  logic desc_in_ready;
  wdesc_t desc_in;
  logic nxt_valid;  // head of the descriptor FIFO: the granule after the current one
  wdesc_t nxt;
  logic desc_pop;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_cnt;

  assign wslot_req_o = in_valid_i && !flush_i && (slot_cnt == '0);
  assign desc_push   = in_valid_i && !flush_i && slot_valid && desc_in_ready;
  assign in_ready_o  = flush_i || (slot_valid && desc_in_ready);

  always_comb begin
    desc_in = '0;
    desc_in.g = in_i;
    desc_in.slot = slot_head;
  end

  elb_fifo_sync #(
      .T           (slot_t),
      .DEPTH       (SLOT_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_slot_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wslot_gnt_i),
      .in_ready_o (slot_in_ready),
      .in_data_i  (wslot_idx_i),
      .out_valid_o(slot_valid),
      .out_ready_i(desc_push),
      .out_data_o (slot_head),
      .count_o    (slot_cnt)
  );

  elb_fifo_sync #(
      .T           (wdesc_t),
      .DEPTH       (DESC_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (desc_push),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in),
      .out_valid_o(nxt_valid),
      .out_ready_i(desc_pop),
      .out_data_o (nxt),
      .count_o    (desc_cnt)
  );

  // ------------------------------------------------------------------------------------------
  // Assembly state
  // ------------------------------------------------------------------------------------------
  logic cur_valid_q;
  wdesc_t cur_q;
  logic [NBW-1:0] cnt_q;  // beats of the current granule taken
  logic [GOW-1:0] addr_q;  // offset of the current granule's next beat
  gacc_t acc_q;
  logic werr_q;  // a beat of the current granule came from a W FIFO entry with a parity error
  logic half_q;  // the first beat of the W FIFO head entry is already taken

  // Output register (wd) and its record
  logic out_valid_q;
  wd_t wd_q;
  wrec_t rec_q;
  logic wd_fire;
  logic done_in_ready;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_cnt;

  // Beats the W FIFO head still offers: e0 always, e1 for the second beat of a pair.
  logic [DW-1:0] e0_data;
  logic [SW-1:0] e0_strb;
  logic [DW-1:0] e1_data;
  logic [SW-1:0] e1_strb;
  logic hv;  // a beat is there for the current granule
  logic e1_v;

  assign e0_data = half_q ? w_i.b1.data : w_i.b0.data;
  assign e0_strb = half_q ? w_i.b1.strb : w_i.b0.strb;
  assign e1_data = w_i.b1.data;
  assign e1_strb = w_i.b1.strb;
  assign hv = cur_valid_q && w_valid_i && !flush_i;
  assign e1_v = hv && !half_q && w_i.two;

  // Beat offsets: a0 current beat, a1 the next, a2 the one after; an1 after the first beat of
  // the next descriptor.
  logic [GOW-1:0] a0;
  logic [GOW-1:0] a1;
  logic [GOW-1:0] a2;
  logic [GOW-1:0] an1;

  assign a0 = addr_q;

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step_a1 (
      .a_i    (a0),
      .size_i (cur_q.g.pl.bmap.size),
      .wmask_i(cur_q.g.pl.bmap.wmask),
      .next_o (a1)
  );

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step_a2 (
      .a_i    (a1),
      .size_i (cur_q.g.pl.bmap.size),
      .wmask_i(cur_q.g.pl.bmap.wmask),
      .next_o (a2)
  );

  elb_port_beat_step #(
      .CFG(CFG)
  ) u_step_an1 (
      .a_i    (nxt.g.pl.bmap.offs),
      .size_i (nxt.g.pl.bmap.size),
      .wmask_i(nxt.g.pl.bmap.wmask),
      .next_o (an1)
  );

  // Merged granules: m0 = current + e0, m01 = m0 + e1, mn = e1 as first beat of the next.
  gacc_t m0;
  gacc_t m01;
  gacc_t mn;
  gacc_t acc_clear;

  always_comb begin
    acc_clear = acc_q;
    acc_clear.strb = '0;
    m0 = place(acc_q, a0[GOW-1:LANE_W], e0_data, e0_strb);
    m01 = place(m0, a1[GOW-1:LANE_W], e1_data, e1_strb);
    mn = place(acc_clear, nxt.g.pl.bmap.offs[GOW-1:LANE_W], e1_data, e1_strb);
  end

  // ------------------------------------------------------------------------------------------
  // Per-cycle decision: which beats are taken, whether a granule completes
  // ------------------------------------------------------------------------------------------
  logic [NBW-1:0] cnt1;
  logic [NBW-1:0] cnt2;
  logic k0;  // e0 completes the current granule
  logic k1;  // e0 and e1 together complete it
  logic nxt_multi;  // the next descriptor exists and needs more than one beat
  logic close_a;  // completed by e1 (both beats in the current granule)
  logic close_b;  // completed by e0
  logic close_f;  // completed by the flush, without beats
  logic close;
  logic out_free;
  logic step_ok;  // no completion waits for the output register
  logic start_nx;  // e1 starts the next descriptor
  logic use_e1;
  logic take;  // beats are taken this cycle

  assign cnt1 = cnt_q + NBW'(1);
  assign cnt2 = cnt_q + NBW'(2);
  assign k0 = (cnt1 == cur_q.g.pl.bmap.nbeats);
  assign k1 = (cnt2 == cur_q.g.pl.bmap.nbeats);
  assign nxt_multi = nxt_valid && (nxt.g.pl.bmap.nbeats != NBW'(1));
  assign close_a = hv && !k0 && e1_v && k1;
  assign close_b = hv && k0;
  assign close_f = flush_i && cur_valid_q;
  assign close = close_a || close_b || close_f;
  assign out_free = !out_valid_q || wd_fire;
  assign step_ok = !close || out_free;
  assign start_nx = close_b && e1_v && nxt_multi;
  assign use_e1 = (hv && !k0 && e1_v) || start_nx;
  assign take = hv && step_ok;
  assign desc_pop = step_ok && nxt_valid && (close || !cur_valid_q);

  // The W FIFO entry leaves once none of its beats is left.
  assign w_ready_o = take && (!e1_v || use_e1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (flush_i) begin
      half_q <= 1'b0;
    end else if (take && e1_v && !use_e1) begin
      half_q <= 1'b1;
    end else if (w_ready_o) begin
      half_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (step_ok && (close || !cur_valid_q)) begin
      cur_valid_q <= nxt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      cur_q <= nxt;
    end
  end

  // Current granule: beats merged, or restarted from the next descriptor.
  always_ff @(posedge clk) begin
    if (step_ok) begin
      if (close || !cur_valid_q) begin
        if (start_nx) begin
          acc_q  <= mn;
          cnt_q  <= NBW'(1);
          addr_q <= an1;
          werr_q <= w_perr_i;
        end else begin
          acc_q  <= acc_clear;
          cnt_q  <= '0;
          addr_q <= nxt.g.pl.bmap.offs;
          werr_q <= 1'b0;
        end
      end else if (hv) begin
        acc_q  <= e1_v ? m01 : m0;
        cnt_q  <= e1_v ? cnt2 : cnt1;
        addr_q <= e1_v ? a2 : a1;
        werr_q <= werr_q || w_perr_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Completed granule: wd output register and done FIFO
  // ------------------------------------------------------------------------------------------
  gacc_t done_acc;
  logic  done_werr;
  logic  close_go;

  assign done_acc  = close_a ? m01 : (close_b ? m0 : acc_q);
  // Parity error of a beat in the completed granule, those of this cycle included.
  assign done_werr = werr_q || ((close_a || close_b) && w_perr_i);
  assign close_go  = close && step_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (close_go) begin
      out_valid_q <= 1'b1;
    end else if (wd_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  wd_t   wd_d;
  wrec_t rec_d;

  // A flushed granule is dropped: written into its slot with the strobes it has, then freed.
  always_comb begin
    wd_d = '0;
    wd_d.slot = cur_q.slot;
    wd_d.poison = done_werr;
    wd_d.strb = done_acc.strb;
    wd_d.data = done_acc.data;
    rec_d = '0;
    rec_d.addr = cur_q.g.addr;
    rec_d.pl.g = cur_q.g.pl;
    rec_d.pl.slot = cur_q.slot;
    rec_d.pl.full = &done_acc.strb;
    rec_d.pl.drop = cur_q.g.pl.excl_bad || flush_i;
    rec_d.pl.werr = done_werr;
  end

  always_ff @(posedge clk) begin
    if (close_go) begin
      wd_q  <= wd_d;
      rec_q <= rec_d;
    end
  end

  assign wd_valid_o = out_valid_q && done_in_ready;
  assign wd_o = wd_q;
  assign wd_fire = wd_valid_o && wd_ready_i;

  elb_fifo_sync #(
      .T           (wrec_t),
      .DEPTH       (DONE_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_done_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wd_fire),
      .in_ready_o (done_in_ready),
      .in_data_i  (rec_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (done_cnt)
  );

  assign idle_o = !cur_valid_q && !nxt_valid && !out_valid_q && (done_cnt == '0)
      && (desc_cnt == '0);

`ifndef SYNTHESIS
  // The slot FIFO always has room for a grant (at most one spare slot is asked for).
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) wslot_gnt_i |-> slot_in_ready)
  else $error("elb_port_wdata: slot grant with the slot FIFO full");
  // A descriptor is only formed with a slot.
  a_desc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> slot_valid)
  else $error("elb_port_wdata: descriptor without a slot");
  // The current granule never holds all its beats without being completed.
  a_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q |-> (cnt_q < cur_q.g.pl.bmap.nbeats))
  else $error("elb_port_wdata: beat count of the current granule out of range");
  // WLAST sits on the final beat of the burst's last granule.
  a_wlast_e0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (close_b && step_ok && cur_q.g.pl.last) |-> ((half_q || !w_i.two) && w_i.last))
  else $error("elb_port_wdata: burst's final beat without WLAST");
  a_wlast_e1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (close_a && step_ok && cur_q.g.pl.last) |-> w_i.last)
  else $error("elb_port_wdata: burst's final beat without WLAST");
  // wd handshake: valid held and payload stable until ready.
  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_valid_o && !wd_ready_i) |=> wd_valid_o)
  else $error("elb_port_wdata: wd_valid_o dropped before wd_ready_i");
  a_wd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_valid_o && !wd_ready_i) |=> $stable(
      wd_o
  ))
  else $error("elb_port_wdata: wd_o changed before wd_ready_i");
  // A completion never overwrites a granule still waiting for the SRAM.
  a_out_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) close_go |-> out_free)
  else $error("elb_port_wdata: wd register overwritten");
`endif

endmodule : elb_port_wdata
