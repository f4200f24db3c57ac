// tb_init_train: unit test of the init unit's training sequencer (doc/units/init.rst, "Training
// interface" and "Training sequencer") in both shipped configurations at once, against the
// behavioural PHY lane model of tb_init_train_phy. Reads +SEED=<n>; a time limit stops a hang;
// ends with one PASS or FAIL line and $fatal on any failure.
module tb_init_train;
  logic        done_a;
  logic        done_b;
  int unsigned chk_a;
  int unsigned chk_b;
  int unsigned fail_a;
  int unsigned fail_b;

  tb_init_train_env #(
      .CFG        (elb_pkg::ELB_CFG_VISION_MAIN),
      .NAME       ("vision_main"),
      .HALF_PERIOD(1250)
  ) u_vm (
      .done_o   (done_a),
      .n_check_o(chk_a),
      .n_fail_o (fail_a)
  );

  tb_init_train_env #(
      .CFG        (elb_pkg::ELB_CFG_DASHCAM_LITE),
      .NAME       ("dashcam_lite"),
      .HALF_PERIOD(1250)
  ) u_dl (
      .done_o   (done_b),
      .n_check_o(chk_b),
      .n_fail_o (fail_b)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("init_train: seed %0d", seed);
  end

  initial begin
    #10;
    wait (done_a === 1'b1 && done_b === 1'b1);
    if ((fail_a + fail_b) != 0 || chk_a == 0 || chk_b == 0) begin
      $display("init_train: FAIL %0d failures, %0d checks", fail_a + fail_b, chk_a + chk_b);
      $fatal(1, "init_train: FAILED");
    end
    $display("init_train: PASS %0d checks", chk_a + chk_b);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("init_train: FAIL time limit");
    $fatal(1, "init_train: time limit reached");
  end
endmodule : tb_init_train
