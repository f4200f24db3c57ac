// elb_ecc_dec: SECDED decoder of one beat (combinational), codes of doc/units/ecc.rst: the two
// decode stages of elb_ecc_dpipe without the register between them.
//
// Function: syndrome_o = recomputed check bits (elb_ecc_enc, no poison) XOR check_i (stage 1).
//   Correction from the syndrome (elb_ecc_cor, stage 2): zero: clean; the column of data bit j:
//   data bit j is inverted, ce_o; a unit vector: a check bit was wrong, data unchanged, ce_o;
//   any other nonzero value (double errors, address differences, the poison pattern, three or
//   more errors not aliasing to a column): ue_o, data unchanged. ce_o and ue_o never both set.
//   The decode pipeline instantiates the two stages itself; this module is their combinational
//   composition for a beat decoded in one cycle (the merge unit testbench's decoder).
// Latency: combinational (syndrome tree, 8-bit compares, correcting XOR).
// Handshakes: none.
module elb_ecc_dec #(
    parameter int unsigned DATA_W = 64
) (
    // Received beat and the fold contribution of the address it was read from
    input  logic [                    DATA_W-1:0] data_i,
    input  logic [elb_ecc_pkg::ELB_ECC_CHK_W-1:0] check_i,
    input  logic [elb_ecc_pkg::ELB_ECC_CHK_W-1:0] fold_i,
    // Result
    output logic [                    DATA_W-1:0] data_o,
    output logic [elb_ecc_pkg::ELB_ECC_CHK_W-1:0] syndrome_o,
    output logic                                  ce_o,
    output logic                                  ue_o
);

  localparam int unsigned CHK_W = elb_ecc_pkg::ELB_ECC_CHK_W;

  if ((DATA_W != 32) && (DATA_W != 64)) begin : g_chk_data_w
    $error("elb_ecc_dec: DATA_W must be 32 or 64, got %0d", DATA_W);
  end

  logic [CHK_W-1:0] recomputed;

  elb_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i  (data_i),
      .fold_i  (fold_i),
      .poison_i(1'b0),
      .check_o (recomputed)
  );

  assign syndrome_o = recomputed ^ check_i;

  elb_ecc_cor #(
      .DATA_W(DATA_W)
  ) u_cor (
      .data_i    (data_i),
      .syndrome_i(syndrome_o),
      .data_o    (data_o),
      .ce_o      (ce_o),
      .ue_o      (ue_o)
  );

endmodule : elb_ecc_dec
