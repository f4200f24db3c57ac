// elb_ecc_rel: release of the ECC results of DFI reads (doc/units/ecc.rst, "Reporting once").
// Function: the result of every decoded DFI read (fault pulse, log record, scrub result) waits
//   in a FIFO, in fill order, until its read leaves the safety monitor's replay buffer
//   (rd_leave_i, one per read, in the same order), and is reported then, one per cycle. A read
//   still in the buffer at a CA parity alert is delivered again by the replay: the start of each
//   replay (rising rp_drive_i) drops every result not yet released, also those still in the two
//   decode stages; the resume (sequence end without a stop) releases every result, also those of
//   the next two fills. An uncorrectable stop or an init start drops what is not released.
// Latency: rd_leave_i in t -> report in t + 2 (release count register, then registered
//   outputs) when no older result waits; the release event needs the read's fill in t - 1 or
//   earlier.
// Handshakes: none. Outputs are one-cycle pulses; push_o: this cycle's fill is kept in the FIFO
//   entry push_idx_o; rel_valid_o / rel_idx_o: the entry reported with this cycle's outputs.
module elb_ecc_rel #(
    parameter  int unsigned DEPTH  = 20,
    parameter  int unsigned ADDR_W = 32,
    localparam int unsigned IDX_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic                              clk,
    input  logic                              rst_n,
    // Decoded granule (fill) and the two decode stages ahead of it
    input  logic                              fill_valid_i,
    input  logic                              fill_scrub_i,
    input  logic                              fill_ce_i,
    input  logic                              fill_ue_i,
    input  elb_pkg::elb_ecc_log_t             fill_log_i,
    input  logic                              dec_valid_i,
    input  logic                              s1_valid_i,
    // Safety monitor: read left the replay buffer, replay runs, sequence runs, stop; init start
    input  logic                              rd_leave_i,
    input  logic                              rp_drive_i,
    input  logic                              rp_active_i,
    input  logic                              stop_i,
    input  logic                              init_start_i,
    // Reports
    output logic                              flt_ce_o,
    output logic                              flt_ue_o,
    output elb_pkg::elb_ecc_log_t             log_o,
    output logic                              scrub_valid_o,
    output logic                              scrub_ce_o,
    output logic                              scrub_ue_o,
    // This cycle's fill kept and its FIFO entry; entry released with this cycle's reports; drop
    // of all results not released
    output logic                              push_o,
    output logic                  [IDX_W-1:0] push_idx_o,
    output logic                              rel_valid_o,
    output logic                  [IDX_W-1:0] rel_idx_o,
    output logic                              drop_all_o
);

  if (DEPTH < 4) begin : g_chk_depth
    $error("elb_ecc_rel: DEPTH must be at least 4");
  end
  if (ADDR_W > 40) begin : g_chk_addr
    $error("elb_ecc_rel: ADDR_W wider than the log address field");
  end

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    logic scrub;
    logic ce;
    logic ue;
    logic log_valid;
    logic log_ue;
    elb_pkg::elb_ecc_cls_e cls;
    logic [ADDR_W-1:0] addr;
    logic [7:0] beat;
    logic [7:0] syndrome;
  } res_t;

  function automatic idx_t inc(input idx_t i);
    return (32'(i) == DEPTH - 1) ? '0 : i + idx_t'(1);
  endfunction

  function automatic idx_t add(input idx_t i, input cnt_t n);
    logic [CNT_W:0] s;
    s = (CNT_W + 1)'(i) + (CNT_W + 1)'(n);
    return (32'(s) >= DEPTH) ? idx_t'(32'(s) - DEPTH) : idx_t'(s);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------------------------------
  logic drive_q;
  logic active_q;
  logic [1:0] kill_q;  // fills still to come that a drop removed in the decode stages
  logic [1:0] all_q;  // the resume also releases the fills of the next two cycles
  logic drop;
  logic drop_stop;
  logic resume;
  logic rel_all;

  // A replay starts (each attempt), an uncorrectable stop, an init start.
  assign drop_stop = stop_i || init_start_i;
  assign drop = (rp_drive_i && !drive_q) || drop_stop;
  assign resume = active_q && !rp_active_i && !stop_i;
  assign rel_all = resume || (all_q != '0);

  // ------------------------------------------------------------------------------------------
  // FIFO in fill order with a count of released entries at its head
  // ------------------------------------------------------------------------------------------
  res_t [DEPTH-1:0] mem_q;
  idx_t wp_q;
  idx_t rp_q;
  cnt_t cnt_q;
  cnt_t crd_q;  // released entries from the head, at most cnt_q
  logic push;
  logic pop;
  logic full;
  res_t res_in;
  cnt_t cnt_pop;
  cnt_t crd_pop;
  cnt_t cnt_next;
  cnt_t crd_next;

  assign full = (32'(cnt_q) == DEPTH);
  assign push = fill_valid_i && !drop && (kill_q == '0);
  // A full FIFO reports its head at once (only a replay of more reads than the replay buffer
  // holds, with held reads of the write-CRC retry, can fill it).
  assign pop  = (cnt_q != '0) && ((crd_q != '0) || (full && push));

  always_comb begin
    res_in = '0;
    res_in.scrub = fill_scrub_i;
    res_in.ce = fill_ce_i;
    res_in.ue = fill_ue_i;
    res_in.log_valid = fill_log_i.valid;
    res_in.log_ue = fill_log_i.ue;
    res_in.cls = fill_log_i.cls;
    res_in.addr = fill_log_i.addr[ADDR_W-1:0];
    res_in.beat = fill_log_i.beat;
    res_in.syndrome = fill_log_i.syndrome;
  end

  always_comb begin
    cnt_pop  = cnt_q - cnt_t'(pop);
    crd_pop  = crd_q - cnt_t'(pop && (crd_q != '0));
    cnt_next = cnt_pop + cnt_t'(push);
    if (drop) begin
      // Released entries stay; the others are delivered again (or lost with the stop).
      cnt_next = crd_pop;
      crd_next = crd_pop;
    end else if (rel_all) begin
      crd_next = cnt_next;
    end else begin
      crd_next = crd_pop + cnt_t'(rd_leave_i && (crd_pop < cnt_pop));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q <= '0;
      rp_q <= '0;
      cnt_q <= '0;
      crd_q <= '0;
      drive_q <= 1'b0;
      active_q <= 1'b0;
      kill_q <= '0;
      all_q <= '0;
    end else begin
      rp_q <= pop ? inc(rp_q) : rp_q;
      if (drop) begin
        wp_q <= add(pop ? inc(rp_q) : rp_q, crd_pop);
      end else if (push) begin
        wp_q <= inc(wp_q);
      end
      cnt_q <= cnt_next;
      crd_q <= crd_next;
      drive_q <= rp_drive_i;
      active_q <= rp_active_i;
      if (drop) begin
        kill_q <= 2'(dec_valid_i) + 2'(s1_valid_i);
      end else if (fill_valid_i && (kill_q != '0)) begin
        kill_q <= kill_q - 2'd1;
      end
      all_q <= {all_q[0], resume};
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wp_q] <= res_in;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reports (registered)
  // ------------------------------------------------------------------------------------------
  res_t out;
  logic out_valid_q;
  res_t out_q;
  idx_t out_idx_q;

  assign out = mem_q[rp_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_q <= out;
      out_idx_q <= rp_q;
    end
  end

  always_comb begin
    log_o = '0;
    if (out_valid_q && out_q.log_valid) begin
      log_o.valid = 1'b1;
      log_o.ue = out_q.log_ue;
      log_o.cls = out_q.cls;
      log_o.addr = 40'(out_q.addr);
      log_o.beat = out_q.beat;
      log_o.syndrome = out_q.syndrome;
    end
  end

  assign flt_ce_o = out_valid_q && out_q.ce;
  assign flt_ue_o = out_valid_q && out_q.ue;
  assign scrub_valid_o = out_valid_q && out_q.scrub;
  assign scrub_ce_o = out_valid_q && out_q.scrub && out_q.ce;
  assign scrub_ue_o = out_valid_q && out_q.scrub && out_q.ue;
  assign push_o = push;
  assign push_idx_o = wp_q;
  assign rel_valid_o = out_valid_q;
  assign rel_idx_o = out_idx_q;
  assign drop_all_o = drop_stop;

  // The log record's address bits above ADDR_W are zero (the decoder packs it right-aligned).
  logic unused;
  assign unused = ^fill_log_i.addr;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_crd_bound :
  assert property (@(posedge clk) disable iff (!rst_n) crd_q <= cnt_q)
  else $error("elb_ecc_rel: more released results than results waiting");

  a_cnt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cnt_q) <= DEPTH)
  else $error("elb_ecc_rel: result FIFO over its depth");

  a_wp_rp :
  assert property (@(posedge clk) disable iff (!rst_n) add(rp_q, cnt_q) == wp_q)
  else $error("elb_ecc_rel: FIFO pointers differ from its count");

  // A read leaves the replay buffer only after its fill: a release finds its result waiting
  // (outside a sequence, where no result is dropped).
  a_leave_has_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_leave_i && !rp_active_i && !active_q && !drop && (all_q == '0)) |-> (crd_pop < cnt_pop))
  else $error("elb_ecc_rel: a read left the replay buffer without a result waiting");

  a_log_has_fault :
  assert property (@(posedge clk) disable iff (!rst_n) log_o.valid |-> (flt_ce_o || flt_ue_o))
  else $error("elb_ecc_rel: log record without its fault pulse");
`endif

endmodule : elb_ecc_rel
