// elb_ecc_cor: SECDED correction of one beat from its syndrome (combinational), codes of
// doc/units/ecc.rst; decode stage 2.
//
// Function: syndrome_i is the recomputed check bits (elb_ecc_enc, no poison, with the fold of
//   the address read) XOR the received check bits, registered in decode stage 1. Zero: clean.
//   Equal to the column of data bit j: data bit j is inverted, ce_o. Equal to a unit vector: a
//   check bit was wrong, data unchanged, ce_o. Any other nonzero value (double errors, address
//   differences, the poison pattern, three or more errors not aliasing to a column): ue_o, data
//   unchanged. ce_o and ue_o are never both set.
// Latency: combinational (8-bit compares against the columns, correcting XOR).
// Handshakes: none. The clocked checks of these outputs are in elb_ecc_dpipe.
module elb_ecc_cor #(
    parameter int unsigned DATA_W = 64
) (
    // Received data bits of the beat and its registered syndrome
    input  logic [                    DATA_W-1:0] data_i,
    input  logic [elb_ecc_pkg::ELB_ECC_CHK_W-1:0] syndrome_i,
    // Result
    output logic [                    DATA_W-1:0] data_o,
    output logic                                  ce_o,
    output logic                                  ue_o
);

  localparam int unsigned CHK_W = elb_ecc_pkg::ELB_ECC_CHK_W;
  localparam elb_ecc_pkg::elb_ecc_dcols_t COLS = elb_ecc_pkg::data_cols();

  if ((DATA_W != 32) && (DATA_W != 64)) begin : g_chk_data_w
    $error("elb_ecc_cor: DATA_W must be 32 or 64, got %0d", DATA_W);
  end

  logic [DATA_W-1:0] data_hit;
  logic [ CHK_W-1:0] check_hit;

  // Compare the syndrome with every data column and every check-bit unit vector.
  always_comb begin
    for (int unsigned j = 0; j < DATA_W; j++) begin
      data_hit[j] = (syndrome_i == COLS[j]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < CHK_W; i++) begin
      check_hit[i] = (syndrome_i == ({{(CHK_W - 1) {1'b0}}, 1'b1} << i));
    end
  end

  assign data_o = data_i ^ data_hit;
  assign ce_o   = (|data_hit) || (|check_hit);
  assign ue_o   = (|syndrome_i) && !ce_o;

endmodule : elb_ecc_cor
