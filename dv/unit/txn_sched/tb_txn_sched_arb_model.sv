// tb_txn_sched_arb_model: port-arbiter side of the transaction scheduler unit test. Offers up to
// one read and one write granule per cycle with random payloads (address from a small row and
// column set per bank so that row hits and same-address accesses are frequent), and keeps the
// return-buffer indices (per port) and the write-data slots that the offers carry unique among
// the requests in flight. Offers change freely while ready is low; a transfer is valid & ready.
// A read index is freed when its entry retires (column command or forwarding transfer); a slot
// when the data-buffer model reports its read. Reset frees everything. Read reserve, as the port
// arbiter applies it: a read of class NORMAL or LOW is offered only while rd_free_i is above
// reserve_i (combinational, so the read valid may drop while the pool's ready is low).
`include "elb_typedefs.svh"

module tb_txn_sched_arb_model #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type req_t = logic,
    parameter type col_issue_t = logic,
    parameter type fwd_req_t = logic
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  tb_txn_sched_pkg::knobs_t       knobs_i,
    input  logic                           en_i,
    input  logic                     [6:0] reserve_i,
    input  logic                     [7:0] rd_free_i,
    // Insertion
    output logic                           ins_rd_valid_o,
    output req_t                           ins_rd_o,
    input  logic                           ins_rd_ready_i,
    output logic                           ins_wr_valid_o,
    output req_t                           ins_wr_o,
    input  logic                           ins_wr_ready_i,
    // Retirements seen on the scheduler's outputs and inputs
    input  col_issue_t                     col_issue_i,
    input  logic                           fwd_valid_i,
    input  fwd_req_t                       fwd_i,
    input  logic                           fwd_ready_i,
    input  logic                           slot_free_valid_i,
    input  logic                     [7:0] slot_free_i,
    // Statistics
    output int unsigned                    n_ins_o
);
  import elb_pkg::*;
  import tb_txn_sched_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned NBG = CFG.num_bg;
  localparam int unsigned NROB = CFG.rob_depth;
  localparam int unsigned NSLOT = CFG.wr_pool;

  bit rob_busy[NP][NROB];
  bit slot_busy[NSLOT];
  logic rd_offer_q;

  // The unused class code 3 counts as HIGH, as in the arbiter.
  assign ins_rd_valid_o = rd_offer_q && (ins_rd_o.cls == ELB_CLS_HIGH ||
      ins_rd_o.cls == elb_qos_cls_e'(2'd3) || (rd_free_i > 8'(reserve_i)));

  int unsigned n_wr;

  int unsigned rr_last;  // bank of the last request with knobs_i.rr_banks

  function automatic elb_dram_addr_t rand_addr(input bit write);
    elb_dram_addr_t a;
    int unsigned b;
    int unsigned tries;
    b = $urandom % NB;
    tries = 0;
    while (!knobs_i.bank_mask[b] && tries < 200) begin
      b = $urandom % NB;
      tries++;
    end
    if (knobs_i.rr_banks != 0) begin
      // The next bank of the mask after the last one, so that every bank gets requests.
      for (int unsigned i = 1; i <= NB; i++) begin
        if (knobs_i.bank_mask[(rr_last+i)%NB]) begin
          b = (rr_last + i) % NB;
          break;
        end
      end
      rr_last = b;
    end
    if (!knobs_i.bank_mask[b]) b = 0;
    a = '0;
    a.ba = ELB_BA_W'(b % BPG);
    a.bg = ELB_BG_W'((b / BPG) % NBG);
    a.rank = ELB_RANK_W'(b / (BPG * NBG));
    a.row = ELB_ROW_W'(b * 37 + ($urandom % knobs_i.nrows));
    a.col = ELB_GCOL_W'($urandom % knobs_i.ncols);
    if (knobs_i.split_cols != 0) a.col = ELB_GCOL_W'((($urandom % knobs_i.ncols) & ~1) | write);
    return a;
  endfunction

  // A free return-buffer index of a random port, or -1.
  function automatic int pick_rob(output int unsigned port);
    int unsigned p0;
    int unsigned i0;
    p0 = $urandom % NP;
    for (int unsigned dp = 0; dp < NP; dp++) begin
      port = (p0 + dp) % NP;
      i0   = $urandom % NROB;
      for (int unsigned di = 0; di < NROB; di++) begin
        if (!rob_busy[port][(i0+di)%NROB]) return int'((i0 + di) % NROB);
      end
    end
    return -1;
  endfunction

  function automatic int pick_slot();
    int unsigned s0;
    s0 = $urandom % NSLOT;
    for (int unsigned d = 0; d < NSLOT; d++) begin
      if (!slot_busy[(s0+d)%NSLOT]) return int'((s0 + d) % NSLOT);
    end
    return -1;
  endfunction

  function automatic bit budget_left();
    return (knobs_i.max_ins == 0) || (n_ins_o < knobs_i.max_ins);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) for (int i = 0; i < NROB; i++) rob_busy[p][i] = 1'b0;
      for (int s = 0; s < NSLOT; s++) slot_busy[s] = 1'b0;
      rd_offer_q <= 1'b0;
      ins_wr_valid_o <= 1'b0;
      ins_rd_o <= '0;
      ins_wr_o <= '0;
      n_ins_o <= 0;
      n_wr = 0;
    end else begin
      int unsigned n;
      int unsigned port;
      int idx;
      req_t r;
      n = n_ins_o;
      // Frees of this cycle (guarded: a wrong index from the design is reported by the checker).
      if (col_issue_i.valid && !col_issue_i.req.write &&
          (col_issue_i.cmd == ELB_CMD_RD || col_issue_i.cmd == ELB_CMD_RDA)) begin
        if (int'(col_issue_i.req.port) < NP && int'(col_issue_i.req.buf_idx) < NROB)
          rob_busy[col_issue_i.req.port][col_issue_i.req.buf_idx] = 1'b0;
      end
      if (fwd_valid_i && fwd_ready_i) begin
        if (int'(fwd_i.port) < NP && int'(fwd_i.buf_idx) < NROB)
          rob_busy[fwd_i.port][fwd_i.buf_idx] = 1'b0;
      end
      if (slot_free_valid_i && int'(slot_free_i) < NSLOT) slot_busy[int'(slot_free_i)] = 1'b0;
      // Transfers of this cycle.
      if (ins_rd_valid_o && ins_rd_ready_i) begin
        rob_busy[ins_rd_o.port][ins_rd_o.buf_idx] = 1'b1;
        n++;
      end
      if (ins_wr_valid_o && ins_wr_ready_i) begin
        slot_busy[ins_wr_o.buf_idx] = 1'b1;
        n++;
        n_wr++;
      end
      n_ins_o <= n;
      // Next offers.
      rd_offer_q <= 1'b0;
      ins_wr_valid_o <= 1'b0;
      if (en_i && ((knobs_i.max_ins == 0) || (n < knobs_i.max_ins)) && chance(knobs_i.rd_pct)) begin
        idx = pick_rob(port);
        if (idx >= 0) begin
          r = '0;
          r.port = ELB_PORT_W'(port);
          r.id = ELB_ID_W'((knobs_i.nids != 0) ? ($urandom % knobs_i.nids) : $urandom);
          r.qos = 4'($urandom);
          if (chance(knobs_i.hp_pct)) r.cls = ELB_CLS_HIGH;
          else if (chance(knobs_i.cls3_pct)) r.cls = elb_qos_cls_e'(2'd3);
          else r.cls = chance(50) ? ELB_CLS_LOW : ELB_CLS_NORMAL;
          r.addr = rand_addr(1'b0);
          r.buf_idx = ELB_BUF_W'(idx);
          r.full = 1'($urandom);
          r.excl = 1'b0;
          ins_rd_o   <= r;
          rd_offer_q <= 1'b1;
        end
      end
      if (en_i && ((knobs_i.max_ins == 0) || (n + 1 < knobs_i.max_ins)) &&
          ((knobs_i.max_wr == 0) || (n_wr < knobs_i.max_wr)) && chance(
              knobs_i.wr_pct
          )) begin
        idx = pick_slot();
        if (idx >= 0) begin
          r = '0;
          r.port = ELB_PORT_W'($urandom % NP);
          r.id = ELB_ID_W'((knobs_i.nids != 0) ? ($urandom % knobs_i.nids) : $urandom);
          r.qos = 4'($urandom);
          r.cls = elb_qos_cls_e'(2'($urandom));
          r.addr = rand_addr(1'b1);
          r.buf_idx = ELB_BUF_W'(idx);
          r.full = chance(knobs_i.full_pct);
          r.excl = 1'($urandom);
          ins_wr_o <= r;
          ins_wr_valid_o <= 1'b1;
        end
      end
    end
  end
endmodule : tb_txn_sched_arb_model
