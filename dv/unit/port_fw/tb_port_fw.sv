// tb_port_fw: unit test of the address firewall's compare lane (elb_port_fw, doc/units/port.rst,
// "Firewall") in both shipped configurations, every port and both directions, against the
// testbench's own decision function (tb_port_fw_env). Reads +SEED=<n>; a time limit stops a
// hang; ends with one PASS or FAIL line and $fatal on any failure.
module tb_port_fw;
  logic        done_a;
  logic        done_b;
  int unsigned chk_a;
  int unsigned chk_b;
  int unsigned fail_a;
  int unsigned fail_b;

  tb_port_fw_env #(
      .CFG        (elb_pkg::ELB_CFG_VISION_MAIN),
      .NAME       ("vision_main"),
      .HALF_PERIOD(1250)
  ) u_vision (
      .done_o   (done_a),
      .n_check_o(chk_a),
      .n_fail_o (fail_a)
  );

  tb_port_fw_env #(
      .CFG        (elb_pkg::ELB_CFG_DASHCAM_LITE),
      .NAME       ("dashcam_lite"),
      .HALF_PERIOD(1000)
  ) u_dashcam (
      .done_o   (done_b),
      .n_check_o(chk_b),
      .n_fail_o (fail_b)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("port_fw: seed %0d", seed);
  end

  initial begin
    #10;
    wait (done_a === 1'b1 && done_b === 1'b1);
    if ((fail_a + fail_b) != 0 || chk_a == 0 || chk_b == 0) begin
      $display("port_fw: FAIL %0d failures, %0d checks", fail_a + fail_b, chk_a + chk_b);
      $fatal(1, "port_fw: FAILED");
    end
    $display("port_fw: PASS %0d checks", chk_a + chk_b);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("port_fw: FAIL time limit");
    $fatal(1, "port_fw: time limit reached");
  end
endmodule : tb_port_fw
