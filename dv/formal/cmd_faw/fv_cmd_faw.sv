// fv_cmd_faw: formal harness of the tFAW window of elb_cmd_rank_timing for SymbiYosys
// (elb_cmd_faw.sby), in the vision_main configuration (two ranks, four bank groups). A free ACT
// request (rank, bank group) is picked when the unit's act_ok_o allows it, and the pick is on
// the grant input one cycle later, as the command scheduler's grant register puts it; other row
// commands and column grants are free. The unit's own tFAW assertion is the property: an ACT
// comes at least max(tFAW, 1) cycles after the fourth latest ACT of its rank. The harness
// assumes reset in the first cycle, csr_i.tm.faw constant after reset (timing registers switch
// only when the channel is quiesced) and at most 15 core cycles (the DDR4 tFAW of both shipped
// configurations is 9 and 14); every other register field is free in every cycle. For the
// induction it asserts, in every cycle, how the four tFAW counters of a rank follow from the
// ages of its last four ACTs, and that each zero flag is its counter's image.
`include "elb_typedefs.svh"

module fv_cmd_faw (
    // Clock, reset
    input logic                     clk,
    input logic                     rst_n,
    // Register outputs
    input elb_pkg::elb_csr_t        csr_i,
    // ACT request: valid, rank, bank group
    input logic                     act_req_i,
    input logic                     act_rank_i,
    input logic              [ 1:0] act_bg_i,
    // Other row command and column grant (free)
    input logic                     row_other_i,
    input logic              [ 3:0] row_cmd_i,
    input logic              [31:0] col_gnt_bits_i
);
  localparam elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN;

  `ELB_TYPEDEFS(CFG)

  typedef elb_row_issue_t row_issue_t;
  typedef elb_gnt_t gnt_t;

  logic [1:0][3:0][1:0] col_ok;
  logic [1:0][3:0] act_ok;
  row_issue_t row_gnt_q;
  gnt_t col_gnt;
  logic pick;
  logic first_q = 1'b1;  // formal only: the first cycle of the trace
  logic [7:0] faw_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    faw_q   <= csr_i.tm.faw;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q) assume (csr_i.tm.faw == faw_q);
    assume (csr_i.tm.faw <= 8'd15);
    assume (elb_pkg::elb_cmd_e'(row_cmd_i) != elb_pkg::ELB_CMD_ACT);
  end

  assign pick    = act_req_i && act_ok[act_rank_i][act_bg_i];
  assign col_gnt = gnt_t'(col_gnt_bits_i);

  // Grant register: the picked ACT, else a free non-ACT row command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_gnt_q <= '0;
    end else begin
      row_gnt_q       <= '0;
      row_gnt_q.valid <= pick || row_other_i;
      row_gnt_q.cmd   <= pick ? elb_pkg::ELB_CMD_ACT : elb_pkg::elb_cmd_e'(row_cmd_i);
      row_gnt_q.cs    <= pick ? (2'b01 << act_rank_i) : 2'b01;
      row_gnt_q.bg    <= act_bg_i;
    end
  end

  elb_cmd_rank_timing #(
      .CFG        (CFG),
      .row_issue_t(row_issue_t),
      .gnt_t      (gnt_t)
  ) u_rank_timing (
      .clk      (clk),
      .rst_n    (rst_n),
      .csr_i    (csr_i),
      .row_gnt_i(row_gnt_q),
      .col_gnt_i(col_gnt),
      .col_ok_o (col_ok),
      .act_ok_o (act_ok)
  );

  // Invariants of the proof: the slot of the (k+1)-th latest ACT (behind the pointer) holds
  // max(tFAW - 1 - age, 0).
  for (genvar r = 0; r < 2; r++) begin : g_inv
    for (genvar k = 0; k < 4; k++) begin : g_slot
      logic [1:0] slot;
      int age;
      int expect_cnt;

      assign slot = u_rank_timing.faw_ptr_q[r] - 2'(k + 1);
      assign age = int'(u_rank_timing.faw_age_q[r][k]);
      assign expect_cnt = (int'(csr_i.tm.faw) - 1 - age > 0) ? int'(csr_i.tm.faw) - 1 - age : 0;

      always_comb begin
        if (!first_q && rst_n && !u_rank_timing.faw_changed) begin
          assert (int'(u_rank_timing.faw_cnt_q[r][slot]) == expect_cnt);
          assert (u_rank_timing.faw_zero_q[r][k] == (u_rank_timing.faw_cnt_q[r][k] == '0));
        end
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^col_ok;
endmodule : fv_cmd_faw
