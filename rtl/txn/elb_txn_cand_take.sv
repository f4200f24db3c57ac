// elb_txn_cand_take: field extraction of one loaded entry for a candidate register of the
// transaction scheduler: the entry a one-hot selects in the read pool or in the write pool.
//
// Function: one AND-OR over the entries of both pools per field: valid (some entry selected),
//   index (encoded from the one-hot; read and write indices share the bits), age key, hp (a
//   write's hp is its prio) and top (reads only) for a candidate only (WITH_KEY; the next
//   candidate shows the candidate's), prio, same source, row hit after this cycle's events. The
//   selects come gated with the bank's membership and read/write choice, so at most one bit of
//   both vectors together is set and no pool select follows the AND-OR.
// Latency: combinational.
// Handshakes: none.
// Timing: select -> AND -> 96-input OR tree (vision_main) per field.
module elb_txn_cand_take #(
    parameter int unsigned RN = 8,
    parameter int unsigned WN = 8,
    parameter int unsigned KEY_W = 8,
    parameter int unsigned ENTRY_W = 4,
    parameter bit WITH_KEY = 1'b1
) (
    // Selects: one-hot over both pools (membership and pool choice applied)
    input  logic [     RN-1:0]            rd_sel_i,
    input  logic [     WN-1:0]            wr_sel_i,
    // Per-entry fields of the read pool and of the write pool
    input  logic [     RN-1:0][KEY_W-1:0] rd_key_i,
    input  logic [     RN-1:0]            rd_hit_i,
    input  logic [     RN-1:0]            rd_same_i,
    input  logic [     RN-1:0]            rd_hp_i,
    input  logic [     RN-1:0]            rd_top_i,
    input  logic [     RN-1:0]            rd_prio_i,
    input  logic [     WN-1:0][KEY_W-1:0] wr_key_i,
    input  logic [     WN-1:0]            wr_hit_i,
    input  logic [     WN-1:0]            wr_same_i,
    input  logic [     WN-1:0]            wr_prio_i,
    // Fields of the selected entry (0 when none is selected)
    output logic                          valid_o,
    output logic [ENTRY_W-1:0]            idx_o,
    output logic [  KEY_W-1:0]            key_o,
    output logic                          prio_o,
    output logic                          hp_o,
    output logic                          top_o,
    output logic                          same_o,
    output logic                          hit_o
);

  localparam int unsigned RD_IW = elb_pkg::idx_w(RN);
  localparam int unsigned WR_IW = elb_pkg::idx_w(WN);

  if ((ENTRY_W < RD_IW) || (ENTRY_W < WR_IW) || (KEY_W < 1)) begin : g_chk_w
    $error("elb_txn_cand_take: ENTRY_W too narrow for the pools or KEY_W of 0");
  end

  always_comb begin
    idx_o  = '0;
    prio_o = 1'b0;
    same_o = 1'b0;
    hit_o  = 1'b0;
    for (int unsigned i = 0; i < RN; i++) begin
      if (rd_sel_i[i]) begin
        idx_o = idx_o | ENTRY_W'(i);
      end
      prio_o = prio_o | (rd_prio_i[i] & rd_sel_i[i]);
      same_o = same_o | (rd_same_i[i] & rd_sel_i[i]);
      hit_o  = hit_o | (rd_hit_i[i] & rd_sel_i[i]);
    end
    for (int unsigned i = 0; i < WN; i++) begin
      if (wr_sel_i[i]) begin
        idx_o = idx_o | ENTRY_W'(i);
      end
      prio_o = prio_o | (wr_prio_i[i] & wr_sel_i[i]);
      same_o = same_o | (wr_same_i[i] & wr_sel_i[i]);
      hit_o  = hit_o | (wr_hit_i[i] & wr_sel_i[i]);
    end
  end

  assign valid_o = (rd_sel_i != '0) || (wr_sel_i != '0);

  if (WITH_KEY) begin : g_key
    always_comb begin
      hp_o  = 1'b0;
      top_o = 1'b0;
      for (int unsigned i = 0; i < RN; i++) begin
        hp_o  = hp_o | (rd_hp_i[i] & rd_sel_i[i]);
        top_o = top_o | (rd_top_i[i] & rd_sel_i[i]);
      end
      for (int unsigned i = 0; i < WN; i++) begin
        hp_o = hp_o | (wr_prio_i[i] & wr_sel_i[i]);
      end
    end
    always_comb begin
      key_o = '0;
      for (int unsigned i = 0; i < RN; i++) begin
        key_o = key_o | (rd_key_i[i] & {KEY_W{rd_sel_i[i]}});
      end
      for (int unsigned i = 0; i < WN; i++) begin
        key_o = key_o | (wr_key_i[i] & {KEY_W{wr_sel_i[i]}});
      end
    end
  end else begin : g_no_key
    logic unused_key;
    assign key_o = '0;
    assign hp_o = 1'b0;
    assign top_o = 1'b0;
    assign unused_key = ^{rd_key_i, wr_key_i, rd_hp_i, rd_top_i};
  end

  // Combinational: the caller (elb_txn_cand_bank) asserts that the selects are one-hot.

endmodule : elb_txn_cand_take
