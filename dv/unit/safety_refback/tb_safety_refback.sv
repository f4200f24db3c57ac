// tb_safety_refback: unit test of the REF hand-back elb_safety_refback (doc/units/safety.rst,
// "Refresh hand-back"), written from that specification. Two ranks; per round a random alert
// sequence: REFs recorded per rank at random (some of them closer than W + 2 cycles to the one
// before, some at a planned distance from the alert around the window's end), the qualified alert
// for 1 to 6 cycles, a CA parity classification at its end or none (write CRC), the capture 1 to 6
// cycles later or the release without a capture (uncorrectable path), REFs during the sequence,
// restarts (an alert after the capture, some of them rising in the capture cycle itself), the
// release at the resume, and at random a rank in self-refresh over the alert. The model, per rank:
// a REF recorded in cycle t is done when the alert is not high from t to t + W + 2, else kept (also
// the REF before it when it comes while that one is within its window, and a REF recorded while the
// alert is high); a capture hands the REFs kept before its cycle back when a CA parity pulse came
// since the last capture, else drops them; a release drops them; a rank in self-refresh keeps
// nothing. Checks, every cycle: no hand-back pulse beyond the REFs handed back by the captures
// before the cycle (none in the capture cycle itself); at the end of every round, as many pulses
// per rank as REFs handed back. Runs two windows (W from 0 to 6, then from 7 to 20) with a reset
// between. Reads +SEED=<n>; ends with one PASS or FAIL line. Cases the stimulus avoids as the
// specification leaves them open: a parity pulse in a capture cycle, a parity pulse of an
// uncorrectable sequence followed by a write-CRC-only sequence, REFs still in their window at a
// release followed by an alert, self-refresh during the sequence after the hold.
module tb_safety_refback;
  localparam int unsigned NR = 2;
  localparam int unsigned ROUNDS = 300;
  localparam int unsigned SPAN = 400;  // longest round, in cycles
  localparam int unsigned MAX_CYCLES = 400000;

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
  // Model
  // ----------------------------------------------------------------------------------------
  int unsigned cyc = 0;
  int unsigned n_check = 0;
  int unsigned n_fail = 0;
  int unsigned w_cur;  // W of the run
  int pend[NR][$];  // record cycles of the REFs still in their window
  int unsigned kept[NR];
  // Kept by the next REF recorded in the last cycle of the window (t + W + 2): the specification
  // says "within its W + 2 cycles", which leaves that cycle open; such a REF may be handed back.
  int unsigned kept_amb[NR];
  int unsigned exp_back[NR];  // REFs handed back so far
  int unsigned exp_amb[NR];  // of which may not be
  int unsigned got_back[NR];  // hand-back pulses seen so far
  bit par_seen;  // a CA parity pulse since the last capture
  // What the runs covered.
  int unsigned n_push;
  int unsigned n_done;
  int unsigned n_kept_alert;  // kept by the alert within the window
  int unsigned n_kept_edge;  // of those, by an alert first high at t + W + 2
  int unsigned n_done_edge;  // done with the alert first high at t + W + 3
  int unsigned n_kept_pair;  // kept by the next REF within the window
  int unsigned n_pair_edge;  // the next REF in the window's last cycle
  int unsigned n_edge_both;  // the next REF and the alert in the window's last cycle
  int unsigned n_kept_during;  // recorded while the alert is high
  int unsigned n_handed;
  int unsigned n_drop_crc;  // dropped at a capture without a parity pulse
  int unsigned n_drop_clear;
  int unsigned n_drop_sr;
  int unsigned n_late;  // kept in a capture cycle, left to the next capture
  int unsigned n_cap;
  bit alert_q;  // the alert in the cycle before
  int unsigned trace_to;  // +TRACE_TO=<cycle>: a line per cycle up to it
  initial if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 0;

  task automatic check(input bit ok, input string what);
    n_check++;
    if (!ok) begin
      n_fail++;
      if (n_fail <= 40) $display("safety_refback: ERROR cycle %0d: %s", cyc, what);
    end
  endtask

  function automatic void model_reset();
    for (int r = 0; r < NR; r++) begin
      pend[r].delete();
      kept[r] = 0;
      kept_amb[r] = 0;
      exp_back[r] = 0;
      exp_amb[r] = 0;
      got_back[r] = 0;
    end
    par_seen = 1'b0;
    alert_q  = 1'b0;
  endfunction

  // One cycle: the outputs of the cycle against the captures before it, then the inputs of the
  // cycle (capture with the REFs kept before it, release, parity, self-refresh, the window of
  // every recorded REF, the records of the cycle).
  task automatic model_cycle();
    for (int r = 0; r < NR; r++) begin
      if (back[r] === 1'b1) got_back[r]++;
      check(back[r] !== 1'bx && back[r] !== 1'bz, $sformatf("back_o[%0d] unknown", r));
      check(got_back[r] <= exp_back[r], $sformatf(
            "rank %0d: hand-back pulse %0d, only %0d REFs handed back by the captures before",
            r,
            got_back[r],
            exp_back[r]
            ));
    end
    if (capture) begin
      n_cap++;
      for (int r = 0; r < NR; r++) begin
        if (par_seen) begin
          exp_back[r] += kept[r] + kept_amb[r];
          exp_amb[r] += kept_amb[r];
          n_handed += kept[r];
        end else begin
          n_drop_crc += kept[r];
        end
        kept[r] = 0;
        kept_amb[r] = 0;
      end
      par_seen = 1'b0;
    end
    if (clear) begin
      for (int r = 0; r < NR; r++) begin
        n_drop_clear += kept[r];
        kept[r] = 0;
        kept_amb[r] = 0;
      end
    end
    if (par) par_seen = 1'b1;
    for (int r = 0; r < NR; r++) begin
      int keep_now;
      keep_now = 0;
      if (sr[r]) begin
        n_drop_sr += kept[r] + pend[r].size();
        kept[r] = 0;
        kept_amb[r] = 0;
        pend[r].delete();
        check(!push[r], "bench: REF recorded to a rank in self-refresh");
        continue;
      end
      for (int i = pend[r].size() - 1; i >= 0; i--) begin
        if (cyc > pend[r][i] + w_cur + 2) begin
          n_done++;
          if (alert && !alert_q && cyc == pend[r][i] + w_cur + 3) n_done_edge++;
          pend[r].delete(i);
        end else if (alert) begin
          n_kept_alert++;
          if (!alert_q && cyc == pend[r][i] + w_cur + 2) n_kept_edge++;
          if (cyc == pend[r][i] + w_cur + 2 && push[r]) n_edge_both++;
          keep_now++;
          pend[r].delete(i);
        end
      end
      if (push[r]) begin
        n_push++;
        // A REF within its window when the next one comes is kept.
        foreach (pend[r][i]) begin
          if (cyc == pend[r][i] + w_cur + 2) begin
            n_pair_edge++;
            kept_amb[r]++;
          end else begin
            n_kept_pair++;
            keep_now++;
          end
        end
        pend[r].delete();
        if (alert) begin
          n_kept_during++;
          keep_now++;
        end else begin
          pend[r].push_back(cyc);
        end
      end
      kept[r] += keep_now;
      if (capture && keep_now != 0) n_late += keep_now;
    end
    alert_q = alert;
    if (cyc <= trace_to)
      $display(
          "safety_refback: trace %0d: push %b alert %0b par %0b cap %0b clr %0b sr %b back %b; \
kept %0d %0d, in window %0d %0d, handed back %0d %0d, pulses %0d %0d",
          cyc,
          push,
          alert,
          par,
          capture,
          clear,
          sr,
          back,
          kept[0],
          kept[1],
          pend[0].size(),
          pend[1].size(),
          exp_back[0],
          exp_back[1],
          got_back[0],
          got_back[1]
      );
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;
      model_cycle();
      if (cyc > MAX_CYCLES) begin
        $display("safety_refback: FAIL cycle limit (%0d cycles)", MAX_CYCLES);
        $fatal(1, "safety_refback: cycle limit");
      end
    end
  end

  // ----------------------------------------------------------------------------------------
  // Stimulus: one round planned offset by offset, driven at the falling edge
  // ----------------------------------------------------------------------------------------
  bit p_push[SPAN][NR];
  bit p_alert[SPAN];
  bit p_par[SPAN];
  bit p_cap[SPAN];
  bit p_clear[SPAN];
  bit p_sr[SPAN][NR];
  bit force_par;  // the last round left a parity pulse without a capture

  function automatic int unsigned urange(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // An alert of 1 to 6 cycles from a, its classification at the end; returns the cycle after
  // the parity pulse slot.
  function automatic int unsigned plan_alert(input int unsigned a, input bit is_par);
    int unsigned l;
    l = urange(1, 6);
    for (int unsigned i = 0; i < l; i++) p_alert[a+i] = 1'b1;
    p_par[a+l] = is_par;
    return a + l + 1;
  endfunction

  // Plans one round into p_*; returns its length.
  function automatic int unsigned plan_round();
    int unsigned a;
    int unsigned c;
    int unsigned e;
    int unsigned n;
    int unsigned nrst;
    bit is_par;
    bit ue;
    int srr;
    for (int unsigned i = 0; i < SPAN; i++) begin
      p_alert[i] = 1'b0;
      p_par[i]   = 1'b0;
      p_cap[i]   = 1'b0;
      p_clear[i] = 1'b0;
      for (int r = 0; r < NR; r++) begin
        p_push[i][r] = 1'b0;
        p_sr[i][r]   = 1'b0;
      end
    end
    // Idle time, then the first alert of the sequence.
    a = urange(w_cur + 6, w_cur + 60);
    is_par = force_par || (urange(0, 9) < 8);
    c = plan_alert(a, is_par);
    c = c + urange(0, 5);  // the capture (or the release), at least one cycle after the parity
    ue = (urange(0, 9) < 2);
    // A rank in self-refresh over the alert, from at least W + 3 cycles before its end to the
    // cycle before the capture.
    srr = -1;
    if (urange(0, 3) == 0 && a >= w_cur + 3) begin
      int unsigned s0;
      srr = int'(urange(0, NR - 1));
      s0  = urange(0, a - w_cur - 3);
      for (int unsigned i = s0; i < c; i++) p_sr[i][srr] = 1'b1;
    end
    force_par = 1'b0;
    if (ue) begin
      p_clear[c] = 1'b1;
      force_par = is_par;
      e = c;
    end else begin
      p_cap[c] = 1'b1;
      // Restarts: up to two more alerts, the first possibly rising in the capture cycle.
      nrst = urange(0, 2);
      e = c;
      for (int unsigned k = 0; k < nrst && !ue; k++) begin
        a = (k == 0 && urange(0, 3) == 0) ? c : c + urange(1, 30);
        is_par = (urange(0, 9) < 7);
        c = plan_alert(a, is_par) + urange(0, 5);
        ue = (urange(0, 9) < 2);
        if (ue) begin
          p_clear[c] = 1'b1;
          force_par  = is_par;
        end else begin
          p_cap[c] = 1'b1;
        end
        e = c;
      end
      // The resume's release, some cycles after the last capture.
      if (!ue) begin
        e = c + urange(8, 40);
        p_clear[e] = 1'b1;
      end
    end
    // REFs: at random over the round, per rank about one per W + 8 cycles, one in ten closer
    // than the window to the one before; and with an even chance one at a planned distance
    // before the first alert, around the end of its window.
    for (int r = 0; r < NR; r++) begin
      int last;
      last = -1000;
      for (int unsigned i = 0; i < e; i++) begin
        bit close_ok;
        close_ok = (last >= 0) && (int'(i) - last <= int'(w_cur) + 2) &&
            (urange(0, 4 * w_cur + 11) == 0);
        if ((urange(0, w_cur + 7) == 0 && int'(i) - last > int'(w_cur) + 2) || close_ok) begin
          p_push[i][r] = 1'b1;
          last = int'(i);
        end
      end
    end
    begin
      int unsigned a0;
      for (a0 = 0; a0 < SPAN && !p_alert[a0]; a0++);
      for (int r = 0; r < NR; r++) begin
        if (urange(0, 1) == 0) begin
          int unsigned d;
          d = urange(w_cur, w_cur + 5);
          if (a0 >= d) p_push[a0-d][r] = 1'b1;
        end else if (urange(0, 1) == 0) begin
          // A REF whose window ends in the alert's first cycle, and the next REF in that cycle.
          for (int unsigned i = a0 - w_cur - 4; i <= a0; i++) p_push[i][r] = 1'b0;
          p_push[a0-w_cur-2][r] = 1'b1;
          p_push[a0][r] = 1'b1;
        end
      end
    end
    // Nothing to a rank in self-refresh.
    for (int unsigned i = 0; i < SPAN; i++)
    for (int r = 0; r < NR; r++) if (p_sr[i][r]) p_push[i][r] = 1'b0;
    // The tail: no alert for the window of the last REFs.
    n = e + w_cur + 8;
    return n;
  endfunction

  // The unit's inputs between rounds and before the first: no REF, alert, parity, capture,
  // release or self-refresh.
  function automatic void idle_inputs();
    alert   = 1'b0;
    par     = 1'b0;
    capture = 1'b0;
    clear   = 1'b0;
    push    = '0;
    sr      = '0;
  endfunction

  task automatic drive_round(input int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      @(negedge clk);
      alert   = p_alert[i];
      par     = p_par[i];
      capture = p_cap[i];
      clear   = p_clear[i];
      for (int r = 0; r < NR; r++) begin
        sr[r]   = p_sr[i][r];
        // The 3-bit counts of the unit: at most three REFs of a rank kept or in their window.
        push[r] = p_push[i][r] && (kept[r] + pend[r].size() < 3);
      end
    end
    @(negedge clk);
    idle_inputs();
    // Every REF handed back so far has been pulsed, no more.
    repeat (10) @(negedge clk);
    for (int r = 0; r < NR; r++) begin
      check(got_back[r] <= exp_back[r] && got_back[r] + exp_amb[r] >= exp_back[r], $sformatf(
            "rank %0d: %0d hand-back pulses, %0d REFs handed back (%0d of them open)",
            r,
            got_back[r],
            exp_back[r],
            exp_amb[r]
            ));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("safety_refback: seed %0d", seed);
    {n_push, n_done, n_kept_alert, n_kept_edge, n_done_edge, n_kept_pair, n_kept_during} = '0;
    n_pair_edge = 0;
    n_edge_both = 0;
    {n_handed, n_drop_crc, n_drop_clear, n_drop_sr, n_late, n_cap} = '0;
    idle_inputs();
    for (int unsigned run = 0; run < 2; run++) begin
      w_cur = (run == 0) ? urange(0, 6) : urange(7, 20);
      win = 8'(w_cur);
      force_par = 1'b0;
      rst_n = 1'b0;
      model_reset();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned k = 0; k < ROUNDS; k++) drive_round(plan_round());
      $display("safety_refback: W %0d: %0d REFs, %0d done, kept %0d by the alert (%0d at the \
window's last cycle, %0d of them with the next REF there), %0d by the next REF (%0d more in \
the window's last cycle, open), %0d recorded during the alert; %0d done with the \
alert one cycle past the window; %0d captures, %0d handed back, dropped %0d without parity, %0d \
at a release, %0d in self-refresh; %0d kept in a capture cycle",
               w_cur, n_push, n_done, n_kept_alert, n_kept_edge, n_edge_both, n_kept_pair,
               n_pair_edge, n_kept_during, n_done_edge, n_cap, n_handed, n_drop_crc, n_drop_clear,
               n_drop_sr, n_late);
    end
    begin
      bit seen_keep;
      bit seen_drop;
      seen_keep = n_kept_edge > 0 && n_edge_both > 0 && n_pair_edge > 0 && n_kept_pair > 0 &&
          n_kept_during > 0 && n_late > 0;
      seen_drop = n_done_edge > 0 && n_drop_crc > 0 && n_drop_clear > 0 && n_drop_sr > 0;
      check(n_handed > 50 && seen_keep && seen_drop, "a case of the model never came up");
    end
    if (n_fail != 0 || n_check == 0) begin
      $display("safety_refback: FAIL %0d failures, %0d checks", n_fail, n_check);
      $fatal(1, "safety_refback: FAILED");
    end
    $display("safety_refback: PASS %0d checks", n_check);
    $finish;
  end
endmodule : tb_safety_refback
