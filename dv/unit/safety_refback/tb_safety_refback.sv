// tb_safety_refback: unit test of the REF hand-back elb_safety_refback (two ranks), written from
// doc/units/safety.rst, "Refresh hand-back". A model keeps every REF recorded, per rank, with its
// issue cycle t: done when the qualified alert is not high from t to t + W + 2, kept when it is
// (or when a second REF of the rank comes while it is still within that span); at a capture the
// REFs kept before it are handed back if a CA parity pulse came since the last capture, else
// dropped; a release drops them; a rank in self-refresh keeps nothing. Random W (0 to 20),
// random REF spacing (some below W + 2), random alert pulses with and without a parity mark,
// captures, releases and self-refresh spans (some of them within a sequence). Checks, every cycle: back_o[r] high exactly while
// the model has a pulse of rank r pending (one pulse per handed-back REF, from the cycle after
// the capture); at the end the hand-backs of each rank equal the model's and are above 0.
// Reads +SEED=<n>; ends with one PASS or FAIL line.
module tb_safety_refback;
  localparam int unsigned NR = 2;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] win;
  logic [NR-1:0] push;
  logic alert;
  logic par;
  logic capture;
  logic clear;
  logic [NR-1:0] sr;
  logic [NR-1:0] back;

  always #1250 clk = !clk;

  elb_safety_refback #(
      .NR(NR)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .win_i    (win),
      .push_i   (push),
      .alert_i  (alert),
      .par_i    (par),
      .capture_i(capture),
      .clear_i  (clear),
      .sr_i     (sr),
      .back_o   (back)
  );

  // ----------------------------------------------------------------------------------------
  // Model (the specification's rules, cycle by cycle)
  // ----------------------------------------------------------------------------------------
  int unsigned cyc = 0;
  int unsigned n_check = 0;
  int unsigned n_fail = 0;
  int unsigned young_t[NR][$];  // issue cycles of the REFs not yet done nor kept
  int unsigned n_kept[NR];  // kept REFs since the last capture
  int unsigned pend[NR];  // hand-back pulses still to come
  int unsigned n_back[NR];  // pulses seen
  int unsigned n_exp[NR];  // REFs handed back by the model
  bit par_since;

  task automatic check(input bit ok, input string what);
    n_check++;
    if (!ok) begin
      n_fail++;
      if (n_fail < 20) $display("safety_refback: ERROR cycle %0d: %s", cyc, what);
    end
  endtask

  // One clock cycle of the model with the inputs of the cycle (before the edge).
  task automatic model_step();
    int unsigned add[NR];
    int unsigned handed[NR];
    for (int unsigned r = 0; r < NR; r++) begin
      add[r] = 0;
      handed[r] = 0;
      if (sr[r]) begin
        young_t[r].delete();
        n_kept[r] = 0;
        continue;
      end
      // Existing REFs: kept on an alert, done past t + W + 2 without one.
      for (int i = young_t[r].size() - 1; i >= 0; i--) begin
        if (alert) begin
          add[r]++;
          young_t[r].delete(i);
        end else if (cyc - young_t[r][i] >= win + 2) begin
          young_t[r].delete(i);
        end
      end
      if (push[r]) begin
        if (alert) begin
          add[r]++;
        end else begin
          // A second REF while one is still young keeps the first.
          add[r] += young_t[r].size();
          young_t[r].delete();
          young_t[r].push_back(cyc);
        end
      end
    end
    for (int unsigned r = 0; r < NR; r++) begin
      if (capture && (par_since || par) && !sr[r]) handed[r] = n_kept[r];
      if (sr[r] || clear) n_kept[r] = 0;
      else if (capture) n_kept[r] = add[r];
      else n_kept[r] += add[r];
      if (pend[r] != 0) pend[r]--;
      pend[r] += handed[r];
      n_exp[r] += handed[r];
    end
    if (capture || clear) par_since = 1'b0;
    else if (par) par_since = 1'b1;
  endtask

  // ----------------------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned next_ref[NR];
    int unsigned sr_left[NR];
    int unsigned alert_left;
    int unsigned seq_left;  // cycles from the pulse's end to the capture (0: none due)
    int unsigned drive_left;  // cycles of the replay to the release (0: none running)
    bit seq_par;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("safety_refback: seed %0d", seed);
    win = 8'($urandom_range(0, 20));
    push = '0;
    alert = 1'b0;
    par = 1'b0;
    capture = 1'b0;
    clear = 1'b0;
    sr = '0;
    par_since = 1'b0;
    alert_left = 0;
    seq_left = 0;
    drive_left = 0;
    seq_par = 1'b0;
    for (int unsigned r = 0; r < NR; r++) begin
      next_ref[r] = $urandom_range(5, 60);
      sr_left[r] = 0;
      n_kept[r] = 0;
      pend[r] = 0;
      n_back[r] = 0;
      n_exp[r] = 0;
    end
    $display("safety_refback: W %0d", win);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      cyc = c;
      // Outputs of this cycle against the model (pulses pending before this cycle's edge).
      for (int unsigned r = 0; r < NR; r++) begin
        check(back[r] == (pend[r] != 0), $sformatf(
              "rank %0d: back_o %0b, %0d pulses pending in the model", r, back[r], pend[r]));
        n_back[r] += back[r];
      end
      // Inputs of this cycle.
      push = '0;
      par = 1'b0;
      capture = 1'b0;
      clear = 1'b0;
      for (int unsigned r = 0; r < NR; r++) begin
        if (sr_left[r] != 0) sr_left[r]--;
        else if ($urandom_range(3000) == 0) sr_left[r] = $urandom_range(20, 200);
        // Also within sequences, where REFs are kept (a rank entering self-refresh then).
        else if (alert_left != 0 && $urandom_range(80) == 0) sr_left[r] = $urandom_range(2, 30);
        sr[r] = (sr_left[r] != 0);
        if (next_ref[r] != 0) begin
          next_ref[r]--;
        end else begin
          push[r] = 1'b1;
          // Mostly tRFC-like spacing, sometimes within the window.
          next_ref[r] = ($urandom_range(4) == 0) ? $urandom_range(1, 24) : $urandom_range(40, 160);
        end
      end
      // Sequences: an alert pulse (parity-marked or not), the capture some cycles after it
      // (or the uncorrectable release instead), then the replay, in which another pulse may
      // restart it (its own capture follows), and the release at the resume.
      alert = 1'b0;
      if (alert_left != 0) begin
        alert_left--;
        alert = 1'b1;
        if (alert_left == 3 && seq_par) par = 1'b1;
      end else if (seq_left > 1) begin
        seq_left--;
      end else if (seq_left == 1) begin
        seq_left = 0;
        if ($urandom_range(5) == 0) begin
          clear = 1'b1;
        end else begin
          capture = 1'b1;
          drive_left = $urandom_range(20, 300);
        end
      end else if (drive_left > 1) begin
        drive_left--;
        if ($urandom_range(150) == 0) begin
          drive_left = 0;
          alert_left = $urandom_range(6, 40);
          seq_par = ($urandom_range(3) != 0);
          seq_left = $urandom_range(2, 40);
        end
      end else if (drive_left == 1) begin
        drive_left = 0;
        clear = 1'b1;
      end else if ($urandom_range(250) == 0) begin
        alert_left = $urandom_range(6, 40);
        seq_par = ($urandom_range(3) != 0);
        seq_left = $urandom_range(2, 60);
      end
      @(posedge clk);
      model_step();
    end
    for (int unsigned r = 0; r < NR; r++) begin
      check(n_back[r] == n_exp[r], $sformatf(
            "rank %0d: %0d REFs handed back, the model %0d", r, n_back[r], n_exp[r]));
      check(n_exp[r] != 0, $sformatf("rank %0d: no REF handed back in the run", r));
      $display("safety_refback: rank %0d: %0d REFs handed back", r, n_back[r]);
    end
    if (n_fail != 0 || n_check == 0) begin
      $display("safety_refback: FAIL %0d failures, %0d checks", n_fail, n_check);
      $fatal(1, "safety_refback: FAILED");
    end
    $display("safety_refback: PASS %0d checks", n_check);
    $finish;
  end
endmodule : tb_safety_refback
