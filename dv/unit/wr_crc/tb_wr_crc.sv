// tb_wr_crc: unit testbench of the DDR4 write CRC of the DFI write path (elb_dfi_wr) in both
// shipped configurations at once: vision_main (DFI 1:4, nine x8 device lanes) and dashcam_lite
// (DFI 1:2, two x16 devices' byte lanes and the check lane), each in its own instance of
// tb_wr_crc_run with its own clock. Waits for both, prints "wr_crc: <n> passed, <m> failed" and
// ends with a non-zero exit code when a check failed or a run did not finish.
module tb_wr_crc;
  int unsigned vm_pass;
  int unsigned vm_fail;
  bit vm_done;
  int unsigned dl_pass;
  int unsigned dl_fail;
  bit dl_done;

  tb_wr_crc_run #(
      .CFG_NAME("vision_main")
  ) u_vision_main (
      .n_pass(vm_pass),
      .n_fail(vm_fail),
      .done  (vm_done)
  );

  tb_wr_crc_run #(
      .CFG_NAME("dashcam_lite")
  ) u_dashcam_lite (
      .n_pass(dl_pass),
      .n_fail(dl_fail),
      .done  (dl_done)
  );

  // Time limit: both runs end far earlier (a few thousand core cycles each).
  localparam time LIMIT = 20ms;

  initial begin
    int unsigned np;
    int unsigned nf;
    fork
      wait (vm_done && dl_done);
      #(LIMIT);
    join_any
    np = vm_pass + dl_pass;
    nf = vm_fail + dl_fail;
    if (!vm_done || !dl_done) begin
      $display("wr_crc FAIL: time limit: vision_main %0s, dashcam_lite %0s",
               vm_done ? "done" : "not done", dl_done ? "done" : "not done");
      nf++;
    end
    $display("wr_crc: vision_main %0d passed, %0d failed; dashcam_lite %0d passed, %0d failed",
             vm_pass, vm_fail, dl_pass, dl_fail);
    $display("wr_crc: %0d passed, %0d failed", np, nf);
    if (nf != 0 || np == 0) $fatal(1, "wr_crc: %0d checks failed", nf);
    $finish;
  end
endmodule : tb_wr_crc
