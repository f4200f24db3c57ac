// fv_eqy_dfi_wr: elb_dfi_wr in dashcam_lite with every port at the harness boundary, for eqy.
// eqy-files: rtl/common/elb_fifo_sync.sv rtl/dfi/elb_dfi_timeline.sv rtl/dfi/elb_dfi_wr.sv
module fv_eqy_dfi_wr
  import fv_eqy_pkg::*;
#(
    localparam int unsigned NPH = CFG.dfi_ratio,
    localparam int unsigned DFI_DW = elb_pkg::dfi_data_w(CFG),
    localparam int unsigned DFI_MW = elb_pkg::dfi_mask_w(CFG)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  elb_pkg::elb_csr_t                       csr_i,
    input  elb_col_issue_t                          col_issue_i,
    output logic                                    wrd_req_valid_o,
    output elb_wrd_req_t                            wrd_req_o,
    input  logic                                    enc_valid_i,
    input  elb_wrd_coded_t                          enc_i,
    output logic              [NPH-1:0]             dfi_wrdata_en,
    output logic              [NPH-1:0][DFI_DW-1:0] dfi_wrdata,
    output logic              [NPH-1:0][DFI_MW-1:0] dfi_wrdata_mask,
    output logic              [    7:0]             crc_inj_remain_o,
    output logic              [    7:0]             crc_inj_made_o,
    output logic                                    busy_o
);
  elb_dfi_wr #(
      .CFG        (CFG),
      .col_issue_t(elb_col_issue_t),
      .wrd_req_t  (elb_wrd_req_t),
      .wrd_coded_t(elb_wrd_coded_t)
  ) u_dut (
      .*
  );
endmodule : fv_eqy_dfi_wr
