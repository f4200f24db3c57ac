// elb_port_rd_issue: read granules at the address map output of one port.
// Function: a granule with a decode error takes no return-buffer entry and goes to no arbiter:
//   it moves into the pending decode-error register of elb_port_rresp (SLVERR beats there).
//   Any other granule reserves a return-buffer entry (rob_alloc) and is then offered on rd_req
//   with that entry as buf_idx; the entry's table line (ID, beat map) is written at the
//   reservation, and an exclusive read sets its reservation in that cycle. While a
//   decode-error granule is pending, granules with its ID and further decode errors wait, so
//   that R of one ID stays in order.
// Latency: 0: rob_alloc_valid_o and, with rob_alloc_ready_i, rd_req_valid_o in the first cycle
//   the granule is at the map output.
// Handshakes: rob_alloc and rd_req are valid/ready, valid held with a stable payload;
//   rd_req_valid_o and buf_idx follow rob_alloc_ready_i / rob_alloc_idx_i in the reservation
//   cycle, later from a register.
// Flush: decode-error granules are taken and discarded, no reservation is set; other granules
//   complete (their table lines are marked stale by elb_port_rresp).
// Reset: no entry held; the burst's decode-error flag cleared.
module elb_port_rd_issue #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned PORT_IDX = 0,
    parameter type req_t = logic,
    parameter type dram_addr_t = logic,
    parameter type gpl_t = logic,
    localparam int unsigned IW = CFG.axi_id_w,
    localparam int unsigned ROB_W = elb_pkg::rob_idx_w(CFG)
) (
    // Clock, reset, flush
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush_i,
    // Read address map output
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  dram_addr_t             in_addr_i,
    input  logic                   in_decerr_i,
    input  gpl_t                   in_i,
    // Return-buffer reservation
    output logic                   rob_alloc_valid_o,
    output logic       [   IW-1:0] rob_alloc_id_o,
    input  logic                   rob_alloc_ready_i,
    input  logic       [ROB_W-1:0] rob_alloc_idx_i,
    // Read request to the port arbiter
    output logic                   rd_req_valid_o,
    output req_t                   rd_req_o,
    input  logic                   rd_req_ready_i,
    // Entry table write (elb_port_rresp)
    output logic                   tbl_we_o,
    output logic       [ROB_W-1:0] tbl_idx_o,
    // Pending decode-error granule (elb_port_rresp)
    input  logic                   derr_busy_i,
    input  logic       [   IW-1:0] derr_id_i,
    output logic                   derr_push_o,
    // Exclusive reservation set (elb_port_excl), with in_addr_i and in_i
    output logic                   excl_set_o,
    // First decode-error granule of a burst
    output logic                   decerr_o
);

  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);

  logic blocked;
  logic held_q;  // the head granule holds its return-buffer entry
  logic [ROB_W-1:0] held_idx_q;
  logic [ROB_W-1:0] buf_idx;
  logic normal;
  logic alloc_fire;
  logic req_fire;
  logic derr_take;
  logic derr_seen_q;  // a decode-error granule of the current burst was taken

  // A pending decode-error granule holds back later granules of its ID and other decode errors;
  // it can only be set by this stage, so a granule that has started its reservation is never
  // blocked afterwards.
  assign blocked = derr_busy_i && (in_decerr_i || (in_i.id == derr_id_i));
  assign normal = in_valid_i && !in_decerr_i && !blocked;

  assign rob_alloc_valid_o = normal && !held_q;
  assign rob_alloc_id_o = in_i.id;
  assign alloc_fire = rob_alloc_valid_o && rob_alloc_ready_i;

  assign rd_req_valid_o = normal && (held_q || rob_alloc_ready_i);
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign buf_idx = held_q ? held_idx_q : rob_alloc_idx_i;

  assign derr_take = in_valid_i && in_decerr_i && !derr_busy_i;
  assign derr_push_o = derr_take && !flush_i;
  assign in_ready_o = req_fire || derr_take;

  assign tbl_we_o = alloc_fire;
  assign tbl_idx_o = rob_alloc_idx_i;
  assign excl_set_o = alloc_fire && in_i.excl && !flush_i;
  assign decerr_o = derr_take && !derr_seen_q;

  // The beat map and the other flags are for the entry table (elb_port_rresp) and the monitor.
  logic unused_pl;
  assign unused_pl = ^{in_i.bmap, in_i.first, in_i.excl_bad, in_i.len4, in_i.perr, in_i.prot};

  always_comb begin
    rd_req_o = '0;
    rd_req_o.port = PORT_W'(PORT_IDX);
    rd_req_o.id = in_i.id;
    rd_req_o.qos = in_i.qos;
    rd_req_o.cls = elb_pkg::ELB_CLS_LOW;
    rd_req_o.addr = in_addr_i;
    rd_req_o.buf_idx = BUF_W'(buf_idx);
    rd_req_o.full = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (req_fire) begin
      held_q <= 1'b0;
    end else if (alloc_fire) begin
      held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      held_idx_q <= rob_alloc_idx_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_seen_q <= 1'b0;
    end else if (in_ready_o) begin
      derr_seen_q <= !in_i.last && (derr_seen_q || derr_take);
    end
  end

`ifndef SYNTHESIS
  // Reservation handshake: valid held and payload stable until ready; one entry per granule.
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rob_alloc_valid_o && !rob_alloc_ready_i) |=> rob_alloc_valid_o)
  else $error("elb_port_rd_issue: rob_alloc_valid_o dropped before ready");
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rob_alloc_valid_o && !rob_alloc_ready_i) |=> $stable(
      rob_alloc_id_o
  ))
  else $error("elb_port_rd_issue: rob_alloc_id_o changed before ready");
  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !rob_alloc_valid_o)
  else $error("elb_port_rd_issue: second reservation for one granule");
  // Read request handshake: valid held and payload stable until ready.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_req_valid_o && !rd_req_ready_i) |=> rd_req_valid_o)
  else $error("elb_port_rd_issue: rd_req_valid_o dropped before ready");
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_req_valid_o && !rd_req_ready_i) |=> $stable(
      rd_req_o
  ))
  else $error("elb_port_rd_issue: rd_req_o changed before ready");
  // A held entry belongs to a granule that stays at the map output.
  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> (in_valid_i && !in_decerr_i))
  else $error("elb_port_rd_issue: entry held without its granule");
  // Only one decode-error granule is pending at a time.
  a_derr_single :
  assert property (@(posedge clk) disable iff (!rst_n) derr_push_o |-> !derr_busy_i)
  else $error("elb_port_rd_issue: second pending decode-error granule");
`endif

endmodule : elb_port_rd_issue
