// fv_dbuf_wslot: formal harness of the write-data slot allocator elb_dbuf_wslot (NP = 3 ports,
// NS = 4 slots) for SymbiYosys (elb_dbuf_wslot.sby). The allocator's credit properties are the
// properties: each port's slot count (its quota credit) stays within 0..NS, equals the busy
// slots it owns (a credit is taken by one grant and returned by one free), and a grant is made
// only below the port's quota and of a free slot. Requests and quotas (changing at any time)
// are free. The harness assumes reset in the first cycle and the free rules of the allocator:
// a port frees only a busy slot it owns, the write path and the deferred free only busy slots,
// and no slot is freed twice in one cycle.
module fv_dbuf_wslot (
    // Clock, reset
    input logic            clk,
    input logic            rst_n,
    // Quotas and requests
    input logic [2:0][2:0] quota_i,
    input logic [2:0]      req_i,
    // Frees
    input logic [2:0]      port_free_valid_i,
    input logic [2:0][1:0] port_free_idx_i,
    input logic            wr_free_valid_i,
    input logic [1:0]      wr_free_idx_i,
    input logic            late_free_valid_i,
    input logic [1:0]      late_free_idx_i
);
  localparam int unsigned NP = 3;
  localparam int unsigned NS = 4;

  logic [NP-1:0] gnt;
  logic [1:0] idx;
  logic [NS-1:0] busy;
  logic [NS-1:0][1:0] owner;
  logic first_q = 1'b1;  // formal only: the first cycle of the trace

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (wr_free_valid_i) assume (busy[wr_free_idx_i]);
    if (late_free_valid_i) assume (busy[late_free_idx_i]);
    if (wr_free_valid_i && late_free_valid_i) assume (wr_free_idx_i != late_free_idx_i);
    for (int p = 0; p < NP; p++) begin
      if (port_free_valid_i[p]) begin
        assume (busy[port_free_idx_i[p]] && (owner[port_free_idx_i[p]] == 2'(p)));
        assume (!(wr_free_valid_i && (wr_free_idx_i == port_free_idx_i[p])));
        assume (!(late_free_valid_i && (late_free_idx_i == port_free_idx_i[p])));
      end
      for (int q = p + 1; q < NP; q++) begin
        if (port_free_valid_i[p] && port_free_valid_i[q]) begin
          assume (port_free_idx_i[p] != port_free_idx_i[q]);
        end
      end
    end
  end

  elb_dbuf_wslot #(
      .NP     (NP),
      .NS     (NS),
      .QUOTA_W(3)
  ) u_wslot (
      .clk              (clk),
      .rst_n            (rst_n),
      .quota_i          (quota_i),
      .req_i            (req_i),
      .gnt_o            (gnt),
      .idx_o            (idx),
      .port_free_valid_i(port_free_valid_i),
      .port_free_idx_i  (port_free_idx_i),
      .wr_free_valid_i  (wr_free_valid_i),
      .wr_free_idx_i    (wr_free_idx_i),
      .late_free_valid_i(late_free_valid_i),
      .late_free_idx_i  (late_free_idx_i),
      .busy_o           (busy),
      .owner_o          (owner)
  );

  logic unused_gnt;
  assign unused_gnt = ^{gnt, idx};
endmodule : fv_dbuf_wslot
