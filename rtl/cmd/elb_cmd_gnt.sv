// elb_cmd_gnt: grant and issue registers of the command scheduler.
//
// Function: loads the stage-2 winners of elb_cmd_sched into the registered index-form grants
//   (row_gnt_o, col_gnt_o: one-hot AND-OR selects of bank index, command, pool and entry from
//   the bank machines' request registers), the row-slot command in issue form (row_pre_o: a
//   maintenance grant or the bank's cs, bank, bg, ba, without the ACT row), and one cycle later
//   the issue registers row_issue_o / col_issue_o with the pool-read payload (ACT row from
//   row_rd_i, or from vic_row_i of the bank for a victim-refresh ACT; column request from
//   col_rd_i).
// Latency: pick in g, grants and row_pre_o in g + 1, issue registers in g + 2.
// Handshakes: none; the winners are one-hot or zero (checked in elb_cmd_sched).
module elb_cmd_gnt #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type gnt_t = logic,
    parameter type sched_req_t = logic,
    parameter type col_issue_t = logic,
    parameter type row_issue_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned ROW_W = CFG.row_w
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Stage-2 winners, one-hot or zero
    input  logic              [NB-1:0]              row_win_i,
    input  logic              [NB-1:0]              col_win_i,
    // Stage-1 request registers (in the bank machines)
    input  elb_pkg::elb_cmd_e [NB-1:0]              s1_cmd_i,
    input  logic              [NB-1:0]              s1_write_i,
    input  logic              [NB-1:0][ENTRY_W-1:0] s1_entry_i,
    input  logic              [NB-1:0]              s1_vic_i,
    // Victim rows of the banks (elb_rhm registers), read for a victim-refresh ACT
    input  logic              [NB-1:0][  ROW_W-1:0] vic_row_i,
    // Maintenance grant of this cycle in issue form; maint_init_gnt_i: granted to the init port
    input  logic                                    maint_gnt_any_i,
    input  row_issue_t                              row_maint_i,
    input  logic                                    maint_init_gnt_i,
    // Pool reads of the registered grants (same cycle)
    input  sched_req_t                              row_rd_i,
    input  sched_req_t                              col_rd_i,
    // Registered grants in index form, row-slot register in issue form, init-port flag
    output gnt_t                                    row_gnt_o,
    output gnt_t                                    col_gnt_o,
    output row_issue_t                              row_pre_o,
    output logic                                    row_src_init_o,
    // Issue registers, and the init-port flag of the issued row-slot command
    output row_issue_t                              row_issue_o,
    output col_issue_t                              col_issue_o,
    output logic                                    row_iss_src_init_o
);

  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned ADDR_W = elb_pkg::ELB_DFI_ADDR_W;
  localparam int unsigned CMD_W = $bits(elb_pkg::elb_cmd_e);

  // ------------------------------------------------------------------------------------------
  // Grant registers. row_pre_q is the row-slot command picked in the cycle before, in issue
  // form without the ACT row (bank or maintenance); the timing units read it.
  // ------------------------------------------------------------------------------------------
  row_issue_t row_pre_d;
  row_issue_t row_pre_q;
  logic row_pre_valid_q;
  logic row_src_init_q;
  gnt_t row_gnt_d;
  gnt_t row_gnt_q;
  logic row_gnt_valid_q;
  gnt_t col_gnt_d;
  gnt_t col_gnt_q;
  logic col_gnt_valid_q;
  row_issue_t row_pre;
  gnt_t col_gnt;

  always_comb begin
    row_pre = row_pre_q;
    row_pre.valid = row_pre_valid_q;
    col_gnt = col_gnt_q;
    col_gnt.valid = col_gnt_valid_q;
    row_gnt_o = row_gnt_q;
    row_gnt_o.valid = row_gnt_valid_q;
    col_gnt_o = col_gnt;
  end

  // Issue registers
  row_issue_t row_iss_q;
  logic row_iss_valid_q;
  logic row_iss_src_init_q;
  col_issue_t col_iss_q;
  logic col_iss_valid_q;

  always_comb begin
    row_issue_o = row_iss_q;
    row_issue_o.valid = row_iss_valid_q;
    col_issue_o = col_iss_q;
    col_issue_o.valid = col_iss_valid_q;
  end

  // ------------------------------------------------------------------------------------------
  // Grant registers: one-hot AND-OR selects of index, command and entry
  // ------------------------------------------------------------------------------------------
  always_comb begin
    logic [BANK_W-1:0] row_bank;
    logic [BANK_W-1:0] col_bank;
    logic [CMD_W-1:0] row_cmd;
    logic [CMD_W-1:0] col_cmd;
    logic row_write;
    logic row_vic;
    logic col_write;
    logic [ENTRY_W-1:0] row_entry;
    logic [ENTRY_W-1:0] col_entry;
    row_bank  = '0;
    col_bank  = '0;
    row_cmd   = '0;
    col_cmd   = '0;
    row_write = 1'b0;
    row_vic   = 1'b0;
    col_write = 1'b0;
    row_entry = '0;
    col_entry = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      row_bank |= {BANK_W{row_win_i[b]}} & BANK_W'(b);
      row_cmd |= {CMD_W{row_win_i[b]}} & CMD_W'(s1_cmd_i[b]);
      row_write |= row_win_i[b] && s1_write_i[b];
      row_vic |= row_win_i[b] && s1_vic_i[b];
      row_entry |= {ENTRY_W{row_win_i[b]}} & s1_entry_i[b];
      col_bank |= {BANK_W{col_win_i[b]}} & BANK_W'(b);
      col_cmd |= {CMD_W{col_win_i[b]}} & CMD_W'(s1_cmd_i[b]);
      col_write |= col_win_i[b] && s1_write_i[b];
      col_entry |= {ENTRY_W{col_win_i[b]}} & s1_entry_i[b];
    end
    row_gnt_d = '0;
    row_gnt_d.valid = |row_win_i;
    row_gnt_d.cmd = elb_pkg::elb_cmd_e'(row_cmd);
    row_gnt_d.write = row_write;
    row_gnt_d.vic = row_vic;
    row_gnt_d.bank = row_bank;
    row_gnt_d.entry = row_entry;
    col_gnt_d = '0;
    col_gnt_d.valid = |col_win_i;
    col_gnt_d.cmd = elb_pkg::elb_cmd_e'(col_cmd);
    col_gnt_d.write = col_write;
    col_gnt_d.bank = col_bank;
    col_gnt_d.entry = col_entry;
  end

  // Rank of the granted bank: the upper bits of the flat bank index.
  logic [RANK_W-1:0] row_gnt_rank;

  if (NR > 1) begin : g_gnt_rank
    assign row_gnt_rank = row_gnt_d.bank[BG_W+BA_W+:RANK_W];
  end else begin : g_gnt_rank_one
    assign row_gnt_rank = '0;
  end

  // Row slot in issue form: a maintenance grant takes it (no bank row grant then).
  always_comb begin
    row_pre_d = '0;
    if (maint_gnt_any_i) begin
      row_pre_d = row_maint_i;
    end else begin
      row_pre_d.valid = row_gnt_d.valid;
      row_pre_d.cmd = row_gnt_d.cmd;
      row_pre_d.maint = 1'b0;
      row_pre_d.vic = row_gnt_d.vic;
      row_pre_d.cs = NR'(1) << row_gnt_rank;
      row_pre_d.bank = row_gnt_d.bank;
      row_pre_d.bg = row_gnt_d.bank[BA_W+:BG_W];
      row_pre_d.ba = row_gnt_d.bank[BA_W-1:0];
      row_pre_d.a = '0;
    end
  end

  // Control: valid bits and the ZQCL source flags are reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pre_valid_q <= 1'b0;
      row_gnt_valid_q <= 1'b0;
      col_gnt_valid_q <= 1'b0;
      row_src_init_q  <= 1'b0;
    end else begin
      row_pre_valid_q <= row_pre_d.valid;
      row_gnt_valid_q <= row_gnt_d.valid;
      col_gnt_valid_q <= col_gnt_d.valid;
      row_src_init_q  <= maint_init_gnt_i;
    end
  end

  // Datapath: payloads loaded on a grant, no reset.
  always_ff @(posedge clk) begin
    if (row_pre_d.valid) row_pre_q <= row_pre_d;
  end

  always_ff @(posedge clk) begin
    if (row_gnt_d.valid) row_gnt_q <= row_gnt_d;
  end

  always_ff @(posedge clk) begin
    if (col_gnt_d.valid) col_gnt_q <= col_gnt_d;
  end

  // ------------------------------------------------------------------------------------------
  // Issue registers: the pool-read payload of the registered grants
  // ------------------------------------------------------------------------------------------
  row_issue_t row_iss_d;
  col_issue_t col_iss_d;

  always_comb begin
    row_iss_d = row_pre;
    if (!row_pre.maint && (row_pre.cmd == elb_pkg::ELB_CMD_ACT)) begin
      row_iss_d.a = row_pre.vic ? ADDR_W'(vic_row_i[row_pre.bank]) : ADDR_W'(row_rd_i.addr.row);
    end
    col_iss_d = '0;
    col_iss_d.valid = col_gnt.valid;
    col_iss_d.cmd = col_gnt.cmd;
    col_iss_d.req = col_rd_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_iss_valid_q <= 1'b0;
      col_iss_valid_q <= 1'b0;
      row_iss_src_init_q <= 1'b0;
    end else begin
      row_iss_valid_q <= row_pre.valid;
      col_iss_valid_q <= col_gnt.valid;
      row_iss_src_init_q <= row_src_init_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_pre.valid) row_iss_q <= row_iss_d;
  end

  always_ff @(posedge clk) begin
    if (col_gnt.valid) col_iss_q <= col_iss_d;
  end

  // Fields of the pool reads not used here: everything of the row read but its row.
  logic unused_rd;
  assign unused_rd = ^{row_rd_i};


  assign row_pre_o = row_pre;
  assign row_src_init_o = row_src_init_q;
  assign row_iss_src_init_o = row_iss_src_init_q;

endmodule : elb_cmd_gnt
