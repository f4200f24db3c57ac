// fv_eqy_cmd_gnt: elb_cmd_gnt in dashcam_lite with every port at the harness boundary, for eqy.
// eqy-files: rtl/cmd/elb_cmd_gnt.sv
module fv_eqy_cmd_gnt
  import fv_eqy_pkg::*;
#(
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned ROW_W = CFG.row_w
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic              [NB-1:0]              row_win_i,
    input  logic              [NB-1:0]              col_win_i,
    input  elb_pkg::elb_cmd_e [NB-1:0]              s1_cmd_i,
    input  logic              [NB-1:0]              s1_write_i,
    input  logic              [NB-1:0][ENTRY_W-1:0] s1_entry_i,
    input  logic              [NB-1:0]              s1_vic_i,
    input  logic              [NB-1:0][  ROW_W-1:0] vic_row_i,
    input  logic                                    maint_gnt_any_i,
    input  elb_row_issue_t                          row_maint_i,
    input  logic                                    maint_init_gnt_i,
    input  elb_sched_req_t                          row_rd_i,
    input  elb_sched_req_t                          col_rd_i,
    output elb_gnt_t                                row_gnt_o,
    output elb_gnt_t                                col_gnt_o,
    output elb_row_issue_t                          row_pre_o,
    output logic                                    row_src_init_o,
    output elb_row_issue_t                          row_issue_o,
    output elb_col_issue_t                          col_issue_o,
    output logic                                    row_iss_src_init_o
);
  elb_cmd_gnt #(
      .CFG        (CFG),
      .gnt_t      (elb_gnt_t),
      .sched_req_t(elb_sched_req_t),
      .col_issue_t(elb_col_issue_t),
      .row_issue_t(elb_row_issue_t)
  ) u_dut (
      .*
  );
endmodule : fv_eqy_cmd_gnt
