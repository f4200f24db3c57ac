// tb_rhm: unit test of the activation-counting unit elb_rhm (doc/units/rhm.rst) against the
// independent reference model tb_rhm_pkg (Misra-Gries tables, pipeline, queues, sequencers,
// windows, counters). Runs both shipped configurations side by side (one environment each, own
// clock); reads +SEED=<n>. A global time limit stops a hang. Ends with one line
// "rhm: <n> passed, <m> failed"; m > 0, a configuration without a passed check, or the time limit
// ends in $fatal, so the simulation exits non-zero.
module tb_rhm;
  logic done_vm;
  logic done_dl;
  int unsigned pass_vm;
  int unsigned fail_vm;
  int unsigned pass_dl;
  int unsigned fail_dl;

  tb_rhm_env #(
      .CFG        (elb_pkg::ELB_CFG_VISION_MAIN),
      .NAME       ("vision_main"),
      .HALF_PERIOD(1250)
  ) u_vm (
      .done_o  (done_vm),
      .n_pass_o(pass_vm),
      .n_fail_o(fail_vm)
  );

  tb_rhm_env #(
      .CFG        (elb_pkg::ELB_CFG_DASHCAM_LITE),
      .NAME       ("dashcam_lite"),
      .HALF_PERIOD(1250)
  ) u_dl (
      .done_o  (done_dl),
      .n_pass_o(pass_dl),
      .n_fail_o(fail_dl)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("rhm: seed %0d", seed);
  end

  initial begin
    #10;
    wait (done_vm === 1'b1 && done_dl === 1'b1);
    $display("rhm: %0d passed, %0d failed", pass_vm + pass_dl, fail_vm + fail_dl);
    if ((fail_vm + fail_dl) != 0 || pass_vm == 0 || pass_dl == 0) $fatal(1, "rhm: failed");
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $display("rhm: %0d passed, %0d failed (time limit)", pass_vm + pass_dl, fail_vm + fail_dl + 1);
    $fatal(1, "rhm: time limit reached");
  end
endmodule : tb_rhm
