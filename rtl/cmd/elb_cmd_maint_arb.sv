// elb_cmd_maint_arb: maintenance-port arbitration of the command scheduler (stage 2).
// Function: a maintenance request is legal when its command class is legal on every rank of its
//   cs (the maintenance timing's per-rank bits; a maintenance ACT needs one rank, its bank idle
//   and the rank's tRRD/tFAW); the lowest-index legal source is granted (work-conserving fixed
//   priority, elb_pkg::elb_maint_src_e order). The granted command is given in issue form: A10
//   forced to 1 for PREA and ZQCL and to 0 for PRE and ZQCS, bank = flat index of (lowest rank in
//   cs, bg, ba). stop_o is the OR of the per-source issue stops. A maintenance RD (the init
//   port's MPR read, one rank) is legal like REF plus the rank's column timer, and its grant
//   blocks the column grant of every rank (gnt_cs_o all ones).
// Latency: combinational; the legality inputs come from flops, the requests are held
//   valid/ready requests of their sources.
// Handshakes: maint_valid_i / maint_i / maint_ready_o valid/ready; maint_ready_o one-hot or zero.
module elb_cmd_maint_arb #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type maint_req_t = logic,
    parameter type row_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NBG = CFG.num_bg,
    localparam int unsigned NM = elb_pkg::ELB_NUM_MAINT
) (
    // Maintenance ports and per-rank issue stops
    input  logic       [NM-1:0]          maint_valid_i,
    input  maint_req_t [NM-1:0]          maint_i,
    output logic       [NM-1:0]          maint_ready_o,
    input  logic       [NM-1:0][ NR-1:0] maint_stop_i,
    // Legality from the rank and maintenance timing
    input  logic       [NR-1:0]          rank_row_ok_i,
    input  logic       [NR-1:0][NBG-1:0] act_ok_i,
    input  logic       [NB-1:0]          bank_idle_i,
    input  logic       [NR-1:0]          ok_mrs_i,
    input  logic       [NR-1:0]          ok_idle_cmd_i,
    input  logic       [NR-1:0]          ok_lp_entry_i,
    input  logic       [NR-1:0]          ok_prea_i,
    input  logic       [NR-1:0]          ok_pdx_i,
    input  logic       [NR-1:0]          ok_srx_i,
    input  logic       [NR-1:0]          ok_mpr_rd_i,
    // Granted command
    output logic                         gnt_any_o,
    output logic       [NR-1:0]          gnt_cs_o,       // ranks without a column grant this cycle
    output row_issue_t                   gnt_cmd_o,
    // Ranks stopped by any source
    output logic       [NR-1:0]          stop_o
);

  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned MREQ_W = $bits(maint_req_t);
  localparam int unsigned A10 = 10;  // DDR4 address bit: auto-precharge, all banks, ZQ long

  typedef logic [BANK_W-1:0] bank_t;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_cmd_maint_arb: configuration outside the supported bounds");
  end

  logic [NM-1:0] maint_legal;
  logic [NM-1:0] maint_gnt;
  bank_t [NM-1:0] maint_bank;  // flat bank of (lowest rank in cs, bg, ba)
  maint_req_t maint_sel;
  bank_t maint_bank_sel;

  always_comb begin
    for (int unsigned s = 0; s < NM; s++) begin
      logic [RANK_W-1:0] rank;
      logic [NR-1:0] ok;
      rank = '0;
      for (int r = int'(NR) - 1; r >= 0; r--) begin
        if (maint_i[s].cs[r]) rank = RANK_W'(r);
      end
      maint_bank[s] = bank_t'({rank, maint_i[s].bg, maint_i[s].ba});
      case (maint_i[s].cmd)
        elb_pkg::ELB_CMD_MRS: ok = ok_mrs_i;
        elb_pkg::ELB_CMD_REF, elb_pkg::ELB_CMD_ZQCL, elb_pkg::ELB_CMD_ZQCS: ok = ok_idle_cmd_i;
        elb_pkg::ELB_CMD_SRE, elb_pkg::ELB_CMD_PDE: ok = ok_lp_entry_i;
        elb_pkg::ELB_CMD_PREA, elb_pkg::ELB_CMD_PRE: ok = ok_prea_i;
        elb_pkg::ELB_CMD_PDX: ok = ok_pdx_i;
        elb_pkg::ELB_CMD_SRX: ok = ok_srx_i;
        elb_pkg::ELB_CMD_RD: begin
          // MPR read of training: the init port only, one rank.
          ok = ok_mpr_rd_i;
          if ((s != int'(elb_pkg::ELB_MAINT_INIT))
              || ((maint_i[s].cs & (maint_i[s].cs - NR'(1'b1))) != '0)) begin
            ok = '0;
          end
        end
        elb_pkg::ELB_CMD_ACT: begin
          // A maintenance ACT (replay) needs one rank, its bank idle and tRRD/tFAW.
          for (int unsigned r = 0; r < NR; r++) begin
            ok[r] = rank_row_ok_i[r] && act_ok_i[r][maint_i[s].bg] && bank_idle_i[maint_bank[s]]
                 && ((maint_i[s].cs & (maint_i[s].cs - NR'(1'b1))) == '0);
          end
        end
        default: ok = '0;
      endcase
      maint_legal[s] = maint_valid_i[s] && (maint_i[s].cs != '0) && ((ok | ~maint_i[s].cs) == '1);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NM; s++) begin
      logic [NM-1:0] higher;
      higher = (NM'(1'b1) << s) - NM'(1'b1);
      maint_gnt[s] = maint_legal[s] && ((maint_legal & higher) == '0);
    end
  end

  always_comb begin
    gnt_cs_o = '0;
    for (int unsigned s = 0; s < NM; s++) begin
      // An MPR read issues on the column phase: no column command of any rank beside it.
      if (maint_gnt[s]) gnt_cs_o |= (maint_i[s].cmd == elb_pkg::ELB_CMD_RD) ? '1 : maint_i[s].cs;
    end
    stop_o = '0;
    for (int unsigned s = 0; s < NM; s++) begin
      stop_o |= maint_stop_i[s];
    end
  end

  assign gnt_any_o = |maint_gnt;
  assign maint_ready_o = maint_gnt;

  // The granted request, one-hot AND-OR select, in issue form.
  always_comb begin
    logic [MREQ_W-1:0] m_bits;
    m_bits = '0;
    maint_bank_sel = '0;
    for (int unsigned s = 0; s < NM; s++) begin
      m_bits |= {MREQ_W{maint_gnt[s]}} & MREQ_W'(maint_i[s]);
      maint_bank_sel |= {BANK_W{maint_gnt[s]}} & maint_bank[s];
    end
    maint_sel = maint_req_t'(m_bits);
  end

  always_comb begin
    gnt_cmd_o = '0;
    gnt_cmd_o.valid = gnt_any_o;
    gnt_cmd_o.cmd = maint_sel.cmd;
    gnt_cmd_o.maint = 1'b1;
    gnt_cmd_o.cs = maint_sel.cs;
    gnt_cmd_o.bank = maint_bank_sel;
    gnt_cmd_o.bg = maint_sel.bg;
    gnt_cmd_o.ba = maint_sel.ba;
    gnt_cmd_o.a = maint_sel.a;
    case (maint_sel.cmd)
      elb_pkg::ELB_CMD_PREA, elb_pkg::ELB_CMD_ZQCL: gnt_cmd_o.a[A10] = 1'b1;
      elb_pkg::ELB_CMD_PRE, elb_pkg::ELB_CMD_ZQCS: gnt_cmd_o.a[A10] = 1'b0;
      default: ;
    endcase
  end

endmodule : elb_cmd_maint_arb

