// elb_refresh_rank: refresh bookkeeping of one rank: tREFI interval timer, owed count, ZQCS
//   timer, urgency, pull-in and deadline flags, the REF window limit and the three counters.
// Function: while run_i and not sr_i the interval counter expires every refi_i cycles (the first
//   interval is refi_i + first_extra_i: the stagger between ranks); an expiry adds 1 to the owed
//   count, a granted REF subtracts 1, a REF handed back (ref_back_i: its device may have ignored
//   it) adds 1, counts as uncertain and leaves the REF window count and the issued counter. The
//   device's count d is owed + 1 from the device's expiry (first_extra_i cycles before the
//   rank's) to the rank's. normal_o: owed >= 1; urgent_o: d >= max(1, postpone_i), or the first
//   refresh after self-refresh exit; pullin_o: owed <= 0 and the rank idle with empty pools for
//   pullin_idle_i cycles (nonzero); normal and pull-in only while owed - uncertain > -pullin_i.
//   A device expiry at the limit pulses flt_deadline_o. While sr_i (or !run_i) both timers
//   restart and the counts are 0; the fall of sr_i (with run_i) makes the next refresh urgent.
//   The ZQCS counter (zqcs_interval_i, 0 = off) sets zq_owed_o at expiry; a granted ZQCS clears
//   it.
// REF window: the REFs of every kind (ref_gnt_i, xref_gnt_i) granted in the current and the two
//   previous intervals; ref_ok_o: fewer than 16; opt_ok_o (pull-in, extra REF): that count plus
//   the refreshes still to be issued (the device's count, the one after self-refresh exit) at
//   most 11. refi_i = 0 stops both timers; a device expiry not yet followed by the rank's is
//   then counted in the owed count.
// Latency: every output is a register or a compare of registers; a grant counts in its cycle and
//   shows the cycle after.
// Counters: issued (less handed back), postponed (device expiry while d >= 1), pulled in (REF
//   granted with d <= 0, not the one after self-refresh exit); 32 bits, saturating, cleared by
//   cnt_clr_i.
module elb_refresh_rank
  import elb_pkg::*;
#(
    localparam int unsigned OW = ELB_REF_OWED_W
) (
    // Clock and reset
    input  logic          clk,
    input  logic          rst_n,
    // Control and programmed values
    input  logic          run_i,            // init done, refresh enabled, rank populated
    input  logic          sr_i,             // rank in self-refresh
    input  logic          cnt_clr_i,
    input  logic [  15:0] refi_i,
    input  logic [  15:0] first_extra_i,
    input  logic [   3:0] postpone_i,
    input  logic [   3:0] pullin_i,
    input  logic [  15:0] pullin_idle_i,
    input  logic [  23:0] zqcs_interval_i,
    // Rank state
    input  logic          rank_idle_i,
    input  logic          txn_empty_i,
    // Grants of this unit's commands to the rank
    input  logic          ref_gnt_i,        // periodic REF (normal, urgent, pulled in)
    input  logic          ref_back_i,       // a REF granted before was not done (safety monitor)
    input  logic          xref_gnt_i,       // extra REF (activation counting)
    input  logic          zq_gnt_i,
    // Flags
    output logic [OW-1:0] owed_o,
    output logic          normal_o,
    output logic          urgent_o,
    output logic          pullin_o,
    output logic          deadline_o,
    output logic          zq_owed_o,
    output logic          flt_deadline_o,
    output logic          expire_o,         // interval expiry (one cycle)
    output logic          ref_ok_o,         // a REF of any kind may be chosen
    output logic          opt_ok_o,         // a pull-in or an extra REF may be chosen
    // Counters
    output logic [  31:0] ref_cnt_o,
    output logic [  31:0] postpone_cnt_o,
    output logic [  31:0] pullin_cnt_o
);

  localparam int unsigned IV_W = 17;
  localparam logic signed [OW-1:0] OWED_MAX = {1'b0, {(OW - 1) {1'b1}}};
  localparam logic signed [OW-1:0] OWED_ONE = OW'(1);
  localparam logic signed [OW-1:0] OWED_ZERO = '0;
  localparam logic signed [OW-1:0] OWED_MIN = -OW'(8);

  logic hold;
  logic refi_on;
  logic [IV_W-1:0] iv_q;
  logic iv_started_q;
  logic expire;
  logic signed [OW-1:0] owed_q;
  logic [IV_W-1:0] ext_q;
  logic dev_expire;
  logic dev_ahead_q;
  logic dev_due;
  logic [3:0] unsure_q;
  logic signed [OW-1:0] limit;
  logic floor_ok_q;
  logic post_sr_q;
  logic sr_q;
  logic at_limit_q;
  logic fold;

  assign hold = !run_i || sr_i;
  // A hand-back while the rank is held is dropped: self-refresh refreshes the device, and a new
  // initialization or refresh off starts the count anew.
  logic back;
  assign back = ref_back_i && !hold;
  assign refi_on = (refi_i != '0);
  assign expire = !hold && refi_on && iv_started_q && (iv_q == '0);
  assign expire_o = expire;
  // The device's interval ends ext_q cycles before the rank's own (at iv_q == ext_q; with no
  // stagger that is the expiry itself): the rank's first interval is longer by the stagger, so
  // from a start the device's intervals end that much earlier. ext_q is taken with each load of
  // the timer, so every interval of the rank holds exactly one device expiry, a timing apply
  // included.
  assign dev_expire = !hold && refi_on && iv_started_q && (iv_q == ext_q);
  // The device's count d = owed + ahead is at least n (without the adder: ahead is one bit).
  function automatic logic dev_at_least(logic signed [OW-1:0] owed, logic ahead,
                                        logic signed [OW-1:0] n);
    return (owed >= n) || (ahead && (owed == n - OWED_ONE));
  endfunction

  // d >= 1.
  assign dev_due = dev_at_least(owed_q, dev_ahead_q, OWED_ONE);

  // The limit of owed refreshes: a postponement of 0 acts as 1 (the refresh due now).
  assign limit = (postpone_i == '0) ? OWED_ONE : $signed({1'b0, postpone_i});
  // A timer stopped by refi_i = 0 counts the device expiry it had passed in the owed count.
  assign fold = dev_ahead_q && !refi_on;

  // ------------------------------------------------------------------------------------------
  // Interval timer: loaded at the start with the staggered first interval, reloaded at each
  // expiry with the current refi_i (a timing apply takes effect at the next interval).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iv_q <= '0;
      iv_started_q <= 1'b0;
    end else if (hold || !refi_on) begin
      iv_started_q <= 1'b0;
    end else if (!iv_started_q) begin
      iv_q <= IV_W'(refi_i) + IV_W'(first_extra_i) - 1'b1;
      iv_started_q <= 1'b1;
    end else if (expire) begin
      iv_q <= IV_W'(refi_i) - 1'b1;
    end else begin
      iv_q <= iv_q - 1'b1;
    end
  end

  // The stagger of the interval being timed (first_extra_i < refi_i: a datapath register).
  always_ff @(posedge clk) begin
    if (!iv_started_q || expire) ext_q <= IV_W'(first_extra_i);
  end

  // ------------------------------------------------------------------------------------------
  // Owed count and the refresh that follows self-refresh exit
  // ------------------------------------------------------------------------------------------
  // Expiry and hand-back add, a grant subtracts; the count saturates at OWED_MAX. The device's
  // count is owed_q + dev_ahead_q: dev_ahead_q is set at the device's expiry and cleared at the
  // rank's own, so the two never part.
  logic signed [OW+1:0] owed_sum;
  logic signed [OW-1:0] owed_d;
  logic [3:0] unsure_d;

  assign owed_sum = (OW + 2)'(owed_q) + (OW + 2)'(expire) + (OW + 2)'(fold) + (OW + 2)'(back)
                  - (OW + 2)'(ref_gnt_i);
  assign owed_d = hold ? OWED_ZERO : (owed_sum > (OW + 2)'(OWED_MAX)) ? OWED_MAX : OW'(owed_sum);

  // Uncertain hand-backs since the count started (a hold: self-refresh, refresh off or a new
  // initialization): the safety monitor cannot tell a REF its device ignored from one executed
  // before the erroneous command or by a rank that saw no error. Saturates at 15; the bounds
  // hold for up to max(1, postpone_i) + pullin_i - 1 of them.
  assign unsure_d = hold ? 4'd0 : (back && (unsure_q != '1)) ? unsure_q + 1'b1 : unsure_q;

  // The flags on the counts are registered from the next counts (a write of the limits takes
  // effect one cycle later):
  // * at limit: the device's count d = owed + dev_ahead at the postponement limit;
  // * floor: normal refreshes and pull-ins keep the device within pullin_i pulled in also where
  //   each uncertain hand-back was in fact executed (the device then one further ahead per
  //   hand-back): owed - uncertain > -pullin_i.
  logic dev_ahead_d;
  logic signed [OW:0] margin_d;

  assign dev_ahead_d = !hold && refi_on && !expire
                    && (dev_ahead_q || (dev_expire && (ext_q != '0)));
  assign margin_d = $signed({owed_d[OW-1], owed_d}) - $signed({{(OW - 3) {1'b0}}, unsure_d});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      dev_ahead_q <= 1'b0;
      unsure_q <= '0;
      at_limit_q <= 1'b0;
      floor_ok_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      dev_ahead_q <= dev_ahead_d;
      unsure_q <= unsure_d;
      at_limit_q <= dev_at_least(owed_d, dev_ahead_d, limit);
      floor_ok_q <= (margin_d > -$signed({2'b00, pullin_i}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_q <= 1'b0;
      post_sr_q <= 1'b0;
    end else begin
      sr_q <= sr_i;
      if (!run_i || sr_i || ref_gnt_i) begin
        post_sr_q <= 1'b0;
      end else if (sr_q) begin
        post_sr_q <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pull-in idle timer: rank idle and pools empty without a break
  // ------------------------------------------------------------------------------------------
  logic [15:0] idle_q;
  logic idle_long;

  assign idle_long = (pullin_idle_i != '0) && (idle_q >= pullin_idle_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (hold || !rank_idle_i || !txn_empty_i || ref_gnt_i) begin
      idle_q <= '0;
    end else if (!idle_long) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // ZQCS timer
  // ------------------------------------------------------------------------------------------
  logic [23:0] zq_q;
  logic zq_started_q;
  logic zq_owed_q;
  logic zq_on;
  logic zq_expire;

  assign zq_on = !hold && (zqcs_interval_i != '0);
  assign zq_expire = zq_on && zq_started_q && (zq_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_q <= '0;
      zq_started_q <= 1'b0;
    end else if (!zq_on) begin
      zq_started_q <= 1'b0;
    end else if (!zq_started_q || zq_expire) begin
      zq_q <= zqcs_interval_i - 1'b1;
      zq_started_q <= 1'b1;
    end else begin
      zq_q <= zq_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_owed_q <= 1'b0;
    end else if (!zq_on || zq_gnt_i) begin
      zq_owed_q <= 1'b0;
    end else if (zq_expire) begin
      zq_owed_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Flags
  // ------------------------------------------------------------------------------------------
  assign owed_o = owed_q;
  assign normal_o = !hold && (owed_q >= OWED_ONE) && floor_ok_q;
  assign urgent_o = !hold && (at_limit_q || post_sr_q);
  assign pullin_o = !hold && (owed_q <= OWED_ZERO) && floor_ok_q && idle_long;
  assign deadline_o = !hold && at_limit_q;
  assign zq_owed_o = zq_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_deadline_o <= 1'b0;
    end else begin
      flt_deadline_o <= dev_expire && at_limit_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // REF window (DDR4: at most 16 REFs within 2 x tREFI; doc/units/refresh.rst, "REF window").
  // win_q counts the REFs granted in the current interval (cnt_q[0], from its expiry cycle on)
  // and the two before (cnt_q[1], cnt_q[2]). Every interval is at least refi_i cycles long, so
  // 17 REFs less than 2 x tREFI apart would fall between an expiry and the third one after it
  // (both cycles included); the limit keeps every such span at 16:
  // * any REF is chosen only while win_q < 16: with the sequencer's one operation at a time no
  //   REF of the rank is granted between the choice and the grant, so the REFs before the grant
  //   in every span that holds it are at most the chosen win_q;
  // * a pull-in or an extra REF is chosen only while win_q + need <= 11, need = the device's
  //   count (if positive) plus the refresh after self-refresh exit: the refreshes that still must
  //   issue grow by one per device expiry (at most three in a span after the choice), so at most need
  //   + 3, plus one for a self-refresh exit, follow it in any span that holds it.
  // Owed, urgent and post-exit refreshes then never meet the first limit (with at most two
  // self-refresh exits in three intervals and no deadline fault): the periodic schedule keeps
  // its bounds. The counts are not cleared by a hold (self-refresh, refresh off, a new
  // initialization): the interval that holds it only counts longer. A REF handed back (its
  // device ignored it) leaves the count: it is taken from the youngest interval that counts
  // one, so the count falls no earlier than with the REF's own interval, and the REF issued
  // again in its place counts instead (a handed-back REF never holds an urgent one).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned WIN_MAX = 16;
  localparam int unsigned WIN_RESERVE = 4;
  localparam int unsigned OPT_MAX = WIN_MAX - 1 - WIN_RESERVE;
  localparam int unsigned WIN_W = $clog2(WIN_MAX + 1);
  localparam int unsigned NEED_W = OW + 1;

  logic ref_any;
  logic [2:0][WIN_W-1:0] cnt_q;
  logic [WIN_W-1:0] win_q;
  logic [2:0][WIN_W-1:0] cnt_d;
  logic [WIN_W-1:0] win_d;
  logic [NEED_W-1:0] need;
  logic [NEED_W:0] opt_sum;

  assign ref_any = ref_gnt_i || xref_gnt_i;

  always_comb begin
    if (expire) begin
      cnt_d[2] = cnt_q[1];
      cnt_d[1] = cnt_q[0];
      cnt_d[0] = WIN_W'(ref_any);
      win_d = win_q - cnt_q[2] + WIN_W'(ref_any);
    end else begin
      cnt_d = cnt_q;
      cnt_d[0] = cnt_q[0] + WIN_W'(ref_any);
      win_d = win_q + WIN_W'(ref_any);
    end
    if (back) begin
      if (cnt_d[0] != '0) begin
        cnt_d[0] = cnt_d[0] - 1'b1;
        win_d = win_d - 1'b1;
      end else if (cnt_d[1] != '0) begin
        cnt_d[1] = cnt_d[1] - 1'b1;
        win_d = win_d - 1'b1;
      end else if (cnt_d[2] != '0) begin
        cnt_d[2] = cnt_d[2] - 1'b1;
        win_d = win_d - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
      win_q <= '0;
    end else begin
      cnt_q <= cnt_d;
      win_q <= win_d;
    end
  end

  assign need = ((owed_q > OWED_ZERO) ? NEED_W'(owed_q) : '0)
              + NEED_W'(dev_ahead_q && (owed_q >= OWED_ZERO)) + NEED_W'(post_sr_q);
  assign opt_sum = (NEED_W + 1)'(win_q) + (NEED_W + 1)'(need);
  assign ref_ok_o = (win_q < WIN_W'(WIN_MAX));
  assign opt_ok_o = (opt_sum <= (NEED_W + 1)'(OPT_MAX));

  // ------------------------------------------------------------------------------------------
  // Event counters (saturating; the issued counter less the REFs handed back, never below 0)
  // ------------------------------------------------------------------------------------------
  logic ev_postpone;
  logic ev_pullin;

  assign ev_postpone = dev_expire && dev_due;
  assign ev_pullin   = ref_gnt_i && !dev_due && !post_sr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cnt_o <= '0;
      postpone_cnt_o <= '0;
      pullin_cnt_o <= '0;
    end else if (cnt_clr_i) begin
      ref_cnt_o <= '0;
      postpone_cnt_o <= '0;
      pullin_cnt_o <= '0;
    end else begin
      if (ref_gnt_i && !back && (ref_cnt_o != '1)) ref_cnt_o <= ref_cnt_o + 1'b1;
      if (back && !ref_gnt_i && (ref_cnt_o != '0) && (ref_cnt_o != '1)) begin
        ref_cnt_o <= ref_cnt_o - 1'b1;
      end
      if (ev_postpone && (postpone_cnt_o != '1)) postpone_cnt_o <= postpone_cnt_o + 1'b1;
      if (ev_pullin && (pullin_cnt_o != '1)) pullin_cnt_o <= pullin_cnt_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q >= OWED_MIN)
  else $error("elb_refresh_rank: more than 8 refreshes pulled in");
  a_dev_expire_once :
  assert property (@(posedge clk) disable iff (!rst_n) (expire && (ext_q != '0)) |-> dev_ahead_q)
  else $error("elb_refresh_rank: rank interval ended without its device expiry");
  a_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) (postpone_i == $past(
      postpone_i
  )) |-> (at_limit_q == dev_at_least(
      owed_q, dev_ahead_q, limit
  )))
  else $error("elb_refresh_rank: registered deadline flag differs from the counts");
  a_dev_ahead_stagger :
  assert property (@(posedge clk) disable iff (!rst_n) dev_ahead_q |-> (ext_q != '0))
  else $error("elb_refresh_rank: device ahead with no stagger");
  a_ref_only_run :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gnt_i |-> !hold)
  else $error("elb_refresh_rank: REF granted while the rank is held");
  a_flt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_deadline_o |=> !flt_deadline_o)
  else $error("elb_refresh_rank: deadline pulse longer than one cycle");
  a_grants_excl :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ref_gnt_i, xref_gnt_i, zq_gnt_i}))
  else $error("elb_refresh_rank: two grants of the rank in one cycle");
  a_win_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    (WIN_W + 2)'(win_q) == (WIN_W + 2)'(cnt_q[0]) + (WIN_W + 2)'(cnt_q[1])
      + (WIN_W + 2)'(cnt_q[2]))
  else $error("elb_refresh_rank: REF window count is not the sum of its intervals");
  a_win_max :
  assert property (@(posedge clk) disable iff (!rst_n) win_q <= WIN_W'(WIN_MAX))
  else $error("elb_refresh_rank: more than 16 REFs in three intervals");

  // The limit in time, from this unit's own view: a REF and the 16 REFs of the rank granted
  // before it (those handed back not counted) span at least 2 * refi_i + 2 cycles (so at least
  // 2 x tREFI on the pins, the REFs all on the same phase). The record restarts when refi_i
  // changes (an interval of the old value may be shorter than the new one).
  localparam int unsigned HIST_N = WIN_MAX;
  longint unsigned cyc_q;
  longint unsigned hist_q[HIST_N];
  int unsigned hist_n_q;
  logic [15:0] hist_refi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q <= '0;
      hist_n_q <= '0;
      hist_refi_q <= '0;
      for (int unsigned i = 0; i < HIST_N; i++) hist_q[i] <= '0;
    end else begin
      cyc_q <= cyc_q + 1;
      hist_refi_q <= refi_i;
      if (refi_i != hist_refi_q) begin
        hist_n_q <= '0;
      end else if (ref_any && back) begin
        hist_q[HIST_N-1] <= cyc_q;
      end else if (back) begin
        // The youngest REF counted leaves the record, like the window count.
        for (int unsigned i = HIST_N - 1; i > 0; i--) hist_q[i] <= hist_q[i-1];
        if (hist_n_q != 0) hist_n_q <= hist_n_q - 1;
      end else if (ref_any) begin
        for (int unsigned i = 0; i + 1 < HIST_N; i++) hist_q[i] <= hist_q[i+1];
        hist_q[HIST_N-1] <= cyc_q;
        if (hist_n_q < HIST_N) hist_n_q <= hist_n_q + 1;
      end
    end
  end

  a_ref_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_any && !back && (refi_i == hist_refi_q) && (hist_n_q == HIST_N))
      |-> (cyc_q - hist_q[0] >= 2 * longint'(refi_i) + 2))
  else
    $error(
        "elb_refresh_rank: 17 REFs within %0d cycles (2 x refi + 1: %0d)",
        cyc_q - hist_q[0],
        2 * refi_i + 1
    );
`endif

endmodule : elb_refresh_rank
