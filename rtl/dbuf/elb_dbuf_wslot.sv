// elb_dbuf_wslot: write data slot allocator with a per-port quota (doc/units/dbuf.rst).
//
// Function: keeps a free bit and an owner port per slot and the number of slots each port
//   holds. A port is eligible when it requests, holds fewer slots than its quota and a slot is
//   free; a round-robin arbiter grants one eligible port per cycle the lowest-numbered free
//   slot. Slots are freed by the DFI write path (its read with free = 1, or that free deferred
//   until the forwarding read of the slot) and by their owner port; every port, the write path
//   and the deferred free may each free one slot per cycle.
// Latency: gnt_o is combinational from req_i and registered state; a slot freed in cycle t is
//   grantable from t + 1; a granted slot is counted from t + 1.
// Handshakes: req_i is a level; gnt_o is a one-cycle grant (one-hot or zero) with idx_o.
module elb_dbuf_wslot #(
    parameter int unsigned NP      = 6,   // ports
    parameter int unsigned NS      = 32,  // slots
    parameter int unsigned QUOTA_W = 6    // width of a quota value
) (
    // Clock and reset
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Quotas (slots a port may hold)
    input  logic [                NP-1:0][           QUOTA_W-1:0] quota_i,
    // Slot requests and grants
    input  logic [                NP-1:0]                         req_i,
    output logic [                NP-1:0]                         gnt_o,
    output logic [elb_pkg::idx_w(NS)-1:0]                         idx_o,
    // Frees by the owner port
    input  logic [                NP-1:0]                         port_free_valid_i,
    input  logic [                NP-1:0][elb_pkg::idx_w(NS)-1:0] port_free_idx_i,
    // Free by the DFI write path, and a write-path free deferred for a forwarding read
    input  logic                                                  wr_free_valid_i,
    input  logic [elb_pkg::idx_w(NS)-1:0]                         wr_free_idx_i,
    input  logic                                                  late_free_valid_i,
    input  logic [elb_pkg::idx_w(NS)-1:0]                         late_free_idx_i,
    // Slot state (for the checks of the other parts)
    output logic [                NS-1:0]                         busy_o,
    output logic [                NS-1:0][elb_pkg::idx_w(NP)-1:0] owner_o
);

  localparam int unsigned SLOT_W = elb_pkg::idx_w(NS);
  localparam int unsigned PORT_W = elb_pkg::idx_w(NP);
  localparam int unsigned CNT_W = $clog2(NS + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if (NP < 1) begin : g_chk_np
    $error("elb_dbuf_wslot: NP must be >= 1, got %0d", NP);
  end
  if (NS < 2) begin : g_chk_ns
    $error("elb_dbuf_wslot: NS must be >= 2, got %0d", NS);
  end

  logic [NS-1:0] free_q;
  port_t [NS-1:0] owner_q;
  cnt_t [NP-1:0] held_q;

  logic any_free;
  slot_t first_free;
  logic [NP-1:0] eligible;
  logic [NP-1:0] arb_gnt;
  port_t arb_idx;
  logic grant;
  logic [NS-1:0] alloc_mask;
  logic [NS-1:0] free_mask;
  logic [NP-1:0] wr_free_of_port;
  logic [NP-1:0] late_free_of_port;

  // ------------------------------------------------------------------------------------------
  // Grant
  // ------------------------------------------------------------------------------------------
  assign any_free = |free_q;

  // Lowest-numbered free slot (searched from the top so the lowest wins).
  always_comb begin
    first_free = '0;
    for (int s = NS - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        first_free = slot_t'(s);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      eligible[p] = req_i[p] && any_free && (32'(held_q[p]) < 32'(quota_i[p]));
    end
  end

  elb_arb_rr #(
      .N(NP)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (eligible),
      .advance_i(grant),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  assign grant = |arb_gnt;
  assign gnt_o = arb_gnt;
  assign idx_o = first_free;

  // ------------------------------------------------------------------------------------------
  // Free list
  // ------------------------------------------------------------------------------------------
  always_comb begin
    alloc_mask = '0;
    if (grant) begin
      alloc_mask[first_free] = 1'b1;
    end
  end

  always_comb begin
    free_mask = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (port_free_valid_i[p]) begin
        free_mask[port_free_idx_i[p]] = 1'b1;
      end
    end
    if (wr_free_valid_i) begin
      free_mask[wr_free_idx_i] = 1'b1;
    end
    if (late_free_valid_i) begin
      free_mask[late_free_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~alloc_mask) | free_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (grant) begin
      owner_q[first_free] <= arb_idx;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Slots held per port: + grant - own free - write-path frees of slots it owns
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      wr_free_of_port[p]   = wr_free_valid_i && (owner_q[wr_free_idx_i] == port_t'(p));
      late_free_of_port[p] = late_free_valid_i && (owner_q[late_free_idx_i] == port_t'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        held_q[p] <= held_q[p] + cnt_t'(arb_gnt[p]) - cnt_t'(port_free_valid_i[p])
            - cnt_t'(wr_free_of_port[p]) - cnt_t'(late_free_of_port[p]);
      end
    end
  end

  assign busy_o  = ~free_q;
  assign owner_o = owner_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o))
  else $error("elb_dbuf_wslot: grant not one-hot");

  a_gnt_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> free_q[first_free])
  else $error("elb_dbuf_wslot: granted slot is not free");

  a_gnt_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> (32'(held_q[arb_idx]) < 32'(quota_i[arb_idx])))
  else $error("elb_dbuf_wslot: grant beyond the quota");

  a_wr_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_free_valid_i |-> !free_q[wr_free_idx_i])
  else $error("elb_dbuf_wslot: write path frees a free slot");

  a_late_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_free_valid_i |-> !free_q[late_free_idx_i])
  else $error("elb_dbuf_wslot: deferred free of a free slot");

  a_late_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (late_free_valid_i && wr_free_valid_i) |-> (late_free_idx_i != wr_free_idx_i))
  else $error("elb_dbuf_wslot: deferred and write-path free of one slot");

  for (genvar p = 0; p < NP; p++) begin : g_chk_port
    a_port_free_own :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_free_valid_i[p] |->
        (!free_q[port_free_idx_i[p]] && (owner_q[port_free_idx_i[p]] == port_t'(p))))
    else $error("elb_dbuf_wslot: port %0d frees a slot it does not hold", p);

    a_port_free_not_twice :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_free_valid_i[p] |-> !((wr_free_valid_i && (wr_free_idx_i == port_free_idx_i[p])) ||
        (late_free_valid_i && (late_free_idx_i == port_free_idx_i[p]))))
    else $error("elb_dbuf_wslot: port %0d and the write path free one slot", p);

    a_held_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q[p]) <= NS)
    else $error("elb_dbuf_wslot: slot count of port %0d out of range", p);

    a_held_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(held_q[p]) + 32'(arb_gnt[p])) >=
        (32'(port_free_valid_i[p]) + 32'(wr_free_of_port[p]) + 32'(late_free_of_port[p])))
    else $error("elb_dbuf_wslot: port %0d frees more slots than it holds", p);
  end

  for (genvar p = 0; p < NP; p++) begin : g_chk_port_pair
    for (genvar q = p + 1; q < NP; q++) begin : g_other
      a_port_free_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (port_free_valid_i[p] && port_free_valid_i[q]) |->
          (port_free_idx_i[p] != port_free_idx_i[q]))
      else $error("elb_dbuf_wslot: ports %0d and %0d free one slot", p, q);
    end
  end
`endif

  // Credit properties, each one clocked expression: proved by the formal harness
  // (dv/formal/dbuf_wslot reads this file with FORMAL and SYNTHESIS defined) and simulated.
  // held_q[p] always equals the busy slots that port p owns: a credit is taken by one grant and
  // returned by one free.
`ifdef FORMAL
  `define ELB_WSLOT_CREDIT_CHK
`elsif SYNTHESIS
`else
  `define ELB_WSLOT_CREDIT_CHK
`endif
`ifdef ELB_WSLOT_CREDIT_CHK
  for (genvar p = 0; p < NP; p++) begin : g_credit_chk
    cnt_t owned;

    always_comb begin
      owned = '0;
      for (int unsigned s = 0; s < NS; s++) begin
        owned += cnt_t'(!free_q[s] && (owner_q[s] == port_t'(p)));
      end
    end

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q[p]) <= NS)
    else $error("elb_dbuf_wslot: credits of port %0d above the slot count", p);

    a_credit_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(held_q[p]) + 32'(arb_gnt[p])) >=
        (32'(port_free_valid_i[p]) + 32'(wr_free_of_port[p]) + 32'(late_free_of_port[p])))
    else $error("elb_dbuf_wslot: port %0d returns more credits than it holds", p);

    a_credit_owned :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[p] == owned)
    else $error("elb_dbuf_wslot: credits of port %0d differ from the slots it owns", p);

    a_credit_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
      !arb_gnt[p] || (32'(held_q[p]) < 32'(quota_i[p])))
    else $error("elb_dbuf_wslot: port %0d granted beyond its quota", p);
  end

  a_credit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !grant || free_q[first_free])
  else $error("elb_dbuf_wslot: granted slot is not free");
  `undef ELB_WSLOT_CREDIT_CHK
`endif

endmodule : elb_dbuf_wslot
