// elb_dfi_cmd: DFI command phases of Elbe-DDRC.
// Function: encodes the issued row-slot command on phase CFG.row_phase and the issued column
//   command on phase CFG.col_phase + slip with the DDR4 truth table (a write placed by its slip
//   past the last phase goes on the next cycle's phase, from a spill register); every other
//   phase carries DES.
//   A16..A14 of dfi_address always equal ras_n, cas_n, we_n (shared DDR4 pins). CS per rank from
//   row_issue_i.cs or the column command's rank. CA parity (csr.dfi.parity_en) is the even parity
//   of ACT_n, RAS_n/A16, CAS_n/A15, WE_n/A14, BG, BA, A17, A13..A0 of each phase. CKE per rank is
//   ctl_cke_i, forced low from the row phase of PDE or SRE up to the row phase of PDX or SRX. A
//   write or read to rank t drives the ODT of the ranks in csr.dfi.odt_wr_map[t] / odt_rd_map[t]
//   for odt_*_len nCK from odt_*_delay nCK after the command's phase.
//   RESET_n follows ctl_reset_n_i on every phase. par_inv_i inverts dfi_parity_in of its phases
//   (CA parity error injection of the safety monitor).
// Latency: 0 cycles: the command is on the phases in the cycle it is on the issue inputs (the
//   command scheduler's issue registers are the DFI command output register).
// Handshakes: none.
`include "elb_typedefs.svh"

module elb_dfi_cmd #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    localparam int unsigned NR = CFG.num_ranks,
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned BG_W = elb_pkg::bg_w(CFG),
    localparam int unsigned BA_W = elb_pkg::ba_w(CFG),
    localparam int unsigned ADDR_W = elb_pkg::ELB_DFI_ADDR_W
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Register outputs (csr.dfi)
    input  elb_pkg::elb_csr_t                       csr_i,
    // Issued commands (command scheduler issue registers)
    input  row_issue_t                              row_issue_i,
    input  col_issue_t                              col_issue_i,
    // DRAM reset and CKE levels from the init sequencer
    input  logic                                    ctl_reset_n_i,
    input  logic              [ NR-1:0]             ctl_cke_i,
    // CA parity inversion per phase (error injection)
    input  logic              [NPH-1:0]             par_inv_i,
    // DFI command interface, per phase
    output logic              [NPH-1:0][ADDR_W-1:0] dfi_address,
    output logic              [NPH-1:0][  BA_W-1:0] dfi_bank,
    output logic              [NPH-1:0][  BG_W-1:0] dfi_bg,
    output logic              [NPH-1:0]             dfi_act_n,
    output logic              [NPH-1:0]             dfi_ras_n,
    output logic              [NPH-1:0]             dfi_cas_n,
    output logic              [NPH-1:0]             dfi_we_n,
    output logic              [NPH-1:0][    NR-1:0] dfi_cs_n,
    output logic              [NPH-1:0][    NR-1:0] dfi_cke,
    output logic              [NPH-1:0][    NR-1:0] dfi_odt,
    output logic              [NPH-1:0]             dfi_reset_n,
    output logic              [NPH-1:0]             dfi_parity_in,
    // ODT window still open (for the idle indication)
    output logic                                    busy_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and encodings
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RP = CFG.row_phase;
  localparam int unsigned CP = CFG.col_phase;
  localparam int unsigned SLOTS = 64;  // event line positions (nCK)
  localparam int unsigned A10 = 10;  // auto-precharge / all banks / ZQ long
  localparam int unsigned A12 = 12;  // burst chop: 1 = BL8
  localparam int unsigned A_WE = 14;  // A14 = WE_n, A15 = CAS_n, A16 = RAS_n
  localparam int unsigned A_CAS = 15;
  localparam int unsigned A_RAS = 16;
  localparam int unsigned A_COL = 3;  // granule column on A9..A3

  // Command and address signals of one phase.
  typedef struct packed {
    logic [NR-1:0] cs_n;
    logic act_n;
    logic ras_n;
    logic cas_n;
    logic we_n;
    logic [BG_W-1:0] bg;
    logic [BA_W-1:0] ba;
    logic [ADDR_W-1:0] a;
  } ca_t;

  localparam ca_t CA_DES = '{
      cs_n: '1,
      act_n: 1'b1,
      ras_n: 1'b1,
      cas_n: 1'b1,
      we_n: 1'b1,
      bg: '0,
      ba: '0,
      a: ADDR_W'(7) << A_WE
  };

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_dfi_cmd: configuration outside the supported bounds");
  end
  if (ADDR_W != 18) begin : g_chk_addr
    $error("elb_dfi_cmd: the DDR4 address bus is A17..A0");
  end
  // Row and column commands use different phases, so they never meet on one phase.
  if (RP == CP) begin : g_chk_phase
    $error("elb_dfi_cmd: row and column phases must differ");
  end

  // Drives ras_n, cas_n, we_n and their address bits together.
  function automatic ca_t set_cmd(input ca_t ca, input logic ras_n, input logic cas_n,
                                  input logic we_n);
    ca_t c;
    c = ca;
    c.ras_n = ras_n;
    c.cas_n = cas_n;
    c.we_n = we_n;
    c.a[A_RAS] = ras_n;
    c.a[A_CAS] = cas_n;
    c.a[A_WE] = we_n;
    return c;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Row-slot command
  // ------------------------------------------------------------------------------------------
  ca_t row_ca;

  always_comb begin
    row_ca = CA_DES;
    if (row_issue_i.valid) begin
      row_ca.cs_n = ~row_issue_i.cs;
      row_ca.bg = row_issue_i.bg;
      row_ca.ba = row_issue_i.ba;
      row_ca.a = '0;
      case (row_issue_i.cmd)
        elb_pkg::ELB_CMD_ACT: begin
          // ACT_n low: RAS_n, CAS_n, WE_n carry row bits A16, A15, A14.
          row_ca.act_n = 1'b0;
          row_ca.a = row_issue_i.a;
          row_ca = set_cmd(row_ca, row_issue_i.a[A_RAS], row_issue_i.a[A_CAS], row_issue_i.a[A_WE]);
        end
        elb_pkg::ELB_CMD_PRE: row_ca = set_cmd(row_ca, 1'b0, 1'b1, 1'b0);
        elb_pkg::ELB_CMD_PREA: begin
          row_ca.a[A10] = 1'b1;
          row_ca = set_cmd(row_ca, 1'b0, 1'b1, 1'b0);
        end
        elb_pkg::ELB_CMD_REF, elb_pkg::ELB_CMD_SRE: row_ca = set_cmd(row_ca, 1'b0, 1'b0, 1'b1);
        elb_pkg::ELB_CMD_MRS: begin
          row_ca.a = row_issue_i.a;
          row_ca   = set_cmd(row_ca, 1'b0, 1'b0, 1'b0);
        end
        elb_pkg::ELB_CMD_ZQCL: begin
          row_ca.a[A10] = 1'b1;
          row_ca = set_cmd(row_ca, 1'b1, 1'b1, 1'b0);
        end
        elb_pkg::ELB_CMD_ZQCS: row_ca = set_cmd(row_ca, 1'b1, 1'b1, 1'b0);
        // PDE, PDX, SRX (CKE change with DES), NOP and anything else: deselect.
        default: row_ca = CA_DES;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Column command
  // ------------------------------------------------------------------------------------------
  ca_t  col_ca;
  logic col_is_wr;

  assign col_is_wr = (col_issue_i.cmd == elb_pkg::ELB_CMD_WR)
                  || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA);

  always_comb begin
    col_ca = CA_DES;
    if (col_issue_i.valid && (col_is_wr || (col_issue_i.cmd == elb_pkg::ELB_CMD_RD)
                              || (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA))) begin
      col_ca.cs_n = ~(NR'(1) << col_issue_i.req.addr.rank);
      col_ca.bg = col_issue_i.req.addr.bg;
      col_ca.ba = col_issue_i.req.addr.ba;
      col_ca.a = '0;
      col_ca.a[A12] = 1'b1;
      col_ca.a[A10] = (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA)
                   || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA);
      col_ca.a[A_COL+:elb_pkg::gcol_w(CFG)] = col_issue_i.req.addr.col;
      col_ca = set_cmd(col_ca, 1'b1, 1'b0, !col_is_wr);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Column phase: col_phase + slip of this cycle, or, at or past R, of the next cycle (spill).
  // The command scheduler gives no row-slot command for a cycle whose row phase a spilled write
  // takes, and a spilled phase lies below col_phase, so it never meets that cycle's own column
  // command.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned POS_W = elb_pkg::ELB_SLIP_W + 1;

  logic [POS_W-1:0] col_pos;  // col_phase + slip
  logic col_valid;
  logic col_spill;
  logic spill_valid_q;
  logic [POS_W-1:0] spill_ph_q;
  ca_t spill_ca_q;

  assign col_valid = col_issue_i.valid && (col_is_wr || (col_issue_i.cmd == elb_pkg::ELB_CMD_RD)
                                        || (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA));
  assign col_pos = POS_W'(CP) + POS_W'(col_issue_i.slip);
  assign col_spill = col_valid && (col_pos >= POS_W'(NPH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid_q <= 1'b0;
    end else begin
      spill_valid_q <= col_spill;
    end
  end

  always_ff @(posedge clk) begin
    if (col_spill) begin
      spill_ph_q <= col_pos - POS_W'(NPH);
      spill_ca_q <= col_ca;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases and parity
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned ph = 0; ph < NPH; ph++) begin
      ca_t ca;
      if (spill_valid_q && (spill_ph_q == POS_W'(ph))) begin
        ca = spill_ca_q;
      end else if (ph == RP) begin
        ca = row_ca;
      end else if (col_valid && !col_spill && (col_pos == POS_W'(ph))) begin
        ca = col_ca;
      end else begin
        ca = CA_DES;
      end
      dfi_cs_n[ph] = ca.cs_n;
      dfi_act_n[ph] = ca.act_n;
      dfi_ras_n[ph] = ca.ras_n;
      dfi_cas_n[ph] = ca.cas_n;
      dfi_we_n[ph] = ca.we_n;
      dfi_bg[ph] = ca.bg;
      dfi_bank[ph] = ca.ba;
      dfi_address[ph] = ca.a;
      // Even parity over the signals DDR4 CA parity covers (A16..A14 are RAS_n, CAS_n, WE_n).
      dfi_parity_in[ph] = csr_i.dfi.parity_en
                       && (par_inv_i[ph] ^ (^{ca.act_n, ca.ras_n, ca.cas_n, ca.we_n, ca.bg, ca.ba,
                                              ca.a[17], ca.a[13:0]}));
      dfi_reset_n[ph] = ctl_reset_n_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // CKE: power-down and self-refresh state per rank
  // ------------------------------------------------------------------------------------------
  logic [NR-1:0] cke_low_q;
  logic [NR-1:0] cke_low_d;

  always_comb begin
    cke_low_d = cke_low_q;
    if (row_issue_i.valid) begin
      case (row_issue_i.cmd)
        elb_pkg::ELB_CMD_PDE, elb_pkg::ELB_CMD_SRE: cke_low_d = cke_low_q | row_issue_i.cs;
        elb_pkg::ELB_CMD_PDX, elb_pkg::ELB_CMD_SRX: cke_low_d = cke_low_q & ~row_issue_i.cs;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cke_low_q <= '0;
    end else begin
      cke_low_q <= cke_low_d;
    end
  end

  // Phases before the row phase keep the old state; the row phase and later take the new one.
  localparam logic [NPH-1:0] NEW_CKE_PH = ~((NPH'(1) << RP) - NPH'(1));

  always_comb begin
    for (int unsigned ph = 0; ph < NPH; ph++) begin
      dfi_cke[ph] = ctl_cke_i & ~(NEW_CKE_PH[ph] ? cke_low_d : cke_low_q);
    end
  end

  // ------------------------------------------------------------------------------------------
  // ODT per target rank: a write or read to rank t drives the ODT of the ranks in its map entry
  // from delay to delay + len - 1 nCK after the command's phase. One event line per rank, so
  // windows of close commands merge per rank. The window masks (a shift by the programmed
  // delay) are registered from csr every cycle, off the command path.
  // ------------------------------------------------------------------------------------------
  localparam logic [SLOTS-1:0] ONES = '1;

  logic [SLOTS-1:0] odt_wr_mask_q;
  logic [SLOTS-1:0] odt_rd_mask_q;
  logic             col_is_rd;
  logic [   NR-1:0] odt_line_busy;

  assign col_is_rd = (col_issue_i.cmd == elb_pkg::ELB_CMD_RD)
                  || (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odt_wr_mask_q <= '0;
      odt_rd_mask_q <= '0;
    end else begin
      odt_wr_mask_q <= ~(ONES << csr_i.dfi.odt_wr_len) << (CP + int'(csr_i.dfi.odt_wr_delay));
      odt_rd_mask_q <= ~(ONES << csr_i.dfi.odt_rd_len) << (CP + int'(csr_i.dfi.odt_rd_delay));
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_odt
    logic [SLOTS-1:0] ins;
    logic [  NPH-1:0] now;
    logic             wr_here;
    logic             rd_here;

    assign wr_here = col_issue_i.valid && col_is_wr
                  && csr_i.dfi.odt_wr_map[col_issue_i.req.addr.rank][r];
    assign rd_here = col_issue_i.valid && col_is_rd
                  && csr_i.dfi.odt_rd_map[col_issue_i.req.addr.rank][r];
    assign ins = (wr_here ? odt_wr_mask_q << col_issue_i.slip : '0)
              | (rd_here ? odt_rd_mask_q : '0);

    elb_dfi_timeline #(
        .R            (NPH),
        .SLOTS        (SLOTS),
        .CHECK_OVERLAP(1'b0)
    ) u_odt_line (
        .clk   (clk),
        .rst_n (rst_n),
        .ins_i (ins),
        .now_o (now),
        .busy_o(odt_line_busy[r])
    );

    for (genvar ph = 0; ph < NPH; ph++) begin : g_ph
      assign dfi_odt[ph][r] = now[ph];
    end
  end

  assign busy_o = (|odt_line_busy) || spill_valid_q;

  // Fields of the inputs that the command phases do not use.
  logic unused_inputs;
  assign unused_inputs = ^{row_issue_i, col_issue_i, csr_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A command addresses at least one rank; a column command exactly one.
  a_row_cs :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_i.valid && !(row_issue_i.cmd inside {elb_pkg::ELB_CMD_NOP, elb_pkg::ELB_CMD_PDE,
      elb_pkg::ELB_CMD_PDX, elb_pkg::ELB_CMD_SRX}) |-> (row_issue_i.cs != '0))
  else $error("elb_dfi_cmd: row command without a chip select");
  a_col_cs :
  assert property (@(posedge clk) disable iff (!rst_n) col_issue_i.valid |-> $onehot(~col_ca.cs_n))
  else $error("elb_dfi_cmd: column command without exactly one chip select");
  // A spilled column command never meets a row-slot command (the command scheduler's rule) and
  // only writes with write CRC on are placed past the column phase.
  a_spill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_valid_q && (spill_ph_q == POS_W'(RP)) |-> !row_issue_i.valid)
  else $error("elb_dfi_cmd: spilled column command and a row-slot command on one phase");
  a_slip_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid && (col_issue_i.slip != '0) |-> (col_is_wr && csr_i.dfi.wr_crc_en))
  else $error("elb_dfi_cmd: slip on a read or with write CRC off");
  // The address bits shared with RAS_n, CAS_n and WE_n agree on every phase.
  for (genvar ph = 0; ph < NPH; ph++) begin : g_pin_chk
    a_shared_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
        dfi_address[ph][A_RAS:A_WE] == {dfi_ras_n[ph], dfi_cas_n[ph], dfi_we_n[ph]})
    else $error("elb_dfi_cmd: A16..A14 disagree with RAS_n, CAS_n, WE_n on phase %0d", ph);
  end
  // Power-down and self-refresh entry only from CKE high, exit only from CKE low.
  a_cke_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_i.valid && (row_issue_i.cmd inside {elb_pkg::ELB_CMD_PDE, elb_pkg::ELB_CMD_SRE})
      |-> ((cke_low_q & row_issue_i.cs) == '0))
  else $error("elb_dfi_cmd: power-down or self-refresh entry with CKE already low");
  a_cke_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_i.valid && (row_issue_i.cmd inside {elb_pkg::ELB_CMD_PDX, elb_pkg::ELB_CMD_SRX})
      |-> ((~cke_low_q & row_issue_i.cs) == '0))
  else $error("elb_dfi_cmd: power-down or self-refresh exit with CKE high");
`endif

endmodule : elb_dfi_cmd
