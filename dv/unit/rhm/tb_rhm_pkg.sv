// tb_rhm_pkg: reference model of the activation-counting unit for its unit testbench, written
// from doc/units/rhm.rst: the per-bank Misra-Gries table with the spillover count and queued
// flags, the two-stage event pipeline (event in i, S1 in i + 1, S2 in i + 2), the per-rank
// windows, the per-bank request queues with merge and re-push, the victim-row sequences and the
// extra-REF completion (a run hit by a trigger of its own runs once more), and the status
// counters. One call of step() per core cycle with that
// cycle's inputs gives that cycle's expected trigger, window ends and victim requests, then moves
// the state to the next cycle. The sequencer's loads follow the specification's timing (a head
// is loaded at the end of the first cycle in which its bank's sequencer is idle and the queue
// holds it); with CA parity on, the completion of a held head is taken from the design's queue
// count (the hold time is checked by the testbench against ALERT_WINDOW + 4).
// vic_req_o, vic_row_o and the queue count are registers: their value in a cycle is the model's
// state at the end of the cycle before. snap() records that state at the start of each cycle
// (before step()); the x_* fields are what the design must show in the cycle. So the first
// victim request shows in issue + 4 (push at the end of S2, load at the end of the next cycle),
// and the next row or the drop of the request, and the pop, in the cycle after vic_done.
package tb_rhm_pkg;
  localparam int unsigned MAXK = 16;
  localparam int unsigned CNT_MAX = (1 << 21) - 1;

  typedef enum int {
    SEQ_IDLE,
    SEQ_RUN,   // mode 0: victim rows shown one by one
    SEQ_XREF,  // mode 1: extra REF requested for the rank
    SEQ_HELD   // mode 0 with CA parity on: done, held for the alert window
  } seq_e;

  typedef struct {
    int unsigned idx;
    bit mode;
    int unsigned fresh;  // cycles until the push shows (1 + push_extra at the push)
  } qent_t;

  // One event as the unit sees it (row_issue ACT with vic = 0).
  typedef struct {
    bit valid;
    int unsigned bank;
    int unsigned row;
  } ev_t;

  // S1 result of an event.
  typedef struct {
    bit valid;
    int unsigned bank;
    int unsigned row;
    int match;  // entry index or -1
    int repl;  // lowest replaceable entry or -1
    bit stale;  // the bank's table was cleared at the end of the S1 cycle
  } s1_t;

  class tb_rhm_model;
    int unsigned nb;
    int unsigned nr;
    int unsigned bpr;
    int unsigned k;
    int unsigned nrows;
    // Settings (static within a phase)
    bit en;
    bit mode;
    int unsigned blast;
    int unsigned thr;
    int unsigned window;
    bit parity;
    // Table
    bit v[][];
    int unsigned row[][];
    int unsigned cnt[][];
    bit q[][];
    bit again[][];
    int unsigned spill[];
    int unsigned win_acts[];
    // Queues and sequencers
    qent_t queue[][$];
    seq_e seq[];
    int unsigned seq_rows[][$];
    int unsigned seq_pos[];
    int unsigned hold_left[];  // held cycles left (CA parity on)
    int unsigned hold;  // ALERT_WINDOW + 4 with CA parity on, else 0
    // Cycles by which the design's queue push comes after the specification's (end of S2); the
    // testbench fails a design whose push is late and then sets this, so that the later checks
    // still compare the rest of the behaviour.
    int unsigned push_extra;
    bit started[][];  // entry's request loaded by the sequencer
    bit was_idle[];  // sequencer idle at the start of the current cycle
    int merged_bank;  // the merge of the current cycle (-1: none)
    int merged_idx;
    // Windows
    int unsigned win_cnt[];
    bit win_end_next[];  // a window of the rank ends in the next cycle
    // Pipeline
    ev_t ev_q;  // registered event (S1 in this cycle)
    s1_t s1_q;  // S1 result (S2 in this cycle)
    // Status
    bit alarm;
    longint unsigned alarm_cnt;
    longint unsigned merge_cnt;
    longint unsigned vic_cnt;
    longint unsigned xref_cnt[];
    bit last_valid;
    int unsigned last_bank;
    int unsigned last_row;
    int unsigned act_cnt_reg[];
    // Outputs of the current cycle (after step())
    bit trig_valid;
    int unsigned trig_bank;
    int unsigned trig_row;
    bit trig_merge;
    bit trig_race;  // the trigger hit its own request in the cycle it was loaded (either answer)
    bit win_end[];
    // Statistics for the coverage summary
    int unsigned n_ev;
    int unsigned n_trig;
    int unsigned n_merge;
    int unsigned n_again;
    int unsigned n_rerun;  // runs once more after a trigger during the run
    int unsigned n_move;  // queued entries moved with the spillover count (rule 3)
    int unsigned n_repl;
    int unsigned n_spill;
    int unsigned n_clip;
    int unsigned n_rad[3];
    int unsigned n_win_s2;  // events whose S2 fell in a window-end cycle
    int unsigned n_xref_done;
    int unsigned n_queue_max;
    // Registered outputs of the current cycle (snap(), start of the cycle)
    bit x_vic_req[];
    int unsigned x_vic_row[];
    int unsigned x_qlen[];
    seq_e x_seq[];
    int unsigned x_rows[][$];
    bit x_alarm;

    function new(int unsigned banks, int unsigned ranks, int unsigned entries,
                 int unsigned row_bits);
      nb = banks;
      nr = ranks;
      bpr = banks / ranks;
      k = entries;
      nrows = 1 << row_bits;
      v = new[nb];
      row = new[nb];
      cnt = new[nb];
      q = new[nb];
      again = new[nb];
      started = new[nb];
      foreach (v[b]) begin
        v[b] = new[k];
        row[b] = new[k];
        cnt[b] = new[k];
        q[b] = new[k];
        again[b] = new[k];
        started[b] = new[k];
      end
      spill = new[nb];
      win_acts = new[nb];
      queue = new[nb];
      seq = new[nb];
      seq_rows = new[nb];
      seq_pos = new[nb];
      hold_left = new[nb];
      was_idle = new[nb];
      act_cnt_reg = new[nb];
      x_vic_req = new[nb];
      x_vic_row = new[nb];
      x_qlen = new[nb];
      x_seq = new[nb];
      x_rows = new[nb];
      win_cnt = new[nr];
      win_end_next = new[nr];
      win_end = new[nr];
      xref_cnt = new[nr];
      en = 0;
      mode = 0;
      blast = 1;
      thr = 1;
      window = 1;
      parity = 0;
      hold = 0;
      push_extra = 0;
      n_ev = 0;
      n_trig = 0;
      n_merge = 0;
      n_again = 0;
      n_rerun = 0;
      n_move = 0;
      n_repl = 0;
      n_spill = 0;
      n_clip = 0;
      n_rad = '{0, 0, 0};
      n_win_s2 = 0;
      n_xref_done = 0;
      n_queue_max = 0;
      reset();
    endfunction

    // Reset: everything, counters included.
    function void reset();
      init_clear();
      alarm = 0;
      cnt_clear();
      foreach (act_cnt_reg[b]) act_cnt_reg[b] = 0;
    endfunction

    // INIT_CTRL.START: tables, queues, sequencers, windows and the pipeline.
    function void init_clear();
      foreach (v[b]) begin
        foreach (v[b][i]) begin
          v[b][i] = 0;
          row[b][i] = 0;
          cnt[b][i] = 0;
          q[b][i] = 0;
          again[b][i] = 0;
          started[b][i] = 0;
        end
        spill[b] = 0;
        win_acts[b] = 0;
        queue[b].delete();
        seq[b] = SEQ_IDLE;
        seq_rows[b].delete();
        seq_pos[b] = 0;
      end
      foreach (win_cnt[r]) begin
        win_cnt[r] = 0;
        win_end_next[r] = 0;
        win_end[r] = 0;
      end
      ev_q = '{0, 0, 0};
      s1_q = '{0, 0, 0, -1, -1, 0};
      trig_valid = 0;
    endfunction

    function void cnt_clear();
      alarm_cnt = 0;
      merge_cnt = 0;
      vic_cnt   = 0;
      foreach (xref_cnt[r]) xref_cnt[r] = 0;
      last_valid = 0;
    endfunction

    function int unsigned rank_of(int unsigned b);
      return b / bpr;
    endfunction

    static function longint unsigned sat32(longint unsigned x);
      return (x >= 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : x + 1;
    endfunction

    function int unsigned thr_eff();
      return (thr == 0) ? 1 : thr;
    endfunction

    // Victim rows of aggressor r for blast radius bl: r-1, r+1, r-2, r+2 inside the array.
    function void victims(int unsigned r, int unsigned bl, ref int unsigned rows[$]);
      int unsigned rad;
      int d[4] = '{-1, 1, -2, 2};
      rows.delete();
      rad = (bl >= 2) ? 2 : 1;
      for (int i = 0; i < 2 * rad; i++) begin
        int x;
        x = int'(r) + d[i];
        if (x < 0 || x >= int'(nrows)) begin
          n_clip++;
          continue;
        end
        rows.push_back(32'(x));
      end
      n_rad[rad]++;
    endfunction

    // S1 of an event against the table as it is in this cycle.
    function s1_t s1(ev_t e);
      s1_t s;
      s.valid = e.valid;
      s.bank  = e.bank;
      s.row   = e.row;
      s.match = -1;
      s.repl  = -1;
      s.stale = 0;
      if (!e.valid) return s;
      for (int i = 0; i < int'(k); i++) begin
        if (v[e.bank][i] && row[e.bank][i] == e.row) s.match = i;
      end
      for (int i = int'(k) - 1; i >= 0; i--) begin
        if (!v[e.bank][i] || (!q[e.bank][i] && cnt[e.bank][i] == spill[e.bank])) s.repl = i;
      end
      return s;
    endfunction

    // The window clear of one bank (end of a window-end cycle).
    function void win_clear_bank(int unsigned b);
      act_cnt_reg[b] = win_acts[b];
      win_acts[b] = 0;
      spill[b] = 0;
      foreach (v[b][i]) begin
        cnt[b][i] = 0;
        if (!q[b][i]) v[b][i] = 0;
      end
    endfunction

    // A run of bank b's head ends: with a trigger of its own during the run (again), it runs
    // once more at once (from its first victim row, or one more extra REF); else the request
    // completes: flags cleared, head popped.
    function void complete(int unsigned b);
      qent_t h;
      h = queue[b][0];
      if (again[b][h.idx]) begin
        again[b][h.idx] = 0;
        n_rerun++;
        seq_pos[b] = 0;
        seq[b] = h.mode ? SEQ_XREF : SEQ_RUN;
        return;
      end
      void'(queue[b].pop_front());
      q[b][h.idx] = 0;
      started[b][h.idx] = 0;
      seq[b] = SEQ_IDLE;
      seq_rows[b].delete();
      seq_pos[b] = 0;
    endfunction

    // One core cycle. ev: the row_issue event of this cycle (ACT, vic = 0); tick: refi_tick_i;
    // vic_done, xref_done: the inputs of this cycle; replay_fall: replay_active_i fell (first
    // cycle low); alarm_clr: RHM_STATUS.ALARM written with 1. A held head (CA parity on)
    // completes at the end of the hold-th cycle after its last done.
    function void step(ev_t ev, bit tick[], bit vic_done[], bit xref_done[], bit replay_fall,
                       bit alarm_clr);
      bit  clr_bank [];
      bit  trig_now;
      s1_t s1_new;
      clr_bank = new[nb];
      // S1 of the registered event against the table as it is during this cycle
      s1_new   = s1(ev_q);
      for (int unsigned b = 0; b < nb; b++) begin
        was_idle[b] = (seq[b] == SEQ_IDLE);
        foreach (queue[b][i]) if (queue[b][i].fresh > 0) queue[b][i].fresh--;
      end
      merged_bank = -1;
      merged_idx  = -1;
      // ---- this cycle's window ends ----
      foreach (win_end[r]) win_end[r] = win_end_next[r];
      for (int unsigned b = 0; b < nb; b++) clr_bank[b] = win_end[rank_of(b)];
      // ---- S2 of the event registered two cycles ago ----
      trig_valid = 0;
      trig_merge = 0;
      trig_race  = 0;
      trig_now   = 0;
      if (s1_q.valid) begin
        int unsigned b, r, c;
        int m, p;
        b = s1_q.bank;
        r = s1_q.row;
        m = s1_q.match;
        p = s1_q.repl;
        if (clr_bank[b] || s1_q.stale) begin
          // The table is cleared in this cycle, or was at the end of the S1 cycle: the event
          // updates the cleared table (it counts in the new window).
          n_win_s2++;
          if (clr_bank[b]) win_clear_bank(b);
          clr_bank[b] = 0;
          m = -1;
          p = -1;
          for (int i = 0; i < int'(k); i++) if (v[b][i] && row[b][i] == r) m = i;
          for (int i = int'(k) - 1; i >= 0; i--) begin
            if (!v[b][i] || (!q[b][i] && cnt[b][i] == spill[b])) p = i;
          end
        end
        n_ev++;
        if (win_acts[b] < CNT_MAX) win_acts[b]++;
        if (m >= 0) begin
          if (cnt[b][m] < CNT_MAX) cnt[b][m]++;
          c = cnt[b][m];
        end else if (p >= 0) begin
          if (v[b][p]) n_repl++;
          v[b][p] = 1;
          row[b][p] = r;
          cnt[b][p] = (spill[b] < CNT_MAX) ? spill[b] + 1 : CNT_MAX;
          c = cnt[b][p];
          m = p;
        end else begin
          // Rule 3: s increments, and queued entries at the old s move with it.
          for (int i = 0; i < int'(k); i++) begin
            if (q[b][i] && cnt[b][i] == spill[b] && cnt[b][i] < CNT_MAX) begin
              cnt[b][i]++;
              n_move++;
            end
          end
          if (spill[b] < CNT_MAX) spill[b]++;
          n_spill++;
          m = -1;
        end
        if (m >= 0 && c >= thr_eff()) begin
          trig_now   = 1;
          trig_valid = 1;
          trig_bank  = b;
          trig_row   = r;
          n_trig++;
          cnt[b][m]  = spill[b];
          alarm_cnt  = sat32(alarm_cnt);
          last_valid = 1;
          last_bank  = b;
          last_row   = r;
          if (!q[b][m]) begin
            q[b][m] = 1;
            queue[b].push_back('{m, mode, 1 + push_extra});
          end else if (!started[b][m]) begin
            trig_merge  = 1;
            merged_bank = int'(b);
            merged_idx  = m;
            merge_cnt   = sat32(merge_cnt);
            n_merge++;
          end else begin
            again[b][m] = 1;
            n_again++;
          end
        end
      end
      // ---- sequencers: done inputs of this cycle, completions at its end ----
      for (int unsigned b = 0; b < nb; b++) begin
        if (seq[b] == SEQ_RUN && vic_done[b]) begin
          vic_cnt = sat32(vic_cnt);
          seq_pos[b]++;
          if (seq_pos[b] >= seq_rows[b].size()) begin
            if (parity && hold > 0) begin
              seq[b] = SEQ_HELD;
              hold_left[b] = hold;
            end else begin
              complete(b);
            end
          end
        end else if (seq[b] == SEQ_HELD) begin
          if (hold_left[b] <= 1) complete(b);
          else hold_left[b]--;
        end
      end
      for (int unsigned r = 0; r < nr; r++) begin
        if (xref_done[r]) begin
          n_xref_done++;
          xref_cnt[r] = sat32(xref_cnt[r]);
          for (int unsigned b = r * bpr; b < (r + 1) * bpr; b++) begin
            if (seq[b] == SEQ_XREF) begin
              complete(b);
              break;
            end
          end
        end
      end
      if (replay_fall) begin
        for (int unsigned b = 0; b < nb; b++) begin
          if (seq[b] == SEQ_RUN || seq[b] == SEQ_HELD) begin
            seq[b] = SEQ_RUN;
            seq_pos[b] = 0;
          end
        end
      end
      // ---- window clears of this cycle (banks without an event in S2) ----
      for (int unsigned b = 0; b < nb; b++) begin
        if (clr_bank[b]) begin
          win_clear_bank(b);
          if (s1_new.valid && s1_new.bank == b) s1_new.stale = 1;
        end
      end
      // ---- status ----
      if (alarm_clr) alarm = 0;
      if (trig_now) alarm = 1;
      // ---- S1 result registered for S2 ----
      s1_q = s1_new;
      // ---- the event of this cycle ----
      ev_q = ev;
      if (!en) ev_q.valid = 0;
      // ---- window counters: expiries of this cycle end a window in the next ----
      foreach (win_cnt[r]) begin
        win_end_next[r] = 0;
        if (tick[r]) begin
          win_cnt[r]++;
          if (win_cnt[r] >= ((window == 0) ? 1 : window)) begin
            win_cnt[r] = 0;
            win_end_next[r] = 1;
          end
        end
      end
    endfunction

    // Sequencer loads at the end of this cycle (called after step()): a sequencer idle since the
    // start of the cycle takes its queue's head if that was queued before this cycle. A head
    // merged into in this cycle and loaded at its end is a start race (trig_race): the design
    // may count the trigger as merged or as a trigger of a started request (race_again()).
    function void load(int unsigned blast_now);
      for (int unsigned b = 0; b < nb; b++) begin
        if (!was_idle[b] || seq[b] != SEQ_IDLE || queue[b].size() == 0) continue;
        if (queue[b][0].fresh > 0) continue;
        if (queue[b].size() > n_queue_max) n_queue_max = queue[b].size();
        started[b][queue[b][0].idx] = 1;
        if (merged_bank == int'(b) && merged_idx == int'(queue[b][0].idx)) trig_race = 1;
        if (queue[b][0].mode) begin
          seq[b] = SEQ_XREF;
        end else begin
          victims(row[b][queue[b][0].idx], blast_now, seq_rows[b]);
          seq_pos[b] = 0;
          seq[b] = SEQ_RUN;
        end
      end
    endfunction

    // The design took the start race's trigger as one of a started request: not merged, and the
    // row is queued again when the request completes.
    function void race_again();
      merge_cnt--;
      n_merge--;
      n_again++;
      again[merged_bank][merged_idx] = 1;
    endfunction

    // Expected victim request of bank b in the current cycle.
    function bit vic_req(int unsigned b);
      return seq[b] == SEQ_RUN;
    endfunction

    function int unsigned vic_row(int unsigned b);
      return seq_rows[b][seq_pos[b]];
    endfunction

    function bit xref_want(int unsigned r);
      for (int unsigned b = r * bpr; b < (r + 1) * bpr; b++) if (seq[b] == SEQ_XREF) return 1;
      return 0;
    endfunction

    function bit pend(int unsigned r);
      for (int unsigned b = r * bpr; b < (r + 1) * bpr; b++) if (queue[b].size() != 0) return 1;
      return 0;
    endfunction

    // Queue length at the end of the last cycle as the design's q_count shows it in this one
    // (called before step(): an entry pushed at the end of the last cycle has fresh = 1, one
    // pushed push_extra cycles late has fresh > 1 for those cycles).
    function int unsigned qlen_reg(int unsigned b);
      int unsigned n;
      n = 0;
      foreach (queue[b][i]) if (queue[b][i].fresh <= 1) n++;
      return n;
    endfunction

    // The registered outputs of this cycle: the state the last cycle's step() and load() left.
    function void snap();
      x_alarm = alarm;
      for (int unsigned b = 0; b < nb; b++) begin
        x_seq[b] = seq[b];
        x_vic_req[b] = vic_req(b);
        x_vic_row[b] = x_vic_req[b] ? vic_row(b) : 0;
        x_qlen[b] = qlen_reg(b);
        x_rows[b] = seq_rows[b];
      end
    endfunction

    function bit busy();
      for (int unsigned b = 0; b < nb; b++) if (queue[b].size() != 0) return 1;
      return ev_q.valid || s1_q.valid;
    endfunction
  endclass
endpackage : tb_rhm_pkg
