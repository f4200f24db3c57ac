// elb_txn_order: same-address ordering of the transaction pools (RAW, WAR, WAW).
//
// Function: in the insertion stage of a read, its address is compared with the write pool;
//   the youngest older matching write makes the read forward (write full, forwarding enabled)
//   or wait, and a waiting read marks every matching write urgent. In the insertion stage of a
//   write, its address is compared with the read pool (each matching read not yet holding a
//   write now holds it: WAR) and with the write pool (it waits for the youngest other matching
//   write: WAW). Dependencies are kept as pointers and clear when the named entry retires.
// Latency: compares in the insertion stage (cycle k + 1 of an insertion in k), results
//   registered at its end; a retirement in t clears the pointers to it at the end of t.
// Ordering: a read and a write inserted in the same cycle count as read first: the write's
//   insertion stage includes the read, the read's excludes the write. Entries retired in the
//   cycle of a compare are excluded from the dependencies (their column command has issued);
//   wr_new_waw_o (the write-back drop) includes them: a write granted in the insertion cycle
//   of a write-back issues before it.
// Internal reads (read-modify-write, scrub) make no RAW dependency and never forward; a
//   write-back makes no WAR hold (its data equals the DRAM's, corrected).
// Timing: one address compare per entry of the other pool per insertion; youngest select is an
//   AND-OR over the write age matrix; the WAR hold is a decode-OR over the read pointers.
module elb_txn_order #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type dram_addr_t = logic,
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned WR_IW = elb_pkg::idx_w(CFG.wr_pool)
) (
    // Clock and reset
    input  logic                              clk,
    input  logic                              rst_n,
    // Register
    input  logic                              fwd_en_i,
    // Read pool
    input  logic       [   RN-1:0]            rd_valid_i,
    input  logic       [   RN-1:0]            rd_alloc_i,
    input  logic       [   RN-1:0]            rd_new_i,
    input  logic                              rd_new_intl_i,
    input  dram_addr_t                        rd_new_addr_i,
    input  dram_addr_t [   RN-1:0]            rd_addr_i,
    input  logic       [   RN-1:0]            rd_retire_i,
    input  logic       [   RN-1:0]            rd_valid_next_i,
    // Write pool
    input  logic       [   WN-1:0]            wr_valid_i,
    input  logic       [   WN-1:0]            wr_alloc_i,
    input  logic       [   WN-1:0]            wr_new_i,
    input  logic       [WR_IW-1:0]            wr_new_idx_i,
    input  logic                              wr_new_wb_i,
    input  dram_addr_t                        wr_new_addr_i,
    input  dram_addr_t [   WN-1:0]            wr_addr_i,
    input  logic       [   WN-1:0]            wr_full_i,
    input  logic       [   WN-1:0]            wr_retire_i,
    input  logic       [   WN-1:0][   WN-1:0] wr_older_i,
    // Write retirement by column command (index form of wr_retire_i)
    input  logic                              wr_retire_valid_i,
    input  logic       [WR_IW-1:0]            wr_retire_idx_i,
    // Dependency state (masked by the valid bits)
    output logic       [   RN-1:0]            rd_dep_o,
    output logic       [   RN-1:0]            rd_fwd_o,
    output logic       [   RN-1:0]            rd_fwd_next_o,
    // Forwarding mode after this cycle of the valid reads not in their insertion stage (from
    // registers and the granted write only; the row-hit counts take it on that path)
    output logic       [   RN-1:0]            rd_fwd_keep_o,
    output logic       [   RN-1:0][WR_IW-1:0] rd_dep_idx_o,
    output logic       [   RN-1:0]            rd_war_o,
    output logic       [   WN-1:0]            wr_waw_o,
    output logic                              wr_new_waw_o,
    output logic       [   WN-1:0]            wr_hold_o,
    output logic       [   WN-1:0]            wr_urgent_o
);

  typedef logic [RN-1:0] rvec_t;
  typedef logic [WN-1:0] wvec_t;

  function automatic logic [WR_IW-1:0] encode_w(input wvec_t v);
    logic [WR_IW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < WN; i++) begin
      if (v[i]) begin
        idx = idx | WR_IW'(i);
      end
    end
    return idx;
  endfunction

  // Youngest entry of mask m: no other entry of m was allocated after it.
  function automatic wvec_t youngest(input wvec_t m, input logic [WN-1:0][WN-1:0] older);
    wvec_t y;
    for (int unsigned i = 0; i < WN; i++) begin
      y[i] = m[i] && !(|(m & older[i]));
    end
    return y;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  rvec_t rd_dep_q;
  rvec_t rd_fwd_q;
  logic [RN-1:0][WR_IW-1:0] rd_dep_idx_q;
  rvec_t rd_war_q;
  logic [RN-1:0][WR_IW-1:0] rd_war_idx_q;
  wvec_t wr_waw_q;
  logic [WN-1:0][WR_IW-1:0] wr_waw_idx_q;
  wvec_t wr_urg_q;

  // ------------------------------------------------------------------------------------------
  // Read insertion stage: RAW compare against the write pool
  // ------------------------------------------------------------------------------------------
  wvec_t raw_match;
  wvec_t raw_young;
  logic raw_any;
  logic raw_fwd;
  logic [WR_IW-1:0] raw_idx;
  logic rd_new_any;

  assign rd_new_any = (|rd_new_i) && !rd_new_intl_i;

  always_comb begin
    for (int unsigned w = 0; w < WN; w++) begin
      raw_match[w] = rd_new_any && wr_valid_i[w] && !wr_new_i[w] && !wr_retire_i[w]
                  && (wr_addr_i[w] == rd_new_addr_i);
    end
    raw_young = youngest(raw_match, wr_older_i);
    raw_any   = |raw_match;
    raw_fwd   = fwd_en_i && (|(raw_young & wr_full_i));
    raw_idx   = encode_w(raw_young);
  end

  // ------------------------------------------------------------------------------------------
  // Write insertion stage: WAR compare against the read pool, WAW against the write pool
  // ------------------------------------------------------------------------------------------
  rvec_t war_set;
  wvec_t waw_match;
  wvec_t waw_young;
  wvec_t same_match;
  logic  wr_new_any;

  assign wr_new_any = |wr_new_i;

  always_comb begin
    for (int unsigned r = 0; r < RN; r++) begin
      war_set[r] = wr_new_any && !wr_new_wb_i && rd_valid_i[r] && !rd_retire_i[r] && !rd_war_q[r]
                && (rd_addr_i[r] == wr_new_addr_i);
    end
    // same_match: every other valid write of the address, also one granted in this cycle.
    for (int unsigned w = 0; w < WN; w++) begin
      same_match[w] = wr_new_any && wr_valid_i[w] && !wr_new_i[w]
                   && (wr_addr_i[w] == wr_new_addr_i);
      waw_match[w] = same_match[w] && !wr_retire_i[w];
    end
    waw_young = youngest(waw_match, wr_older_i);
  end

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------
  rvec_t rd_dep_next;
  rvec_t rd_dep_keep;
  rvec_t rd_fwd_next;
  rvec_t rd_war_next;
  wvec_t wr_waw_next;
  wvec_t wr_urg_next;

  // RAW: set in the read's insertion stage, cleared when the named write retires.
  always_comb begin
    for (int unsigned r = 0; r < RN; r++) begin
      logic clear;
      clear = wr_retire_valid_i && (rd_dep_idx_q[r] == wr_retire_idx_i);
      rd_dep_keep[r] = rd_dep_q[r] && !clear;
      if (rd_alloc_i[r]) begin
        rd_dep_next[r] = 1'b0;
      end else if (rd_new_i[r]) begin
        rd_dep_next[r] = raw_any;
      end else begin
        rd_dep_next[r] = rd_dep_q[r] && !clear;
      end
      rd_fwd_next[r] = rd_new_i[r] ? raw_fwd : rd_fwd_q[r];
    end
  end

  // WAR: a read holds at most one write (the first later write of its address); the pointer
  // lives until the read retires, and the held write cannot retire before it.
  always_comb begin
    for (int unsigned r = 0; r < RN; r++) begin
      rd_war_next[r] = !rd_alloc_i[r] && (rd_war_q[r] || war_set[r]);
    end
  end

  // WAW and urgency.
  always_comb begin
    for (int unsigned w = 0; w < WN; w++) begin
      logic clear;
      clear = wr_retire_valid_i && (wr_waw_idx_q[w] == wr_retire_idx_i);
      if (wr_alloc_i[w]) begin
        wr_waw_next[w] = 1'b0;
      end else if (wr_new_i[w]) begin
        wr_waw_next[w] = |waw_match;
      end else begin
        wr_waw_next[w] = wr_waw_q[w] && !clear;
      end
      // A waiting read needs every matching write (they issue in order); forwarding needs none.
      wr_urg_next[w] = !wr_alloc_i[w] && (wr_urg_q[w] || (raw_match[w] && !raw_fwd));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_dep_q <= '0;
      rd_fwd_q <= '0;
      rd_war_q <= '0;
      wr_waw_q <= '0;
      wr_urg_q <= '0;
    end else begin
      rd_dep_q <= rd_dep_next;
      rd_fwd_q <= rd_fwd_next;
      rd_war_q <= rd_war_next;
      wr_waw_q <= wr_waw_next;
      wr_urg_q <= wr_urg_next;
    end
  end

  // Pointers: data registers qualified by the bits above.
  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < RN; r++) begin
      if (rd_new_i[r]) begin
        rd_dep_idx_q[r] <= raw_idx;
      end
      if (war_set[r]) begin
        rd_war_idx_q[r] <= wr_new_idx_i;
      end
    end
    for (int unsigned w = 0; w < WN; w++) begin
      if (wr_new_i[w]) begin
        wr_waw_idx_q[w] <= encode_w(waw_young);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // WAR hold of each write: some valid read points to it
  // ------------------------------------------------------------------------------------------
  wvec_t wr_hold;

  always_comb begin
    wr_hold = '0;
    for (int unsigned r = 0; r < RN; r++) begin
      for (int unsigned w = 0; w < WN; w++) begin
        if (rd_valid_i[r] && rd_war_q[r] && (rd_war_idx_q[r] == WR_IW'(w))) begin
          wr_hold[w] = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign rd_dep_o = rd_dep_q & rd_valid_i;
  assign rd_fwd_o = rd_dep_q & rd_fwd_q & rd_valid_i;
  assign rd_fwd_next_o = rd_dep_next & rd_fwd_next & rd_valid_next_i;
  assign rd_fwd_keep_o = rd_dep_keep & rd_fwd_q & rd_valid_i;
  assign rd_dep_idx_o = rd_dep_idx_q;
  assign rd_war_o = rd_war_q & rd_valid_i;
  assign wr_waw_o = wr_waw_q & wr_valid_i;
  assign wr_new_waw_o = |same_match;
  assign wr_hold_o = wr_hold;
  assign wr_urgent_o = wr_urg_q & wr_valid_i;

`ifndef SYNTHESIS
  a_raw_young_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      raw_young
  ) && (raw_any == (|raw_young)))
  else $error("elb_txn_order: RAW youngest select not one-hot");

  a_waw_young_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      waw_young
  ) && ((|waw_match) == (|waw_young)))
  else $error("elb_txn_order: WAW youngest select not one-hot");

  a_hold_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_hold & wr_retire_i) == '0)
  else $error("elb_txn_order: a write held by a read (WAR) retires");

  for (genvar r = 0; r < RN; r++) begin : g_rd_chk
    a_raw_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_dep_o[r] |-> (wr_valid_i[rd_dep_idx_q[r]] && (wr_addr_i[rd_dep_idx_q[r]] == rd_addr_i[r])))
    else $error("elb_txn_order: read %0d depends on an invalid or unrelated write", r);

    a_war_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_war_o[r] |-> (wr_valid_i[rd_war_idx_q[r]] && (wr_addr_i[rd_war_idx_q[r]] == rd_addr_i[r])))
    else $error("elb_txn_order: read %0d holds an invalid or unrelated write", r);
  end

  for (genvar w = 0; w < WN; w++) begin : g_wr_chk
    a_waw_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_waw_o[w] |-> (wr_valid_i[wr_waw_idx_q[w]] && (wr_waw_idx_q[w] != WR_IW'(w))
                       && (wr_addr_i[wr_waw_idx_q[w]] == wr_addr_i[w])))
    else $error("elb_txn_order: write %0d waits for an invalid or unrelated write", w);
  end

  a_rd_new_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_new_i) && $onehot0(wr_new_i))
  else $error("elb_txn_order: more than one entry in an insertion stage");
`endif

endmodule : elb_txn_order
