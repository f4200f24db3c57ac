// elb_cmd_maint_timing: bank state and maintenance timing of the command scheduler.
// Function: from the granted commands (grant registers) it tracks, per bank, whether the bank is
//   open, when it may be precharged by a PREA (tRAS, tRTP, write recovery) and when its
//   precharge has completed (tRP, RDA/WRA to ACT, tRAS lockout); per rank the timers after
//   maintenance commands (tRFC, tZQinit, tZQoper, tZQCS, tXP, tXS, tXSDLL, tMOD, tMRD, tCKE) and
//   the power-down and self-refresh states. From them it gives, per rank, whether bank-machine
//   row and column commands are allowed and whether each class of maintenance command is legal
//   in the current cycle.
// Timing model: as elb_cmd_rank_timing: counters load max(v-2, 0) at the end of the cycle in
//   which the command is on the grant inputs; in that cycle a maintenance command blocks every
//   command to its ranks, and any command to a rank makes the rank not idle.
// Latency: outputs are combinational from flops (counters, zero flags, grant inputs).
// Handshakes: none.
`include "elb_typedefs.svh"

module elb_cmd_maint_timing #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type gnt_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NB = elb_pkg::num_banks(CFG)
) (
    // Clock and reset
    input  logic                       clk,
    input  logic                       rst_n,
    // Register outputs (csr.tm)
    input  elb_pkg::elb_csr_t          csr_i,
    // Commands picked in the previous cycle (grant registers); row_src_init_i: the row command
    // came from the init sequencer's maintenance port (ZQCL then waits tZQinit)
    input  row_issue_t                 row_gnt_i,
    input  logic                       row_src_init_i,
    input  gnt_t                       col_gnt_i,
    // Bank-machine commands allowed by the maintenance state, per rank
    output logic              [NR-1:0] rank_row_ok_o,
    output logic              [NR-1:0] rank_col_ok_o,
    // Maintenance command classes legal per rank
    output logic              [NR-1:0] ok_mrs_o,        // MRS
    output logic              [NR-1:0] ok_idle_cmd_o,   // REF, ZQCL, ZQCS
    output logic              [NR-1:0] ok_mpr_rd_o,     // maintenance RD (MPR read)
    output logic              [NR-1:0] ok_lp_entry_o,   // SRE, PDE
    output logic              [NR-1:0] ok_prea_o,       // PREA, maintenance PRE
    output logic              [NR-1:0] ok_pdx_o,        // PDX
    output logic              [NR-1:0] ok_srx_o,        // SRX
    // Bank closed, precharge complete, no command to its rank in the previous cycle
    output logic              [NB-1:0] bank_idle_o
);

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned BPR = elb_pkg::banks_per_rank(CFG);

  typedef logic [7:0] d8_t;
  typedef logic [8:0] d9_t;
  typedef logic [15:0] d16_t;
  typedef logic [BANK_W-1:0] bank_t;

  function automatic d8_t load8(input d8_t v);
    return (v > d8_t'(2)) ? v - d8_t'(2) : '0;
  endfunction
  function automatic d16_t load16(input d16_t v);
    return (v > d16_t'(2)) ? v - d16_t'(2) : '0;
  endfunction
  function automatic d8_t max8(input d8_t a, input d8_t b);
    return (a > b) ? a : b;
  endfunction
  function automatic d9_t max9(input d9_t a, input d9_t b);
    return (a > b) ? a : b;
  endfunction
  function automatic d16_t max16(input d16_t a, input d16_t b);
    return (a > b) ? a : b;
  endfunction
  function automatic d8_t down8(input d8_t c);
    return (c == '0) ? '0 : c - d8_t'(1);
  endfunction
  function automatic d9_t down9(input d9_t c);
    return (c == '0) ? '0 : c - d9_t'(1);
  endfunction
  function automatic d16_t down16(input d16_t c);
    return (c == '0) ? '0 : c - d16_t'(1);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_cmd_maint_timing: configuration outside the supported bounds");
  end

  // ------------------------------------------------------------------------------------------
  // Decode of the granted commands
  // ------------------------------------------------------------------------------------------
  elb_pkg::elb_cmd_e row_cmd;
  logic row_valid;
  logic [NR-1:0] row_cs;
  bank_t row_bank;
  logic col_valid;
  logic col_is_wr;
  logic col_ap;
  logic [RANK_W-1:0] col_rank;
  bank_t col_bank;

  assign row_valid = row_gnt_i.valid;
  assign row_cmd = row_gnt_i.cmd;
  assign row_cs = row_gnt_i.cs;
  assign row_bank = row_gnt_i.bank;

  always_comb begin
    col_valid = 1'b0;
    col_is_wr = 1'b0;
    col_ap = 1'b0;
    case (col_gnt_i.cmd)
      elb_pkg::ELB_CMD_RD: col_valid = col_gnt_i.valid;
      elb_pkg::ELB_CMD_RDA: begin
        col_valid = col_gnt_i.valid;
        col_ap = 1'b1;
      end
      elb_pkg::ELB_CMD_WR: begin
        col_valid = col_gnt_i.valid;
        col_is_wr = 1'b1;
      end
      elb_pkg::ELB_CMD_WRA: begin
        col_valid = col_gnt_i.valid;
        col_is_wr = 1'b1;
        col_ap = 1'b1;
      end
      default: ;
    endcase
  end

  // Flat bank = {rank, bg, ba}: bank groups and banks per group are powers of two.
  assign col_bank = col_gnt_i.bank;
  if (NR > 1) begin : g_col_rank
    assign col_rank = col_gnt_i.bank[BANK_W-1-:RANK_W];
  end else begin : g_col_rank_one
    assign col_rank = '0;
  end
  // ------------------------------------------------------------------------------------------
  // Per-bank state
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] open_q;
  logic [NB-1:0] open_d;
  d8_t [NB-1:0] pre_cnt_q;  // cycles until a PREA may close the bank
  d8_t [NB-1:0] pre_cnt_d;
  logic [NB-1:0] pre_zero_q;
  d9_t [NB-1:0] idle_cnt_q;  // cycles until the bank's precharge has completed
  d9_t [NB-1:0] idle_cnt_d;
  logic [NB-1:0] idle_zero_q;

  // tRP as a distance of at least one cycle, and one less, for the auto-precharge bound below.
  d9_t rp_min1;
  d9_t rp_less1;

  assign rp_min1  = (csr_i.tm.rp == '0) ? d9_t'(1) : d9_t'(csr_i.tm.rp);
  assign rp_less1 = rp_min1 - d9_t'(1);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      logic row_hit;
      logic act;
      logic pre;
      logic col_hit;
      logic p_late;
      d9_t  ap_idle;
      row_hit = row_valid && (row_bank == bank_t'(b));
      act = row_hit && (row_cmd == elb_pkg::ELB_CMD_ACT);
      pre = (row_hit && (row_cmd == elb_pkg::ELB_CMD_PRE))
         || (row_valid && (row_cmd == elb_pkg::ELB_CMD_PREA) && row_cs[b/BPR]);
      col_hit = col_valid && (col_bank == bank_t'(b));
      // Open flag
      open_d[b] = open_q[b];
      if (act) begin
        open_d[b] = 1'b1;
      end else if (pre || (col_hit && col_ap)) begin
        open_d[b] = 1'b0;
      end
      // Precharge-allowed counter: tRAS after ACT, tRTP after RD, write recovery after WR, the
      // auto-precharge commands included (a PREA to a bank whose auto-precharge is pending
      // counts from the RDA or WRA). An ACT restarts it: the bounds of the earlier row were met
      // by the precharge that closed it, which the ACT itself had to wait for. A PRE or PREA
      // clears it, as it was granted only once those bounds had elapsed.
      pre_cnt_d[b] = down8(pre_cnt_q[b]);
      if (act) begin
        pre_cnt_d[b] = load8(csr_i.tm.ras);
      end
      if (pre) begin
        pre_cnt_d[b] = '0;
      end
      if (col_hit) begin
        pre_cnt_d[b] = max8(pre_cnt_d[b], load8(col_is_wr ? csr_i.tm.wtp : csr_i.tm.rtp));
      end
      // Precharge-complete counter: tRC after ACT (REF and SRE need it: tRAS + tRP may be
      // shorter); tRP after PRE/PREA; after RDA/WRA the later of RDA/WRA to ACT and the internal
      // precharge plus tRP. The internal precharge P is the cycle at which the precharge-allowed
      // counter above reaches zero (tRAS lockout, earlier column commands), so its load of this
      // cycle, P - (g + 2), plus tRP is the bound. When that load is clamped at zero, P is g + 2
      // (the old count was running or the command's own distance is at least 2) or g + 1, one
      // cycle less.
      idle_cnt_d[b] = down9(idle_cnt_q[b]);
      if (act) begin
        idle_cnt_d[b] = max9(idle_cnt_d[b], d9_t'(load8(csr_i.tm.rc)));
      end
      if (pre) begin
        idle_cnt_d[b] = max9(idle_cnt_d[b], d9_t'(load8(csr_i.tm.rp)));
      end
      p_late  = (pre_cnt_q[b] != '0) || ((col_is_wr ? csr_i.tm.wtp : csr_i.tm.rtp) > d8_t'(1));
      ap_idle = p_late ? d9_t'(pre_cnt_d[b]) + rp_min1 : rp_less1;
      if (col_hit && col_ap) begin
        idle_cnt_d[b] =
            max9(idle_cnt_d[b], d9_t'(load8(col_is_wr ? csr_i.tm.wra_act : csr_i.tm.rda_act)));
        idle_cnt_d[b] = max9(idle_cnt_d[b], ap_idle);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      pre_cnt_q <= '0;
      pre_zero_q <= '1;
      idle_cnt_q <= '0;
      idle_zero_q <= '1;
    end else begin
      open_q <= open_d;
      pre_cnt_q <= pre_cnt_d;
      idle_cnt_q <= idle_cnt_d;
      for (int unsigned b = 0; b < NB; b++) begin
        pre_zero_q[b]  <= (pre_cnt_d[b] == '0);
        idle_zero_q[b] <= (idle_cnt_d[b] == '0);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-rank maintenance timers and power states
  // ------------------------------------------------------------------------------------------
  d16_t [NR-1:0] blk_all_q;  // every command to the rank
  d16_t [NR-1:0] blk_all_d;
  d16_t [NR-1:0] blk_col_q;  // column commands (tXSDLL)
  d16_t [NR-1:0] blk_col_d;
  d8_t [NR-1:0] blk_mod_q;  // every command except MRS (tMOD)
  d8_t [NR-1:0] blk_mod_d;
  d8_t [NR-1:0] blk_mrd_q;  // MRS (tMRD)
  d8_t [NR-1:0] blk_mrd_d;
  d8_t [NR-1:0] cke_cnt_q;  // power-down and self-refresh entry and exit (tCKE)
  d8_t [NR-1:0] cke_cnt_d;
  logic [NR-1:0] all_zero_q;
  logic [NR-1:0] col_zero_q;
  logic [NR-1:0] mod_zero_q;
  logic [NR-1:0] mrd_zero_q;
  logic [NR-1:0] cke_zero_q;
  logic [NR-1:0] pd_q;  // rank in power-down
  logic [NR-1:0] pd_d;
  logic [NR-1:0] sr_q;  // rank in self-refresh
  logic [NR-1:0] sr_d;

  // Distance that the issued row-slot command sets on the rank's all-command timer.
  d16_t all_dist;
  logic all_load;

  always_comb begin
    all_load = 1'b1;
    case (row_cmd)
      elb_pkg::ELB_CMD_REF:  all_dist = csr_i.tm.rfc;
      elb_pkg::ELB_CMD_ZQCL: all_dist = row_src_init_i ? csr_i.tm.zqinit : csr_i.tm.zqoper;
      elb_pkg::ELB_CMD_ZQCS: all_dist = d16_t'(csr_i.tm.zqcs);
      elb_pkg::ELB_CMD_PDX:  all_dist = d16_t'(csr_i.tm.xp);
      elb_pkg::ELB_CMD_SRX:  all_dist = csr_i.tm.xs;
      default: begin
        all_dist = '0;
        all_load = 1'b0;
      end
    endcase
  end

  logic row_is_mrs;
  logic row_is_lp;  // PDE, SRE, PDX, SRX

  assign row_is_mrs = (row_cmd == elb_pkg::ELB_CMD_MRS);
  assign row_is_lp = (row_cmd == elb_pkg::ELB_CMD_PDE) || (row_cmd == elb_pkg::ELB_CMD_SRE)
                  || (row_cmd == elb_pkg::ELB_CMD_PDX) || (row_cmd == elb_pkg::ELB_CMD_SRX);

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      logic hit;
      hit = row_valid && row_cs[r];
      blk_all_d[r] = down16(blk_all_q[r]);
      blk_col_d[r] = down16(blk_col_q[r]);
      blk_mod_d[r] = down8(blk_mod_q[r]);
      blk_mrd_d[r] = down8(blk_mrd_q[r]);
      cke_cnt_d[r] = down8(cke_cnt_q[r]);
      pd_d[r] = pd_q[r];
      sr_d[r] = sr_q[r];
      if (hit && all_load) begin
        blk_all_d[r] = max16(blk_all_d[r], load16(all_dist));
      end
      if (hit && (row_cmd == elb_pkg::ELB_CMD_SRX)) begin
        blk_col_d[r] = max16(blk_col_d[r], load16(csr_i.tm.xsdll));
      end
      if (hit && row_is_mrs) begin
        blk_mod_d[r] = max8(blk_mod_d[r], load8(csr_i.tm.mod));
        blk_mrd_d[r] = max8(blk_mrd_d[r], load8(csr_i.tm.mrd));
      end
      if (hit && row_is_lp) begin
        cke_cnt_d[r] = max8(cke_cnt_d[r], load8(csr_i.tm.cke));
      end
      if (hit && (row_cmd == elb_pkg::ELB_CMD_PDE)) pd_d[r] = 1'b1;
      if (hit && (row_cmd == elb_pkg::ELB_CMD_PDX)) pd_d[r] = 1'b0;
      if (hit && (row_cmd == elb_pkg::ELB_CMD_SRE)) sr_d[r] = 1'b1;
      if (hit && (row_cmd == elb_pkg::ELB_CMD_SRX)) sr_d[r] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_all_q <= '0;
      blk_col_q <= '0;
      blk_mod_q <= '0;
      blk_mrd_q <= '0;
      cke_cnt_q <= '0;
      all_zero_q <= '1;
      col_zero_q <= '1;
      mod_zero_q <= '1;
      mrd_zero_q <= '1;
      cke_zero_q <= '1;
      pd_q <= '0;
      sr_q <= '0;
    end else begin
      blk_all_q <= blk_all_d;
      blk_col_q <= blk_col_d;
      blk_mod_q <= blk_mod_d;
      blk_mrd_q <= blk_mrd_d;
      cke_cnt_q <= cke_cnt_d;
      pd_q <= pd_d;
      sr_q <= sr_d;
      for (int unsigned r = 0; r < NR; r++) begin
        all_zero_q[r] <= (blk_all_d[r] == '0);
        col_zero_q[r] <= (blk_col_d[r] == '0);
        mod_zero_q[r] <= (blk_mod_d[r] == '0);
        mrd_zero_q[r] <= (blk_mrd_d[r] == '0);
        cke_zero_q[r] <= (cke_cnt_d[r] == '0);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Legality per rank
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] prev_maint;  // a maintenance command to the rank was granted last cycle
  logic [NR-1:0] prev_any;  // any command to the rank was granted last cycle
  logic [NR-1:0] prev_act_col;  // an ACT or column command to the rank was granted last cycle
  logic [NR-1:0] rank_idle;
  logic [NR-1:0] rank_prea;
  logic [NR-1:0] base_ok;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      logic col_to_r;
      col_to_r = col_valid && (col_rank == RANK_W'(r));
      prev_maint[r] = row_valid && row_gnt_i.maint && row_cs[r];
      prev_any[r] = (row_valid && row_cs[r]) || col_to_r;
      prev_act_col[r] = (row_valid && (row_cmd == elb_pkg::ELB_CMD_ACT) && row_cs[r]) || col_to_r;
    end
  end

  // Bank idle and PREA permission, reduced per rank (constant bank ranges, AND trees).
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      bank_idle_o[b] = !open_q[b] && idle_zero_q[b] && !prev_any[b/BPR];
    end
    for (int unsigned r = 0; r < NR; r++) begin
      rank_idle[r] = !prev_any[r];
      rank_prea[r] = !prev_act_col[r];
      for (int unsigned i = 0; i < BPR; i++) begin
        rank_idle[r] &= !open_q[r*BPR+i] && idle_zero_q[r*BPR+i];
        // Open banks and banks closed by RDA / WRA alike; a bank closed by PRE has met its
        // bound already.
        rank_prea[r] &= pre_zero_q[r*BPR+i];
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      base_ok[r] = all_zero_q[r] && !prev_maint[r];
      rank_row_ok_o[r] = base_ok[r] && mod_zero_q[r] && !pd_q[r] && !sr_q[r];
      rank_col_ok_o[r] = rank_row_ok_o[r] && col_zero_q[r];
      ok_mrs_o[r] = base_ok[r] && mrd_zero_q[r] && !pd_q[r] && !sr_q[r] && rank_idle[r];
      ok_idle_cmd_o[r] = rank_row_ok_o[r] && rank_idle[r];
      // MPR mode: banks precharged, no tRCD; tMOD and the SRX column timer apply.
      ok_mpr_rd_o[r] = rank_col_ok_o[r] && rank_idle[r];
      ok_lp_entry_o[r] = rank_row_ok_o[r] && rank_idle[r] && cke_zero_q[r];
      ok_prea_o[r] = rank_row_ok_o[r] && rank_prea[r];
      ok_pdx_o[r] = base_ok[r] && pd_q[r] && cke_zero_q[r];
      ok_srx_o[r] = base_ok[r] && sr_q[r] && cke_zero_q[r];
    end
  end

  // Fields of the inputs that carry no maintenance timing.
  logic unused_inputs;
  assign unused_inputs = ^{row_gnt_i, col_gnt_i, csr_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic zero_mismatch;
  always_comb begin
    zero_mismatch = 1'b0;
    for (int unsigned b = 0; b < NB; b++) begin
      zero_mismatch |= pre_zero_q[b] != (pre_cnt_q[b] == '0);
      zero_mismatch |= idle_zero_q[b] != (idle_cnt_q[b] == '0);
    end
    for (int unsigned r = 0; r < NR; r++) begin
      zero_mismatch |= all_zero_q[r] != (blk_all_q[r] == '0);
      zero_mismatch |= col_zero_q[r] != (blk_col_q[r] == '0);
      zero_mismatch |= mod_zero_q[r] != (blk_mod_q[r] == '0);
      zero_mismatch |= mrd_zero_q[r] != (blk_mrd_q[r] == '0);
      zero_mismatch |= cke_zero_q[r] != (cke_cnt_q[r] == '0);
    end
  end

  a_zero_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !zero_mismatch)
  else $error("elb_cmd_maint_timing: a zero flag disagrees with its counter");
  // A rank is never in power-down and self-refresh at once.
  a_lp_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (pd_q & sr_q) == '0)
  else $error("elb_cmd_maint_timing: rank in power-down and self-refresh together");
  // An ACT opens a closed bank; a column command goes to an open bank.
  a_act_closed_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && (row_cmd == elb_pkg::ELB_CMD_ACT) |-> !open_q[row_bank])
  else $error("elb_cmd_maint_timing: ACT to an open bank");
  a_col_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> open_q[col_bank])
  else $error("elb_cmd_maint_timing: column command to a closed bank");
  // REF and SRE at least tRC after the last ACT of their rank (both on the grant inputs, so
  // the distance between the two grants is the distance on the pins).
  int unsigned chk_act_age[NR];  // cycles since the rank's last ACT grant (saturating)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < NR; r++) chk_act_age[r] <= 32'hffff;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (row_valid && (row_cmd == elb_pkg::ELB_CMD_ACT) && row_cs[r]) begin
          chk_act_age[r] <= 1;
        end else if (chk_act_age[r] < 32'hffff) begin
          chk_act_age[r] <= chk_act_age[r] + 1;
        end
      end
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_chk_ref_rc
    a_ref_rc :
    assert property (@(posedge clk) disable iff (!rst_n)
        (row_valid && row_cs[r] && (row_cmd inside {elb_pkg::ELB_CMD_REF, elb_pkg::ELB_CMD_SRE}))
        |-> (chk_act_age[r] >= 32'(csr_i.tm.rc)))
    else $error("elb_cmd_maint_timing: REF or SRE less than tRC after an ACT of rank %0d", r);
  end
`endif

endmodule : elb_cmd_maint_timing
