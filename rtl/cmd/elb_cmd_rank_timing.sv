// elb_cmd_rank_timing: rank and bank-group constraints of the command scheduler.
// Function: from the granted commands (the scheduler's grant registers) it keeps one down counter
//   per column target (rank, bank group, RD or WR) for tCCD_S/L, tWTR_S/L, read-to-write and the
//   rank-to-rank turnarounds, one per ACT target (rank, bank group) for tRRD_S/L, and four tFAW
//   counters per rank. col_ok_o / act_ok_o tell whether a command to that target is legal in the
//   current cycle. With write CRC (csr.dfi.wr_crc_en) it places writes 5 nCK apart on the DFI
//   phases: wr_slip_o is the slip of a write granted now, writes are legal only with a slip
//   below R, and row_blk_o takes the row slot of the cycle whose row phase a slipped write uses.
// Timing model: a command picked in cycle g is on the grant inputs in g+1. A constraint of v core
//   cycles blocks its target in g+1 when v >= 2 (compare with the grant inputs), and loads the
//   target's counter at the end of g+1 with max(v-2, 0) (maximum with the running value), which
//   then counts down; the target is legal when its registered zero flag is set. So the next
//   command may be granted in g + max(v, 1) and no counter depends on a grant of the same cycle.
// Latency: outputs are combinational from flops (counters, zero flags, grant inputs) and csr_i.
// Handshakes: none.
`include "elb_typedefs.svh"

module elb_cmd_rank_timing #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type gnt_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NBG = CFG.num_bg
) (
    // Clock and reset
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Register outputs (csr.tm)
    input  elb_pkg::elb_csr_t                                         csr_i,
    // Commands picked in the previous cycle (grant registers: row slot in issue form, column)
    input  row_issue_t                                                row_gnt_i,
    input  gnt_t                                                      col_gnt_i,
    input  logic              [elb_pkg::ELB_SLIP_W-1:0]               col_gnt_slip_i,
    // Legality in this cycle: column targets [rank][bank group][RD = 0, WR = 1], ACT targets
    output logic              [                 NR-1:0][NBG-1:0][1:0] col_ok_o,
    output logic              [                 NR-1:0][NBG-1:0]      act_ok_o,
    // Write CRC: slip of a write granted in this cycle, no row-slot grant in this cycle
    output logic              [elb_pkg::ELB_SLIP_W-1:0]               wr_slip_o,
    output logic                                                      row_blk_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and encodings
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned FAW_SLOTS = 4;  // tFAW: four ACTs per window
  localparam int unsigned CLS_RD = 0;
  localparam int unsigned CLS_WR = 1;

  typedef logic [7:0] dist_t;
  typedef logic [1:0] faw_ptr_t;

  // Saturating "v - 2": the counter value one cycle after the issue cycle.
  function automatic dist_t load_val(input dist_t v);
    return (v > dist_t'(2)) ? v - dist_t'(2) : '0;
  endfunction

  function automatic dist_t dist_max(input dist_t a, input dist_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic dist_t count_down(input dist_t c);
    return (c == '0) ? '0 : c - dist_t'(1);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_cmd_rank_timing: configuration outside the supported bounds");
  end

  // ------------------------------------------------------------------------------------------
  // Decode of the granted commands
  // ------------------------------------------------------------------------------------------
  logic col_valid;
  logic crc_en;  // write CRC: 10-UI bursts
  logic wr_slot_ok;  // a write fits the 5 nCK spacing in this cycle
  logic col_is_wr;
  logic [RANK_W-1:0] col_rank;
  logic [BG_W-1:0] col_bg;
  logic act_valid;
  logic [NR-1:0] act_cs;
  logic [BG_W-1:0] act_bg;

  assign col_is_wr = (col_gnt_i.cmd == elb_pkg::ELB_CMD_WR)
                  || (col_gnt_i.cmd == elb_pkg::ELB_CMD_WRA);
  assign crc_en = csr_i.dfi.wr_crc_en;
  assign col_valid = col_gnt_i.valid && (col_is_wr
                  || (col_gnt_i.cmd == elb_pkg::ELB_CMD_RD)
                  || (col_gnt_i.cmd == elb_pkg::ELB_CMD_RDA));
  // Flat bank = {rank, bg, ba}: bank groups and banks per group are powers of two.
  if (NR > 1) begin : g_col_rank
    assign col_rank = col_gnt_i.bank[BG_W+BA_W+:RANK_W];
  end else begin : g_col_rank_one
    assign col_rank = '0;
  end
  assign col_bg = col_gnt_i.bank[BA_W+:BG_W];
  assign act_valid = row_gnt_i.valid && (row_gnt_i.cmd == elb_pkg::ELB_CMD_ACT);
  assign act_cs = row_gnt_i.cs;
  assign act_bg = row_gnt_i.bg;

  // ------------------------------------------------------------------------------------------
  // Column targets
  // ------------------------------------------------------------------------------------------
  // Distance from the granted column command to each target (rank r, bank group g, class x).
  dist_t [NR-1:0][NBG-1:0][1:0] col_dist;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        for (int unsigned x = 0; x < 2; x++) begin
          if (col_rank == RANK_W'(r)) begin
            // Same rank: tCCD, and tWTR or read-to-write on a direction change.
            if (col_bg == BG_W'(g)) begin
              col_dist[r][g][x] = csr_i.tm.ccd_l;
              if (col_is_wr && (x == CLS_WR) && crc_en) begin
                // A slipped 10-UI write: one cycle more to the next write of its bank group.
                col_dist[r][g][x] = (csr_i.tm.ccd_l == '1) ? '1 : csr_i.tm.ccd_l + dist_t'(1);
              end
              if (col_is_wr && (x == CLS_RD)) begin
                col_dist[r][g][x] = dist_max(csr_i.tm.ccd_l, csr_i.tm.wtr_l);
              end else if (!col_is_wr && (x == CLS_WR)) begin
                col_dist[r][g][x] = dist_max(csr_i.tm.ccd_l, csr_i.tm.rtw);
              end
            end else begin
              col_dist[r][g][x] = csr_i.tm.ccd_s;
              if (col_is_wr && (x == CLS_RD)) begin
                col_dist[r][g][x] = dist_max(csr_i.tm.ccd_s, csr_i.tm.wtr_s);
              end else if (!col_is_wr && (x == CLS_WR)) begin
                col_dist[r][g][x] = dist_max(csr_i.tm.ccd_s, csr_i.tm.rtw);
              end
            end
          end else begin
            // Other rank: data-bus turnaround with the rank switch gap.
            if (col_is_wr) begin
              col_dist[r][g][x] = (x == CLS_WR) ? csr_i.tm.wr_wr_rank : csr_i.tm.wr_rd_rank;
            end else begin
              col_dist[r][g][x] = (x == CLS_WR) ? csr_i.tm.rd_wr_rank : csr_i.tm.rd_rd_rank;
            end
          end
        end
      end
    end
  end

  dist_t [NR-1:0][NBG-1:0][1:0] col_cnt_q;
  dist_t [NR-1:0][NBG-1:0][1:0] col_cnt_d;
  logic  [NR-1:0][NBG-1:0][1:0] col_zero_q;
  logic  [NR-1:0][NBG-1:0][1:0] col_prev_blk;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        for (int unsigned x = 0; x < 2; x++) begin
          col_cnt_d[r][g][x] = count_down(col_cnt_q[r][g][x]);
          if (col_valid) begin
            col_cnt_d[r][g][x] = dist_max(col_cnt_d[r][g][x], load_val(col_dist[r][g][x]));
          end
          col_prev_blk[r][g][x] = col_valid && (col_dist[r][g][x] >= dist_t'(2));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_cnt_q  <= '0;
      col_zero_q <= '1;
    end else begin
      col_cnt_q <= col_cnt_d;
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned g = 0; g < NBG; g++) begin
          for (int unsigned x = 0; x < 2; x++) begin
            col_zero_q[r][g][x] <= (col_cnt_d[r][g][x] == '0);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        col_ok_o[r][g][CLS_RD] = col_zero_q[r][g][CLS_RD] && !col_prev_blk[r][g][CLS_RD];
        col_ok_o[r][g][CLS_WR] = col_zero_q[r][g][CLS_WR] && !col_prev_blk[r][g][CLS_WR]
                              && wr_slot_ok;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write bursts with CRC: phase-exact 5 nCK spacing of consecutive writes (any rank)
  // ------------------------------------------------------------------------------------------
  // wr_next is the distance, in nCK from the column phase of this cycle, to the earliest
  // position of the next write. A write granted in cycle g with slip s sits at g * R +
  // col_phase + s; in g + 1 (on the grant inputs) the next write needs s + 5 - R, later R less
  // per cycle. A write is legal when that distance fits in the phases of the cycle (below R),
  // and takes it as its slip. The register holds the distance without the write on the grant
  // inputs; every input of the legality is a flop.
  localparam int unsigned SLIP_W = elb_pkg::ELB_SLIP_W;
  localparam int unsigned NXT_W = 3;
  localparam int unsigned R = CFG.dfi_ratio;
  localparam int unsigned RP = CFG.row_phase;
  localparam int unsigned CP = CFG.col_phase;
  localparam int unsigned BURST_NCK = elb_pkg::ELB_CRC_BURST_NCK;

  logic [NXT_W-1:0] wr_next_q;
  logic [NXT_W-1:0] wr_next;  // distance for this cycle

  always_comb begin
    wr_next = wr_next_q;
    if (col_valid && col_is_wr) begin
      wr_next = NXT_W'(col_gnt_slip_i) + NXT_W'(BURST_NCK - R);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_next_q <= '0;
    end else if (!crc_en) begin
      wr_next_q <= '0;
    end else begin
      wr_next_q <= (wr_next > NXT_W'(R)) ? wr_next - NXT_W'(R) : '0;
    end
  end

  assign wr_slot_ok = !crc_en || (wr_next < NXT_W'(R));
  assign wr_slip_o = crc_en ? SLIP_W'(wr_next) : '0;
  // The write on the grant inputs lands on the row phase of the cycle after its issue cycle.
  assign row_blk_o = crc_en && col_valid && col_is_wr
                  && ((CP + int'(col_gnt_slip_i)) == (int'(R) + RP));

  // ------------------------------------------------------------------------------------------
  // ACT targets: tRRD_S/L
  // ------------------------------------------------------------------------------------------
  dist_t [NR-1:0][NBG-1:0] act_cnt_q;
  dist_t [NR-1:0][NBG-1:0] act_cnt_d;
  logic  [NR-1:0][NBG-1:0] act_zero_q;
  logic  [NR-1:0][NBG-1:0] act_prev_blk;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        dist_t v;
        v = (act_bg == BG_W'(g)) ? csr_i.tm.rrd_l : csr_i.tm.rrd_s;
        act_cnt_d[r][g] = count_down(act_cnt_q[r][g]);
        if (act_valid && act_cs[r]) begin
          act_cnt_d[r][g] = dist_max(act_cnt_d[r][g], load_val(v));
        end
        act_prev_blk[r][g] = act_valid && act_cs[r] && (v >= dist_t'(2));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_cnt_q  <= '0;
      act_zero_q <= '1;
    end else begin
      act_cnt_q <= act_cnt_d;
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned g = 0; g < NBG; g++) begin
          act_zero_q[r][g] <= (act_cnt_d[r][g] == '0);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // tFAW: the last four ACTs of each rank
  // ------------------------------------------------------------------------------------------
  // faw_ptr_q[r] points at the slot of the oldest of the last four ACTs; an ACT overwrites it and
  // moves the pointer on. A new ACT must wait for the oldest slot, or for the next-oldest when an
  // ACT of the rank is on the grant inputs (not yet in the counters).
  dist_t [NR-1:0][FAW_SLOTS-1:0] faw_cnt_q;
  dist_t [NR-1:0][FAW_SLOTS-1:0] faw_cnt_d;
  logic [NR-1:0][FAW_SLOTS-1:0] faw_zero_q;
  faw_ptr_t [NR-1:0] faw_ptr_q;
  logic [NR-1:0] faw_ok;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned i = 0; i < FAW_SLOTS; i++) begin
        faw_cnt_d[r][i] = count_down(faw_cnt_q[r][i]);
        if (act_valid && act_cs[r] && (faw_ptr_q[r] == faw_ptr_t'(i))) begin
          faw_cnt_d[r][i] = load_val(csr_i.tm.faw);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_cnt_q  <= '0;
      faw_zero_q <= '1;
      faw_ptr_q  <= '0;
    end else begin
      faw_cnt_q <= faw_cnt_d;
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned i = 0; i < FAW_SLOTS; i++) begin
          faw_zero_q[r][i] <= (faw_cnt_d[r][i] == '0);
        end
        if (act_valid && act_cs[r]) begin
          faw_ptr_q[r] <= faw_ptr_q[r] + faw_ptr_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      if (act_valid && act_cs[r]) begin
        faw_ok[r] = faw_zero_q[r][faw_ptr_q[r]+faw_ptr_t'(1)];
      end else begin
        faw_ok[r] = faw_zero_q[r][faw_ptr_q[r]];
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        act_ok_o[r][g] = act_zero_q[r][g] && !act_prev_blk[r][g] && faw_ok[r];
      end
    end
  end

  // Fields of the inputs that carry no rank or bank-group constraint.
  logic unused_inputs;
  assign unused_inputs = ^{row_gnt_i, col_gnt_i, csr_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every zero flag is the registered image of its counter.
  logic zero_mismatch;
  always_comb begin
    zero_mismatch = 1'b0;
    for (int unsigned r = 0; r < NR; r++) begin
      for (int unsigned g = 0; g < NBG; g++) begin
        for (int unsigned x = 0; x < 2; x++) begin
          zero_mismatch |= col_zero_q[r][g][x] != (col_cnt_q[r][g][x] == '0);
        end
        zero_mismatch |= act_zero_q[r][g] != (act_cnt_q[r][g] == '0);
      end
      for (int unsigned i = 0; i < FAW_SLOTS; i++) begin
        zero_mismatch |= faw_zero_q[r][i] != (faw_cnt_q[r][i] == '0);
      end
    end
  end

  a_slip_below_ratio :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_valid && col_is_wr && crc_en)
                   || (int'(col_gnt_slip_i) < int'(R)))
  else $error("elb_cmd_rank_timing: granted write with a slip not below the DFI ratio");
  a_zero_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !zero_mismatch)
  else $error("elb_cmd_rank_timing: a zero flag disagrees with its counter");
  // A granted column command to a rank that does not exist never happens.
  a_col_rank_range :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> (int'(col_rank) < int'(NR)))
  else $error("elb_cmd_rank_timing: column command to a rank outside the configuration");
  // An ACT addresses exactly one rank.
  a_act_one_rank :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |-> $onehot(act_cs))
  else $error("elb_cmd_rank_timing: ACT with other than one chip select");
`endif

  // tFAW window, one clocked expression per rank: proved by the formal harness
  // (dv/formal/cmd_faw reads this file with FORMAL and SYNTHESIS defined) and simulated.
  // faw_age_q[r][k] counts the cycles since the (k+1)-th latest ACT of rank r on the grant
  // inputs (saturating; cleared to the maximum when csr_i.tm.faw changes); an ACT must come at
  // least max(tFAW, 1) cycles after the fourth latest, so no window of tFAW cycles holds five.
`ifdef FORMAL
  `define ELB_FAW_CHK
`elsif SYNTHESIS
`else
  `define ELB_FAW_CHK
`endif
`ifdef ELB_FAW_CHK
  dist_t [NR-1:0][FAW_SLOTS-1:0] faw_age_q;
  dist_t faw_prev_q;
  logic faw_changed;

  function automatic dist_t age_step(input dist_t a);
    return (a == '1) ? a : a + dist_t'(1);
  endfunction

  assign faw_changed = (csr_i.tm.faw != faw_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_prev_q <= '0;
      faw_age_q  <= '1;
    end else begin
      faw_prev_q <= csr_i.tm.faw;
      for (int unsigned r = 0; r < NR; r++) begin
        if (faw_changed) begin
          faw_age_q[r] <= '1;
        end else if (act_valid && act_cs[r]) begin
          faw_age_q[r][0] <= dist_t'(1);
          for (int unsigned k = 1; k < FAW_SLOTS; k++) begin
            faw_age_q[r][k] <= age_step(faw_age_q[r][k-1]);
          end
        end else begin
          for (int unsigned k = 0; k < FAW_SLOTS; k++) begin
            faw_age_q[r][k] <= age_step(faw_age_q[r][k]);
          end
        end
      end
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_faw_chk
    a_faw_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(act_valid && act_cs[r]) || faw_changed
      || (faw_age_q[r][FAW_SLOTS-1] >= dist_max(
        csr_i.tm.faw, dist_t'(1)
    )))
    else $error("elb_cmd_rank_timing: fifth ACT of rank %0d inside the tFAW window", r);
  end
  `undef ELB_FAW_CHK
`endif

endmodule : elb_cmd_rank_timing
