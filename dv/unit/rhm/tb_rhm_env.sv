// tb_rhm_env: one configuration of the activation-counting unit test (doc/units/rhm.rst).
// Instantiates elb_rhm with an ACT stream at the highest rate DDR4 timing allows (tRC per bank,
// tRRD_S / tRRD_L and tFAW per rank, from the configuration's timing set), a bank-machine model
// that answers each victim request with a victim ACT 1 to 3 cycles after it sees the request and
// a PRE with vic_done tRAS to tRAS + 4 cycles after the ACT,
// a refresh-unit model (interval expiries, extra-REF grants after random delays) and the
// reference model tb_rhm_pkg::tb_rhm_model, and runs the phases below, each from a reset:
// victim refresh with blast radius 1 and 2, extra REF, both modes switched between triggers,
// controls in traffic (EN off and on, ALARM clears, counter clears, an init start with requests
// pending), window ends every expiry, and CA parity on with replays (held heads and restarts).
// Rows come from a per-bank hot set of more than K rows (the spillover path), the array's end
// rows, and random rows. Checked every cycle against the model: the S2 trigger (trig_valid,
// trig_bank, trig_row, trig_merge), the window ends (win_end); the registers vic_req_o, vic_row_o,
// the queue count and RHM_STATUS.ALARM against the model's state at the end of the cycle before
// (sts_o.irq one cycle after ALARM); within two cycles: xref_req_o and pend_o; with CA parity on,
// the pop of a held head in the cycle after the hold; at quiet points and the end of each phase:
// every counter of sts_o, the last aggressor (RHM_LAST_BANK.RANK a rank number), and the ACT
// counts per bank.
// Inputs are driven at the falling clock edge and everything is sampled 1 ps later.
`include "elb_typedefs.svh"

module tb_rhm_env #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter string NAME = "vision_main",
    parameter int unsigned HALF_PERIOD = 1250,
    parameter int unsigned PHASE_CYCLES = 6000
) (
    output logic        done_o,
    output int unsigned n_pass_o,
    output int unsigned n_fail_o
);
  import elb_pkg::*;
  import tb_rhm_pkg::*;

  `ELB_TYPEDEFS(CFG)

  localparam int unsigned NB = elb_pkg::num_banks(CFG);
  localparam int unsigned NR = CFG.num_ranks;
  localparam int unsigned BPR = CFG.num_bg * CFG.banks_per_bg;
  localparam int unsigned BPG = CFG.banks_per_bg;
  localparam int unsigned ROW_W = CFG.row_w;
  localparam int unsigned K = CFG.rhm_k;
  localparam int unsigned NROWS = 1 << ROW_W;
  localparam int unsigned NPH = 7;

  logic clk;
  logic rst_n;
  elb_rhm_cfg_t rhm;
  elb_csr_t csr;
  logic cnt_clr;
  logic init_start;
  elb_row_issue_t row_issue;
  logic [NR-1:0] refi_tick;
  logic [NR-1:0] xref_req;
  logic [NR-1:0] xref_done;
  logic replay_active;
  logic [NB-1:0] vic_req;
  logic [NB-1:0][ROW_W-1:0] vic_row;
  logic [NB-1:0] vic_done;
  logic [NR-1:0] pend;
  elb_rhm_sts_t sts;
  logic irq;

  int unsigned n_pass;
  int unsigned n_fail;
  assign n_pass_o = n_pass;
  assign n_fail_o = n_fail;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  elb_rhm #(
      .CFG        (CFG),
      .row_issue_t(elb_row_issue_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rhm_i          (rhm),
      .csr_i          (csr),
      .cnt_clr_i      (cnt_clr),
      .init_start_i   (init_start),
      .row_issue_i    (row_issue),
      .refi_tick_i    (refi_tick),
      .xref_req_o     (xref_req),
      .xref_done_i    (xref_done),
      .replay_active_i(replay_active),
      .vic_req_o      (vic_req),
      .vic_row_o      (vic_row),
      .vic_done_i     (vic_done),
      .pend_o         (pend),
      .sts_o          (sts)
  );
  assign irq = sts.irq;

  // Queued requests per bank as the design counts them (verification signal of the spec).
  int unsigned dut_qcount[NB];
  for (genvar b = 0; b < NB; b++) begin : g_qc
    assign dut_qcount[b] = int'(u_dut.g_bank[b].u_bank.q_count);
  end

  // ------------------------------------------------------------------------------------------
  // Timing of the ACT stream (core cycles, from the configuration's DDR4 timing set)
  // ------------------------------------------------------------------------------------------
  elb_tb_timing_pkg::elb_tb_timing_t tm = elb_tb_timing_pkg::timing_by_cfg(NAME);
  function automatic int unsigned cyc(int nck);
    return 32'((nck + int'(CFG.dfi_ratio) - 1) / int'(CFG.dfi_ratio));
  endfunction
  int unsigned t_rc;
  int unsigned t_ras;
  int unsigned t_rrd_s;
  int unsigned t_rrd_l;
  int unsigned t_faw;

  // ------------------------------------------------------------------------------------------
  // Phase settings and stimulus state
  // ------------------------------------------------------------------------------------------
  tb_rhm_model m;
  string phase_name;
  longint unsigned cyc_n;  // core cycles since the phase's reset
  bit traffic_on;  // normal ACT stream running
  bit mode_switch;  // both modes switched between triggers (phase mixed)
  bit controls;  // phase controls: EN, clears, init start in traffic
  int unsigned tick_period;
  int unsigned xref_lat_max;
  int unsigned maint_act_pct;
  int unsigned hot_pct;
  int unsigned hot_rows[NB][$];
  int unsigned hot_w[NB][$];
  longint unsigned last_act_bank[NB];
  longint unsigned last_act_rank[NR];
  int unsigned last_act_bg[NR];
  longint unsigned faw_q[NR][$];
  longint unsigned next_tick[NR];
  int unsigned hold_cycles;
  // Bank-machine model of the victim refresh
  typedef enum int {
    BM_IDLE,
    BM_ACT_WAIT,
    BM_OPEN
  } bm_e;
  bm_e bm[NB];
  longint unsigned bm_at[NB];
  int unsigned bm_row[NB];
  longint unsigned bm_done_cyc[NB];
  longint unsigned bm_seen[NB];  // cycle the bank took its current victim row
  longint unsigned rp_fall_cyc;  // last cycle in which replay_active was seen falling
  // Refresh-unit model of the extra REF
  longint unsigned xr_at[NR];
  bit xr_wait[NR];
  // Replay model
  longint unsigned rp_until;
  longint unsigned rp_next;
  bit replay_prev;
  // Quiet-window requests (config changes and clears happen with no event in flight)
  int unsigned quiet;
  // Tolerance counters of the two-cycle checks
  int unsigned mis_xref[NR];
  int unsigned mis_pend[NR];
  bit alarm_d;  // RHM_STATUS.ALARM of the last cycle (model)
  bit irq_en_d;
  longint unsigned last_trig_cyc;
  longint unsigned last_aclr_cyc;
  // Held heads (CA parity): last done cycle per bank, hold checks
  longint unsigned last_done[NB];
  bit hold_chk[NB];  // the model completed a held head in the last cycle
  bit hold_watch[NB];  // a late pop is being measured
  int unsigned hold_q0[NB];
  int unsigned n_hold_ok;
  int unsigned n_restart;
  // Coverage summary
  int unsigned cov_edge_row0;
  int unsigned cov_edge_rowmax;

  function automatic void fail(string msg);
    n_fail++;
    if (n_fail <= 30) $display("tb_rhm %s [%s] FAIL cycle %0d: %s", NAME, phase_name, cyc_n, msg);
  endfunction

  function automatic void pass();
    n_pass++;
  endfunction

  function automatic int unsigned rank_of(int unsigned b);
    return b / BPR;
  endfunction

  function automatic int unsigned bg_of(int unsigned b);
    return (b % BPR) / BPG;
  endfunction

  // Row of a normal ACT of bank b: a hot row by weight, or a random row.
  function automatic int unsigned pick_row(int unsigned b);
    int unsigned tot, x;
    if ($urandom_range(99) >= hot_pct) return $urandom_range(NROWS - 1);
    tot = 0;
    foreach (hot_w[b][i]) tot += hot_w[b][i];
    x = $urandom_range(tot - 1);
    foreach (hot_w[b][i]) begin
      if (x < hot_w[b][i]) return hot_rows[b][i];
      x -= hot_w[b][i];
    end
    return hot_rows[b][0];
  endfunction

  // Hot sets: K + 1 .. K + 3 rows per bank with falling weights; some banks hold the array's
  // end rows (victims clipped at row 0 and the last row).
  function automatic void make_hot();
    foreach (hot_rows[b]) begin
      int unsigned n;
      hot_rows[b].delete();
      hot_w[b].delete();
      n = K + 1 + $urandom_range(2);
      for (int unsigned i = 0; i < n; i++) begin
        int unsigned r;
        r = $urandom_range(NROWS - 1);
        if (b % 4 == 1 && i == 0) r = 0;
        if (b % 4 == 1 && i == 1) r = 1;
        if (b % 4 == 2 && i == 0) r = NROWS - 1;
        if (b % 4 == 2 && i == 1) r = NROWS - 2;
        hot_rows[b].push_back(r);
        hot_w[b].push_back((i < 2) ? 40 : 40 / (i + 1) + 1);
      end
    end
  endfunction

  // An ACT to bank b is legal in this cycle (tRC, tRRD, tFAW).
  function automatic bit act_ok(int unsigned b);
    int unsigned r;
    r = rank_of(b);
    if (cyc_n < last_act_bank[b] + t_rc) return 0;
    if (cyc_n < last_act_rank[r] + ((bg_of(b) == last_act_bg[r]) ? t_rrd_l : t_rrd_s)) return 0;
    if (faw_q[r].size() >= 4 && cyc_n < faw_q[r][faw_q[r].size()-4] + t_faw) return 0;
    return 1;
  endfunction

  function automatic void note_act(int unsigned b);
    int unsigned r;
    r = rank_of(b);
    last_act_bank[b] = cyc_n;
    last_act_rank[r] = cyc_n;
    last_act_bg[r] = bg_of(b);
    faw_q[r].push_back(cyc_n);
    if (faw_q[r].size() > 8) void'(faw_q[r].pop_front());
  endfunction

  function automatic elb_row_issue_t mk_cmd(elb_cmd_e c, int unsigned b, int unsigned r, bit maint,
                                            bit vic);
    elb_row_issue_t x;
    x = '0;
    x.valid = 1'b1;
    x.cmd = c;
    x.maint = maint;
    x.vic = vic;
    x.cs = NR'(1) << rank_of(b);
    x.bank = ELB_BANK_W'(b);
    x.bg = ELB_BG_W'(bg_of(b));
    x.ba = ELB_BA_W'(b % BPG);
    x.a = ELB_DFI_ADDR_W'(r);
    return x;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle: drive the inputs at the falling edge, then sample and check
  // ------------------------------------------------------------------------------------------
  task automatic drive_cycle(output ev_t ev, output bit tick[], output bit vdone[],
                             output bit xdone[], output bit rp_fall, output bit aclr);
    bit slot_used;
    tick = new[NR];
    vdone = new[NB];
    xdone = new[NR];
    ev = '{0, 0, 0};
    row_issue <= '0;
    refi_tick <= '0;
    xref_done <= '0;
    vic_done <= '0;
    cnt_clr <= 1'b0;
    init_start <= 1'b0;
    rhm.alarm_clr <= 1'b0;
    aclr = 0;
    slot_used = 0;
    rp_fall = 0;
    // Replay (CA parity phase): replay_active for 20 to 100 cycles at random times.
    if (csr.dfi.parity_en) begin
      if (!replay_active && cyc_n >= rp_next && traffic_on) begin
        replay_active <= 1'b1;
        rp_until = cyc_n + 20 + $urandom_range(80);
      end else if (replay_active && cyc_n >= rp_until) begin
        replay_active <= 1'b0;
        rp_fall_cyc = cyc_n + 1;
        rp_next = cyc_n + 200 + $urandom_range(600);
      end
    end
    // Interval expiries
    for (int unsigned r = 0; r < NR; r++) begin
      if (cyc_n >= next_tick[r]) begin
        refi_tick[r] <= 1'b1;
        tick[r] = 1;
        next_tick[r] = cyc_n + tick_period - 4 + $urandom_range(8);
      end
    end
    // Extra REF grants: some cycles after xref_req_o rises, one at a time per rank.
    for (int unsigned r = 0; r < NR; r++) begin
      if (xref_req[r] && !xr_wait[r]) begin
        xr_wait[r] = 1;
        xr_at[r]   = cyc_n + 1 + $urandom_range(xref_lat_max);
      end
      if (xr_wait[r] && cyc_n >= xr_at[r] && !replay_active) begin
        xr_wait[r] = 0;
        if (xref_req[r]) begin
          xref_done[r] <= 1'b1;
          xdone[r] = 1;
        end
      end
    end
    // Bank machines: victim ACT, PRE and done. A replay closes an open victim row (PREA).
    for (int unsigned b = 0; b < NB; b++) begin
      case (bm[b])
        BM_IDLE:
        if (vic_req[b] && cyc_n > bm_done_cyc[b] + 1 && !replay_active) begin
          bm[b] = BM_ACT_WAIT;
          bm_seen[b] = cyc_n;
          bm_at[b] = cyc_n + 1 + $urandom_range(2);
          bm_row[b] = vic_row[b];
        end
        BM_ACT_WAIT:
        if (!vic_req[b]) begin
          bm[b] = BM_IDLE;
        end else if (!slot_used && cyc_n >= bm_at[b] && act_ok(b) && !replay_active) begin
          // The row changes only after a done or at the end of a replay (restart).
          if (vic_row[b] != bm_row[b]) begin
            if (rp_fall_cyc <= bm_seen[b])
              fail($sformatf("bank %0d: vic_row changed before its done", b));
            bm_row[b]  = vic_row[b];
            bm_seen[b] = cyc_n;
          end
          row_issue <= mk_cmd(ELB_CMD_ACT, b, vic_row[b], 1'b0, 1'b1);
          note_act(b);
          slot_used = 1;
          bm[b] = BM_OPEN;
          bm_at[b] = cyc_n + t_ras + $urandom_range(4);
        end
        BM_OPEN: begin
          if (!vic_req[b]) begin
            // Unit cleared by an init start: an ordinary open row, closed without done.
            bm[b] = BM_IDLE;
          end else if (replay_active) begin
            vic_done[b] <= 1'b1;
            vdone[b] = 1;
            bm[b] = BM_IDLE;
            bm_done_cyc[b] = cyc_n;
          end else if (!slot_used && cyc_n >= bm_at[b]) begin
            row_issue <= mk_cmd(ELB_CMD_PRE, b, 0, 1'b0, 1'b1);
            slot_used = 1;
            vic_done[b] <= 1'b1;
            vdone[b] = 1;
            bm[b] = BM_IDLE;
            bm_done_cyc[b] = cyc_n;
          end
        end
        default: ;
      endcase
    end
    // Controls in traffic (phases controls and mixed): no event for 4 cycles before and after
    // the change, no done in its cycle.
    if ((controls || mode_switch) && quiet == 0 && $urandom_range(999) < 4) quiet = 9;
    if (quiet > 0) begin
      bit any_done;
      any_done = 0;
      foreach (vdone[b]) any_done |= vdone[b];
      foreach (xdone[r]) any_done |= xdone[r];
      if (!(quiet == 5 && any_done)) quiet--;
      if (quiet == 4) begin
        int unsigned what;
        what = $urandom_range(9);
        if (mode_switch) begin
          rhm.mode <= ~rhm.mode;
          m.mode = ~m.mode;
        end else if (what < 3) begin
          rhm.en <= ~rhm.en;
          m.en = ~m.en;
        end else if (what < 6) begin
          rhm.alarm_clr <= 1'b1;
          aclr = 1;
        end else if (what < 8) begin
          cnt_clr <= 1'b1;
        end else begin
          init_start <= 1'b1;
        end
      end
    end
    // Alarm clears at random (a trigger in the clearing cycle wins: the model says so)
    if (!controls && $urandom_range(999) < 2) begin
      rhm.alarm_clr <= 1'b1;
      aclr = 1;
    end
    // Normal ACT stream at the highest legal rate; other row commands in the free slots. During
    // a replay only the replay's own ACTs (maintenance ACTs, counted) reach any bank, one in
    // eight cycles.
    if (!slot_used && traffic_on && quiet == 0 && (!replay_active || $urandom_range(7) == 0)) begin
      int unsigned b0;
      b0 = $urandom_range(NB - 1);
      for (int unsigned j = 0; j < NB; j++) begin
        int unsigned b;
        b = (b0 + j) % NB;
        if (!replay_active && (vic_req[b] || bm[b] != BM_IDLE)) continue;
        if (!act_ok(b)) continue;
        ev.valid = 1;
        ev.bank  = b;
        ev.row   = pick_row(b);
        row_issue <= mk_cmd(
            ELB_CMD_ACT, b, ev.row, replay_active || ($urandom_range(99) < maint_act_pct), 1'b0
        );
        note_act(b);
        slot_used = 1;
        if (ev.row == 0) cov_edge_row0++;
        if (ev.row == NROWS - 1) cov_edge_rowmax++;
        break;
      end
    end
    if (!slot_used && traffic_on && $urandom_range(9) == 0) begin
      elb_cmd_e oc[4] = '{ELB_CMD_PRE, ELB_CMD_REF, ELB_CMD_PREA, ELB_CMD_RD};
      row_issue <= mk_cmd(
          oc[$urandom_range(
              3
          )],
          $urandom_range(
              NB - 1
          ),
          $urandom_range(
              NROWS - 1
          ),
          $urandom_range(
              1
          ),
          1'b0
      );
    end
    replay_prev = replay_active;
  endtask

  // ------------------------------------------------------------------------------------------
  // Checks of one cycle against the model (after model.step and model.load)
  // ------------------------------------------------------------------------------------------
  // The push latency (doc/units/rhm.rst, "Pipeline" and "Latency": pushed at the end of S2, the
  // first victim row shown two cycles later): measured at a trigger into an empty queue; a late
  // push fails once, and the model then follows it (push_extra) so that later checks stay
  // meaningful.
  int lat_bank = -1;
  int unsigned lat_n;
  bit lat_done;
  function automatic void check_push_latency();
    if (lat_done) return;
    if (lat_bank < 0) begin
      if (m.trig_valid && !m.trig_merge && m.queue[m.trig_bank].size() == 1 &&
          dut_qcount[m.trig_bank] == 0) begin
        lat_bank = int'(m.trig_bank);
        lat_n = 0;
      end
      return;
    end
    lat_n++;
    if (dut_qcount[lat_bank] != 0 || lat_n > 4) begin
      lat_done = 1;
      if (lat_n != 1) begin
        fail($sformatf(
             "bank %0d: the trigger's push shows in q_count %0d cycles after S2, %s",
             lat_bank,
             lat_n,
             "the specification's push at the end of S2 shows after 1"
             ));
        m.push_extra = lat_n - 1;
        for (int unsigned b = 0; b < NB; b++)
        foreach (m.queue[b][i]) if (m.queue[b][i].fresh > 0) m.queue[b][i].fresh += m.push_extra;
      end else pass();
    end
  endfunction

  function automatic void check_cycle(bit strict_seq);
    check_push_latency();
    // S2 trigger
    if (u_dut.trig_valid !== m.trig_valid) begin
      fail($sformatf(
           "trig_valid %0b, model %0b (bank %0d row %0h)",
           u_dut.trig_valid,
           m.trig_valid,
           m.trig_bank,
           m.trig_row
           ));
    end else if (m.trig_valid) begin
      if (int'(u_dut.trig_bank) != int'(m.trig_bank) || int'(u_dut.trig_row) != int'(m.trig_row))
        fail($sformatf(
             "trigger bank %0d row %0h, model bank %0d row %0h",
             u_dut.trig_bank,
             u_dut.trig_row,
             m.trig_bank,
             m.trig_row
             ));
      else pass();
      if (m.trig_race) begin
        if (!u_dut.trig_merge) m.race_again();
        pass();
      end else if (u_dut.trig_merge !== m.trig_merge) begin
        fail($sformatf(
             "trig_merge %0b, model %0b (bank %0d row %0h)",
             u_dut.trig_merge,
             m.trig_merge,
             m.trig_bank,
             m.trig_row
             ));
      end
    end
    for (int unsigned r = 0; r < NR; r++) begin
      if (u_dut.win_end[r] !== m.win_end[r])
        fail($sformatf("win_end[%0d] %0b, model %0b", r, u_dut.win_end[r], m.win_end[r]));
    end
    // Victim requests and queue counts
    for (int unsigned b = 0; b < NB; b++) begin
      // Registered outputs against the model's state at the end of the last cycle (m.snap()).
      if (strict_seq) begin
        if (vic_req[b] !== m.x_vic_req[b]) begin
          fail($sformatf("bank %0d: vic_req_o %0b, model %0b", b, vic_req[b], m.x_vic_req[b]));
        end else if (vic_req[b] && int'(vic_row[b]) != int'(m.x_vic_row[b])) begin
          fail($sformatf("bank %0d: vic_row_o %0h, model %0h", b, vic_row[b], m.x_vic_row[b]));
        end else if (vic_req[b]) pass();
        if (dut_qcount[b] != m.x_qlen[b])
          fail($sformatf("bank %0d: q_count %0d, model %0d", b, dut_qcount[b], m.x_qlen[b]));
      end else if (vic_req[b] && m.x_seq[b] == SEQ_RUN) begin
        bit found;
        found = 0;
        foreach (m.x_rows[b][i]) if (int'(vic_row[b]) == int'(m.x_rows[b][i])) found = 1;
        if (!found)
          fail($sformatf("bank %0d: vic_row_o %0h is no victim of the head's row", b, vic_row[b]));
      end else if (vic_req[b] && m.x_seq[b] != SEQ_RUN && m.x_seq[b] != SEQ_HELD) begin
        fail($sformatf("bank %0d: vic_req_o with no running victim refresh in the model", b));
      end
    end
    // Two-cycle tolerance: extra-REF request, pending, alarm, interrupt
    for (int unsigned r = 0; r < NR; r++) begin
      if (xref_req[r] !== m.xref_want(r)) mis_xref[r]++;
      else mis_xref[r] = 0;
      if (mis_xref[r] > 2) begin
        fail($sformatf("xref_req_o[%0d] %0b, model %0b for 3 cycles", r, xref_req[r], m.xref_want(r)
             ));
        mis_xref[r] = 0;
      end
      if (pend[r] !== m.pend(r)) mis_pend[r]++;
      else mis_pend[r] = 0;
      if (mis_pend[r] > 2) begin
        fail($sformatf("pend_o[%0d] %0b, model %0b for 3 cycles", r, pend[r], m.pend(r)));
        mis_pend[r] = 0;
      end
    end
    if (m.trig_valid) last_trig_cyc = cyc_n;
    if (rhm.alarm_clr) last_aclr_cyc = cyc_n;
    // RHM_STATUS.ALARM is a register set at the end of S2 (a trigger in the clearing cycle
    // wins): its value is the model's at the end of the last cycle (x_alarm); sts_o.irq is
    // registered one cycle later from the alarm and IRQ_EN.
    if (sts.alarm !== m.x_alarm) begin
      fail($sformatf(
           "RHM_STATUS.ALARM %0b, model %0b (last trigger %0d, clear %0d)",
           sts.alarm,
           m.x_alarm,
           last_trig_cyc,
           last_aclr_cyc
           ));
    end else pass();
    if (irq !== (alarm_d && irq_en_d)) begin
      fail($sformatf(
           "irq %0b, model %0b (last trigger %0d, clear %0d)",
           irq,
           alarm_d && irq_en_d,
           last_trig_cyc,
           last_aclr_cyc
           ));
    end
    alarm_d  = m.x_alarm;
    irq_en_d = rhm.irq_en;
  endfunction

  // Counters, last aggressor and ACT counts against the model (at a quiet point).
  function automatic void check_counters(string where);
    int unsigned nbad;
    nbad = 0;
    if (longint'(sts.alarm_cnt) != m.alarm_cnt) nbad++;
    if (longint'(sts.merge_cnt) != m.merge_cnt) nbad++;
    if (longint'(sts.vic_cnt) != m.vic_cnt) nbad++;
    for (int unsigned r = 0; r < NR; r++) if (longint'(sts.xref_cnt[r]) != m.xref_cnt[r]) nbad++;
    if (sts.last_valid !== m.last_valid) nbad++;
    if (m.last_valid) begin
      if (int'(sts.last_row) != int'(m.last_row)) nbad++;
      if (int'(sts.last_ba) != int'(m.last_bank % BPG)) nbad++;
      if (int'(sts.last_bg) != int'(bg_of(m.last_bank))) nbad++;
      // RHM_LAST_BANK.RANK is the rank number (a binary field, doc/registers.rst)
      if (int'(sts.last_rank) != int'(rank_of(m.last_bank))) nbad++;
    end
    for (int unsigned b = 0; b < NB; b++)
    if (int'(sts.act_cnt[b]) != int'(m.act_cnt_reg[b])) nbad++;
    if (nbad != 0) begin
      fail($sformatf(
           {
             "%s: %0d counter fields differ: alarm %0d/%0d merge %0d/%0d vic %0d/%0d ",
             "last %0b %0h/%0b %0h"
           },
           where,
           nbad,
           sts.alarm_cnt,
           m.alarm_cnt,
           sts.merge_cnt,
           m.merge_cnt,
           sts.vic_cnt,
           m.vic_cnt,
           sts.last_valid,
           sts.last_row,
           m.last_valid,
           m.last_row
           ));
      for (int unsigned b = 0; b < NB; b++)
      if (int'(sts.act_cnt[b]) != int'(m.act_cnt_reg[b]))
        $display(
            "tb_rhm %s   act_cnt[%0d] %0d, model %0d", NAME, b, sts.act_cnt[b], m.act_cnt_reg[b]
        );
    end else pass();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  task automatic run_phase(string pname, bit mode, int unsigned blast, bit parity,
                           int unsigned window, int unsigned tper);
    ev_t ev;
    bit tick[], vdone[], xdone[], hdone[];
    bit rp_fall, aclr;
    int unsigned quiet_run;
    phase_name = pname;
    // Reset
    rst_n = 1'b0;
    rhm = '0;
    csr = '0;
    row_issue = '0;
    refi_tick = '0;
    xref_done = '0;
    vic_done = '0;
    cnt_clr = 1'b0;
    init_start = 1'b0;
    replay_active = 1'b0;
    replay_prev = 1'b0;
    m = new(NB, NR, K, ROW_W);
    m.en = 1;
    m.mode = mode;
    m.blast = blast;
    // Thresholds low enough for triggers within the phase: the window of 7 to 12 cycles of
    // window1 clears the tables all the time, and EN is toggled off in controls.
    if (pname == "thr1") m.thr = $urandom_range(1);
    else if (pname == "window1") m.thr = 1;
    else if (pname == "controls") m.thr = 2 + $urandom_range(4);
    else if (pname == "parity") m.thr = 4 + $urandom_range(6);
    else m.thr = 4 + $urandom_range(20);
    m.window = window;
    m.parity = parity;
    rhm.en = 1'b1;
    rhm.mode = mode;
    rhm.blast = 2'(blast);
    rhm.irq_en = 1'($urandom_range(1));
    rhm.threshold = 16'(m.thr);
    rhm.window = 16'(window);
    csr.dfi.parity_en = parity;
    csr.safety.alert_window = 8'(8 + $urandom_range(32));
    hold_cycles = parity ? int'(csr.safety.alert_window) + 4 : 0;
    m.hold = hold_cycles;
    tick_period = tper;
    xref_lat_max = 2 + $urandom_range(40);
    maint_act_pct = 5;
    hot_pct = 85;
    make_hot();
    traffic_on = 1;
    mode_switch = (pname == "mixed");
    controls = (pname == "controls");
    quiet = 0;
    for (int unsigned b = 0; b < NB; b++) begin
      last_act_bank[b] = 0;
      bm[b] = BM_IDLE;
      bm_done_cyc[b] = 0;
      last_done[b] = 0;
      hold_chk[b] = 0;
      hold_watch[b] = 0;
    end
    for (int unsigned r = 0; r < NR; r++) begin
      last_act_rank[r] = 0;
      last_act_bg[r]   = 0;
      faw_q[r].delete();
      next_tick[r] = 20 + $urandom_range(tper);
      xr_wait[r]   = 0;
      mis_xref[r]  = 0;
      mis_pend[r]  = 0;
    end
    alarm_d = 0;
    irq_en_d = 0;
    lat_bank = -1;
    lat_done = 0;
    rp_next = 300;
    rp_fall_cyc = 0;
    cyc_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cyc_n = 64;  // timing counters start satisfied
    $display("tb_rhm %s: phase %s: mode %0d, blast %0d, T %0d, window %0d expiries of %0d cycles%s",
             NAME, pname, mode, blast, m.thr, window, tper, parity ? ", CA parity on" : "");
    quiet_run = 0;
    for (int unsigned c = 0; c < PHASE_CYCLES + 3000; c++) begin
      bit strict;
      if (c == PHASE_CYCLES) traffic_on = 0;
      @(negedge clk);
      drive_cycle(ev, tick, vdone, xdone, rp_fall, aclr);
      #1ps;
      // Held heads (CA parity on): the design's queue count falls at the completion.
      hdone = new[NB];
      for (int unsigned b = 0; b < NB; b++) hdone[b] = 0;
      rp_fall = replay_prev && !replay_active;
      m.snap();
      if (init_start) begin
        m.step(ev, tick, vdone, xdone, rp_fall, aclr);
        m.load(blast);
        check_cycle(!parity);
        m.init_clear();
        for (int unsigned b = 0; b < NB; b++) bm[b] = BM_IDLE;
        pass();
      end else begin
        for (int unsigned b = 0; b < NB; b++) hdone[b] = (m.seq[b] == SEQ_HELD);
        m.step(ev, tick, vdone, xdone, rp_fall, aclr);
        for (int unsigned b = 0; b < NB; b++) hdone[b] &= (m.seq[b] != SEQ_HELD);
        if (cnt_clr) m.cnt_clear();
        m.load(blast);
        strict = !parity;
        check_cycle(strict);
      end
      if (parity) begin
        for (int unsigned b = 0; b < NB; b++) begin
          if (vdone[b]) last_done[b] = cyc_n;
          // Held heads: the model completes the hold at the end of the ALERT_WINDOW + 4-th cycle
          // after the last done; the design's registered queue count shows the pop in the next
          // cycle (a re-run keeps the count).
          if (hold_chk[b]) begin
            if (dut_qcount[b] != m.x_qlen[b]) begin
              fail($sformatf(
                   "bank %0d: q_count %0d in the cycle after the hold of %0d cycles, model %0d",
                   b,
                   dut_qcount[b],
                   hold_cycles,
                   m.x_qlen[b]
                   ));
              hold_watch[b] = 1;
              hold_q0[b] = dut_qcount[b];
            end else n_hold_ok++;
          end
          hold_chk[b] = hdone[b];
          // A hold that ended late: the design's hold, measured at its pop
          if (hold_watch[b] && dut_qcount[b] < hold_q0[b]) begin
            $display("tb_rhm %s [%s] bank %0d: the design popped %0d cycles after the last done",
                     NAME, phase_name, b, cyc_n - last_done[b]);
            hold_watch[b] = 0;
          end
          if (hold_watch[b] && cyc_n > last_done[b] + 200) hold_watch[b] = 0;
        end
      end
      cyc_n++;
      // Quiet point: no traffic, nothing queued or in flight for 8 cycles
      if (!traffic_on && !m.busy() && vic_req == '0 && xref_req == '0) quiet_run++;
      else quiet_run = 0;
      if (quiet_run == 8) begin
        check_counters("end of phase");
        break;
      end
    end
    if (quiet_run < 8) fail("requests still pending 3000 cycles after the traffic stopped");
    $display("tb_rhm %s: phase %s: %0d events, %0d triggers, %0d merged, %0d again", NAME, pname,
             m.n_ev, m.n_trig, m.n_merge, m.n_again);
    $display("tb_rhm %s: phase %s: %0d runs once more, %0d replaced, %0d spill, %0d queued moved",
             NAME, pname, m.n_rerun, m.n_repl, m.n_spill, m.n_move);
    $display("tb_rhm %s: phase %s: %0d clipped, %0d window-end S2, %0d extra REF, queue max %0d",
             NAME, pname, m.n_clip, m.n_win_s2, m.n_xref_done, m.n_queue_max);
    if (m.n_trig == 0) fail("phase without a trigger");
  endtask

  initial begin
    done_o = 1'b0;
    n_pass = 0;
    n_fail = 0;
    n_hold_ok = 0;
    n_restart = 0;
    cov_edge_row0 = 0;
    cov_edge_rowmax = 0;
    t_rc = cyc(tm.rc);
    t_ras = cyc(tm.ras);
    t_rrd_s = cyc(tm.rrd_s);
    t_rrd_l = cyc(tm.rrd_l);
    t_faw = cyc(tm.faw);
    $display("tb_rhm %s: K %0d, %0d banks, tRC %0d, tRRD_S %0d, tRRD_L %0d, tFAW %0d core cycles",
             NAME, K, NB, t_rc, t_rrd_s, t_rrd_l, t_faw);
    run_phase("victim", 0, 1, 0, 3 + $urandom_range(3), 300 + $urandom_range(200));
    run_phase("victim_b2", 0, 2, 0, 3 + $urandom_range(3), 300 + $urandom_range(200));
    run_phase("xref", 1, 1, 0, 3 + $urandom_range(3), 300 + $urandom_range(200));
    run_phase("mixed", 0, 2, 0, 4, 400);
    run_phase("controls", 0, 1, 0, 4, 400);
    run_phase("window1", 0, 1, 0, 1, 7 + $urandom_range(6));
    run_phase("thr1", 0, 2, 0, 2, 200);
    run_phase("parity", 0, 2, 1, 4, 400);
    $display("tb_rhm %s: %0d held heads checked, ACTs to row 0: %0d, to the last row: %0d", NAME,
             n_hold_ok, cov_edge_row0, cov_edge_rowmax);
    done_o = 1'b1;
  end
endmodule : tb_rhm_env
