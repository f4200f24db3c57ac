// elb_txn_bank_state: per-bank state of the transaction scheduler kept from issued commands.
//
// Function: the open-row table (open bit and row per bank) from the issued row-slot and column
//   commands, for the insertion-stage row-hit lookup of the pools; the last-served source
//   (pool, port, AXI ID) and the grouping run counter of each bank from the column grants; the
//   per-bank grouping mode for the pick (run: below the cap, capped: at or above it), the
//   grouping-cap event, and the decoded command events (evt_*_o) for the pools' row-hit bits.
// Latency: commands and grants of cycle t update the tables at the end of t; the mode outputs
//   are registers and reflect every grant up to t - 1 and the register values of t - 1;
//   cap_hit_o is high in t + 1 for a grant in t.
// Handshakes: none; cap_hit_o is a one-cycle pulse.
// Timing: the grant inputs come from the pool read of the column grant (about 9 levels); the
//   run update adds an 8-bit increment and compare before the registers.
module elb_txn_bank_state #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type row_issue_t = logic,
    parameter type col_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned BANK_W = elb_pkg::bank_w(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG),
    localparam int unsigned ID_W = CFG.axi_id_w,
    localparam int unsigned ROW_W = CFG.row_w
) (
    // Clock and reset
    input  logic                                clk,
    input  logic                                rst_n,
    // Registers
    input  logic                                pick_mode_i,
    input  logic       [       7:0]             group_cap_i,
    // Issued commands (open-row table)
    input  row_issue_t                          row_issue_i,
    input  col_issue_t                          col_issue_i,
    // Column grant with the granted entry's source and state
    input  logic                                gnt_valid_i,
    input  logic       [BANK_W-1:0]             gnt_bank_i,
    input  logic                                gnt_write_i,
    input  logic       [PORT_W-1:0]             gnt_port_i,
    input  logic       [  ID_W-1:0]             gnt_id_i,
    input  logic                                gnt_same_i,
    input  logic                                gnt_other_i,
    // Open-row table, and per bank its next state and the events of this cycle (fast path)
    output logic       [    NB-1:0]             tab_open_o,
    output logic       [    NB-1:0][ ROW_W-1:0] tab_row_o,
    output logic       [    NB-1:0]             open_next_o,
    output logic       [    NB-1:0]             act_here_o,
    output logic       [    NB-1:0]             row_evt_o,
    output logic       [ ROW_W-1:0]             act_row_o,
    // Last-served source
    output logic       [    NB-1:0]             last_valid_o,
    output logic       [    NB-1:0]             last_write_o,
    output logic       [    NB-1:0][PORT_W-1:0] last_port_o,
    output logic       [    NB-1:0][  ID_W-1:0] last_id_o,
    // Grouping mode per bank (registered) and the cap event
    output logic       [    NB-1:0]             mode_run_o,
    output logic       [    NB-1:0]             mode_cap_o,
    output logic       [    NB-1:0]             at_cap1_o,
    output logic                                grp_en_o,
    output logic                                cap_one_o,
    output logic                                cap_hit_o,
    // Decoded events of the issued commands, for the row-hit bits of the pools
    output logic                                evt_act_o,
    output logic                                evt_pre_o,
    output logic                                evt_rank_close_o,
    output logic                                evt_ap_o,
    output logic       [BANK_W-1:0]             evt_ap_bank_o
);

  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned RUN_W = 8;

  function automatic logic [BANK_W-1:0] flat_bank(
      input logic [RANK_W-1:0] rank, input logic [BG_W-1:0] bg, input logic [BA_W-1:0] ba);
    return BANK_W'({rank, bg, ba});
  endfunction

  // ------------------------------------------------------------------------------------------
  // Open-row table: ACT opens, PRE / PREA / REF / SRE / auto-precharge close
  // ------------------------------------------------------------------------------------------
  logic row_act;
  logic row_pre;
  logic row_rank_close;
  logic col_ap;
  logic [BANK_W-1:0] ap_bank;
  logic [NB-1:0] open_q;
  logic [NB-1:0] open_next;
  logic [NB-1:0] act_here;
  logic [NB-1:0] close_here;
  logic [NB-1:0][ROW_W-1:0] row_q;

  always_comb begin
    row_act = row_issue_i.valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_ACT);
    row_pre = row_issue_i.valid && (row_issue_i.cmd == elb_pkg::ELB_CMD_PRE);
    row_rank_close = row_issue_i.valid && ((row_issue_i.cmd == elb_pkg::ELB_CMD_PREA)
        || (row_issue_i.cmd == elb_pkg::ELB_CMD_REF) || (row_issue_i.cmd == elb_pkg::ELB_CMD_SRE));
    col_ap = col_issue_i.valid && ((col_issue_i.cmd == elb_pkg::ELB_CMD_RDA)
        || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA));
    ap_bank =
        flat_bank(col_issue_i.req.addr.rank, col_issue_i.req.addr.bg, col_issue_i.req.addr.ba);
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      logic [RANK_W-1:0] r;
      logic in_cs;
      logic same_bg_ba;
      r = RANK_W'(b >> (BG_W + BA_W));
      in_cs = |(row_issue_i.cs & (NR'(1) << r));
      same_bg_ba = (row_issue_i.bg == BG_W'(b >> BA_W)) && (row_issue_i.ba == BA_W'(b));
      act_here[b] = row_act && in_cs && same_bg_ba;
      close_here[b] = (row_pre && in_cs && same_bg_ba) || (row_rank_close && in_cs)
          || (col_ap && (ap_bank == BANK_W'(b)));
      if (act_here[b]) begin
        open_next[b] = 1'b1;
      end else if (close_here[b]) begin
        open_next[b] = 1'b0;
      end else begin
        open_next[b] = open_q[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (act_here[b]) begin
        row_q[b] <= row_issue_i.a[ROW_W-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Last-served source and grouping run counter
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] last_valid_q;
  logic [NB-1:0] last_write_q;
  logic [NB-1:0][PORT_W-1:0] last_port_q;
  logic [NB-1:0][ID_W-1:0] last_id_q;
  logic [NB-1:0][RUN_W-1:0] run_q;
  logic [NB-1:0][RUN_W-1:0] run_next;
  logic [NB-1:0] gnt_here;
  logic [RUN_W-1:0] gnt_run;
  logic grp_en;

  assign grp_en = pick_mode_i && (group_cap_i != '0);

  // The granted entry's same-source bit says whether it continues the bank's run.
  always_comb begin
    gnt_run = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      gnt_here[b] = gnt_valid_i && (gnt_bank_i == BANK_W'(b));
      if (!gnt_here[b]) begin
        run_next[b] = run_q[b];
      end else if (last_valid_q[b] && gnt_same_i) begin
        run_next[b] = (run_q[b] == '1) ? run_q[b] : run_q[b] + RUN_W'(1);
      end else begin
        run_next[b] = RUN_W'(1);
      end
      if (gnt_here[b]) begin
        gnt_run = run_next[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
      run_q <= '0;
    end else begin
      last_valid_q <= last_valid_q | gnt_here;
      run_q <= run_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (gnt_here[b]) begin
        last_write_q[b] <= gnt_write_i;
        last_port_q[b] <= gnt_port_i;
        last_id_q[b] <= gnt_id_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Grouping mode per bank and the cap event (registered)
  // ------------------------------------------------------------------------------------------
  logic [NB-1:0] mode_run_q;
  logic [NB-1:0] mode_cap_q;
  logic [NB-1:0] at_cap1_q;
  logic grp_en_q;
  logic cap_one_q;
  logic cap_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_run_q <= '0;
      mode_cap_q <= '0;
      at_cap1_q  <= '0;
      grp_en_q   <= 1'b0;
      cap_one_q  <= 1'b0;
      cap_hit_q  <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NB; b++) begin
        mode_run_q[b] <= grp_en && (run_next[b] < group_cap_i);
        mode_cap_q[b] <= grp_en && (run_next[b] >= group_cap_i);
        at_cap1_q[b]  <= grp_en && ((run_next[b] + RUN_W'(1)) == group_cap_i);
      end
      grp_en_q  <= grp_en;
      cap_one_q <= grp_en && (group_cap_i == 8'd1);
      cap_hit_q <= gnt_valid_i && grp_en && (gnt_run == group_cap_i) && gnt_other_i;
    end
  end

  assign tab_open_o = open_q;
  assign tab_row_o = row_q;
  assign open_next_o = open_next;
  assign act_here_o = act_here;
  assign row_evt_o = act_here | close_here;
  assign act_row_o = row_issue_i.a[ROW_W-1:0];
  assign last_valid_o = last_valid_q;
  assign last_write_o = last_write_q;
  assign last_port_o = last_port_q;
  assign last_id_o = last_id_q;
  assign mode_run_o = mode_run_q;
  assign mode_cap_o = mode_cap_q;
  assign at_cap1_o = at_cap1_q;
  assign grp_en_o = grp_en_q;
  assign cap_one_o = cap_one_q;
  assign cap_hit_o = cap_hit_q;
  assign evt_act_o = row_act;
  assign evt_pre_o = row_pre;
  assign evt_rank_close_o = row_rank_close;
  assign evt_ap_o = col_ap;
  assign evt_ap_bank_o = ap_bank;

  // Row-slot command fields not needed here (maint, flat bank), the column request's payload.
  logic unused;
  assign unused = ^{row_issue_i, col_issue_i};

`ifndef SYNTHESIS
  a_cap_mode :
  assert property (@(posedge clk) disable iff (!rst_n) cap_hit_q |-> $past(grp_en))
  else $error("elb_txn_bank_state: grouping-cap event outside the grouping mode");

  a_mode_excl :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_run_q & mode_cap_q) == '0)
  else $error("elb_txn_bank_state: a bank is both in a grouping run and capped");
`endif

endmodule : elb_txn_bank_state
