// elb_cmd_issue_chk: independent constraint checker of the command scheduler (simulation only).
//
// Function: keeps, from the issued commands row_issue_i / col_issue_i and a cycle counter, the
//   last issue times per (rank, bank group, class), the last four ACTs per rank and the
//   maintenance history, and flags every violation of the column, ACT, tFAW and maintenance
//   distances of doc/units/cmd.rst. It reads the issued stream only, never the pick, so it
//   checks the scheduler's counters against a second, direct formulation of the same rules.
// Latency: a violation is flagged in the cycle its command shows on the issue registers.
// Handshakes: none. row_src_init_i marks a row-slot command granted to the init port (ZQCL:
//   tZQinit instead of tZQoper). The body is outside synthesis; elb_cmd_sched instantiates the
//   checker only in simulation.
module elb_cmd_issue_chk #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic
) (
    // Clock and reset
    input logic              clk,
    input logic              rst_n,
    // Register outputs (csr.tm)
    input elb_pkg::elb_csr_t csr_i,
    // Issued commands, and the init-port source of the issued row-slot command
    input row_issue_t        row_issue_i,
    input col_issue_t        col_issue_i,
    input logic              row_src_init_i
);

`ifndef SYNTHESIS
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned NBG = CFG.num_bg;
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);

  // Register fields other than the distances, row-slot fields the checker does not time by.
  logic unused;
  assign unused = ^{csr_i, row_issue_i};

  localparam longint NEVER = -64'sd1000000;
  typedef longint hist_rg_t[NR][NBG];
  typedef longint hist_r_t[NR];

  longint now_q;
  hist_rg_t last_rd_q;
  hist_rg_t last_wr_q;
  hist_rg_t last_act_q;
  longint act4_q[NR][4];  // last four ACT times per rank, [0] newest
  hist_r_t last_ref_q;
  hist_r_t last_zqcl_q;
  hist_r_t last_zqcs_q;
  hist_r_t last_pdx_q;
  hist_r_t last_srx_q;
  hist_r_t last_mrs_q;
  hist_r_t last_lp_q;
  hist_r_t last_maint_q;
  logic [NR-1:0] zqcl_init_q;

  function automatic longint dmin(input logic [15:0] v);
    return (v < 16'd1) ? 64'sd1 : longint'(v);
  endfunction

  logic chk_col_wr;
  logic chk_row_lp;
  logic col_viol;
  logic row_viol;

  assign chk_col_wr = (col_issue_i.cmd == elb_pkg::ELB_CMD_WR)
                   || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA);
  assign chk_row_lp = row_issue_i.cmd inside {elb_pkg::ELB_CMD_PDE, elb_pkg::ELB_CMD_SRE,
                                               elb_pkg::ELB_CMD_PDX, elb_pkg::ELB_CMD_SRX};

  // Distances common to every command of a rank after maintenance commands.
  function automatic logic maint_viol(input logic [RANK_W-1:0] r, input logic column);
    logic v;
    v = 1'b0;
    v |= (now_q - last_ref_q[r]) < dmin(csr_i.tm.rfc);
    v |= (now_q - last_zqcl_q[r]) < dmin(zqcl_init_q[r] ? csr_i.tm.zqinit : csr_i.tm.zqoper);
    v |= (now_q - last_zqcs_q[r]) < dmin(16'(csr_i.tm.zqcs));
    v |= (now_q - last_pdx_q[r]) < dmin(16'(csr_i.tm.xp));
    v |= (now_q - last_srx_q[r]) < dmin(column ? csr_i.tm.xsdll : csr_i.tm.xs);
    v |= (now_q - last_maint_q[r]) < 64'sd2;
    return v;
  endfunction

  always_comb begin
    int unsigned r;
    int unsigned g;
    logic [15:0] ccd;
    logic [15:0] wtr;
    logic [15:0] from_rd;
    logic [15:0] from_wr;
    col_viol = 1'b0;
    ccd = '0;
    wtr = '0;
    from_rd = '0;
    from_wr = '0;
    r = int'(col_issue_i.req.addr.rank);
    g = int'(col_issue_i.req.addr.bg);
    if (col_issue_i.valid && (r < NR)) begin
      for (int unsigned r2 = 0; r2 < NR; r2++) begin
        for (int unsigned g2 = 0; g2 < NBG; g2++) begin
          ccd = 16'((g2 == g) ? csr_i.tm.ccd_l : csr_i.tm.ccd_s);
          wtr = 16'((g2 == g) ? csr_i.tm.wtr_l : csr_i.tm.wtr_s);
          if (r2 == r) begin
            from_rd = chk_col_wr ? ((ccd > 16'(csr_i.tm.rtw)) ? ccd : 16'(csr_i.tm.rtw)) : ccd;
            from_wr = chk_col_wr ? ccd : ((ccd > wtr) ? ccd : wtr);
          end else begin
            from_rd = 16'(chk_col_wr ? csr_i.tm.rd_wr_rank : csr_i.tm.rd_rd_rank);
            from_wr = 16'(chk_col_wr ? csr_i.tm.wr_wr_rank : csr_i.tm.wr_rd_rank);
          end
          col_viol |= (now_q - last_rd_q[r2][g2]) < dmin(from_rd);
          col_viol |= (now_q - last_wr_q[r2][g2]) < dmin(from_wr);
        end
      end
      col_viol |= maint_viol(RANK_W'(r), 1'b1);
      col_viol |= (now_q - last_mrs_q[r]) < dmin(16'(csr_i.tm.mod));
      col_viol |= row_issue_i.valid && row_issue_i.maint && row_issue_i.cs[r];
    end
  end

  always_comb begin
    row_viol = 1'b0;
    if (row_issue_i.valid) begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (row_issue_i.cs[r]) begin
          row_viol |= maint_viol(RANK_W'(r), 1'b0);
          if (row_issue_i.cmd == elb_pkg::ELB_CMD_MRS) begin
            row_viol |= (now_q - last_mrs_q[r]) < dmin(16'(csr_i.tm.mrd));
          end else begin
            row_viol |= (now_q - last_mrs_q[r]) < dmin(16'(csr_i.tm.mod));
          end
          if (chk_row_lp) begin
            row_viol |= (now_q - last_lp_q[r]) < dmin(16'(csr_i.tm.cke));
          end
          if (row_issue_i.cmd == elb_pkg::ELB_CMD_ACT) begin
            for (int unsigned g2 = 0; g2 < NBG; g2++) begin
              row_viol |= (now_q - last_act_q[r][g2]) <
                  dmin(16'((g2 == int'(row_issue_i.bg)) ? csr_i.tm.rrd_l : csr_i.tm.rrd_s));
            end
            row_viol |= (now_q - act4_q[r][3]) < dmin(16'(csr_i.tm.faw));
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= 0;
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned g = 0; g < NBG; g++) begin
          last_rd_q[r][g]  <= NEVER;
          last_wr_q[r][g]  <= NEVER;
          last_act_q[r][g] <= NEVER;
        end
        for (int unsigned i = 0; i < 4; i++) act4_q[r][i] <= NEVER;
        last_ref_q[r] <= NEVER;
        last_zqcl_q[r] <= NEVER;
        last_zqcs_q[r] <= NEVER;
        last_pdx_q[r] <= NEVER;
        last_srx_q[r] <= NEVER;
        last_mrs_q[r] <= NEVER;
        last_lp_q[r] <= NEVER;
        last_maint_q[r] <= NEVER;
      end
      zqcl_init_q <= '0;
    end else begin
      now_q <= now_q + 1;
      if (col_issue_i.valid && (int'(col_issue_i.req.addr.rank) < NR)) begin
        if (chk_col_wr) begin
          last_wr_q[col_issue_i.req.addr.rank][col_issue_i.req.addr.bg] <= now_q;
        end else begin
          last_rd_q[col_issue_i.req.addr.rank][col_issue_i.req.addr.bg] <= now_q;
        end
      end
      for (int unsigned r = 0; r < NR; r++) begin
        if (row_issue_i.valid && row_issue_i.cs[r]) begin
          if (row_issue_i.maint) last_maint_q[r] <= now_q;
          if (chk_row_lp) last_lp_q[r] <= now_q;
          case (row_issue_i.cmd)
            elb_pkg::ELB_CMD_ACT: begin
              last_act_q[r][row_issue_i.bg] <= now_q;
              act4_q[r][0] <= now_q;
              for (int unsigned i = 1; i < 4; i++) act4_q[r][i] <= act4_q[r][i-1];
            end
            elb_pkg::ELB_CMD_REF: last_ref_q[r] <= now_q;
            elb_pkg::ELB_CMD_ZQCL: begin
              last_zqcl_q[r] <= now_q;
              zqcl_init_q[r] <= row_src_init_i;
            end
            elb_pkg::ELB_CMD_ZQCS: last_zqcs_q[r] <= now_q;
            elb_pkg::ELB_CMD_PDX: last_pdx_q[r] <= now_q;
            elb_pkg::ELB_CMD_SRX: last_srx_q[r] <= now_q;
            elb_pkg::ELB_CMD_MRS: last_mrs_q[r] <= now_q;
            default: ;
          endcase
        end
      end
    end
  end

  // Write bursts with CRC (doc/units/cmd.rst, "Write bursts with CRC"): positions in nCK on
  // the DFI phases, now * R + col_phase + slip; consecutive writes at least 5 nCK apart, writes
  // of one bank group at least ccd_l whole cycles of phases apart; slip 0 with CRC off.
  localparam longint R = longint'(CFG.dfi_ratio);
  longint wr_pos;
  longint last_wr_pos_q;
  longint last_wr_bg_pos_q[NR][NBG];
  logic   crc_viol;

  assign wr_pos = now_q * R + longint'(CFG.col_phase) + longint'(col_issue_i.slip);

  always_comb begin
    crc_viol = 1'b0;
    if (col_issue_i.valid && chk_col_wr && (int'(col_issue_i.req.addr.rank) < NR)) begin
      if (!csr_i.dfi.wr_crc_en) begin
        crc_viol = (col_issue_i.slip != '0);
      end else begin
        crc_viol |= (wr_pos - last_wr_pos_q) < longint'(elb_pkg::ELB_CRC_BURST_NCK);
        crc_viol |= (wr_pos - last_wr_bg_pos_q[col_issue_i.req.addr.rank][col_issue_i.req.addr.bg])
                    < longint'(csr_i.tm.ccd_l) * R;
      end
    end else if (col_issue_i.valid) begin
      crc_viol = (col_issue_i.slip != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_pos_q <= NEVER;
      for (int unsigned r = 0; r < NR; r++) begin
        for (int unsigned g = 0; g < NBG; g++) last_wr_bg_pos_q[r][g] <= NEVER;
      end
    end else if (col_issue_i.valid && chk_col_wr && (int'(col_issue_i.req.addr.rank) < NR)) begin
      last_wr_pos_q <= wr_pos;
      last_wr_bg_pos_q[col_issue_i.req.addr.rank][col_issue_i.req.addr.bg] <= wr_pos;
    end
  end

  a_wr_crc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !crc_viol)
  else $error("elb_cmd_issue_chk: write burst spacing or slip violates the write CRC rules");

  a_col_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !col_viol)
  else $error("elb_cmd_issue_chk: issued column command violates a rank or bank-group distance");
  a_row_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !row_viol)
  else $error("elb_cmd_issue_chk: issued row-slot command violates a rank distance");
`endif

endmodule : elb_cmd_issue_chk
