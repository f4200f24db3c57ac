// elb_bank_fsm: one DRAM bank of Elbe-DDRC: open state, the bank's own timers and the choice of
// its next command, in index form.
// Function: from the selected candidate (cand_i, or cand_next_i in the cycle its own RD/WR grant
//   is seen, when it names another entry) it requests ACT (closed), RD/WR or, under the closed
//   policy with no other queued hit, RDA/WRA (open, row_hit) or PRE (open, no hit), each only when
//   its timers allow a grant in the next cycle; with no candidate a policy precharge when
//   policy_pre_i asks. key_*_o: the order key of that request (candidate fields only). While
//   vic_req_i (victim refresh, elb_rhm) it takes no candidate: PRE of an open row, then ACT and
//   PRE of the victim row (vic = 1, key_vic_o = 1); vic_done_o when the victim row closes. A row
//   opened for a request first gets that request's column command (column owed).
// Timers: down counters; a request is allowed while the counter is zero. The bank learns of its
//   own grant (cycle g) in g + 1 and loads max(v - 3, 0); a maintenance command is seen on
//   row_issue in g + 2 and loads max(v - 4, 0). Column and PRE bounds after an ACT include the
//   transaction scheduler's row-hit lag (values formed in elb_bank_ctrl).
// Latency: the request is computed from registered inputs and registered (req_valid_o / req_o,
//   the command scheduler's stage 1, shown in the next cycle); state and timers change at the end
//   of the cycle in which the grant or maintenance command is seen.
// Handshakes: none; the request register is level information for the command scheduler.
module elb_bank_fsm #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned BANK = 0,
    parameter type cand_t = logic,
    parameter type bank_req_t = logic,
    parameter int unsigned HIT_LAG = 4,
    parameter int unsigned AGE_W = CFG.ts_w,
    localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG),
    localparam int unsigned TMR_W = 9
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Timing registers (csr.tm), read by the independent timer check only
    input elb_pkg::elb_timing_t tm_i,
    // Timer loads (elb_bank_ctrl): own_* = max(v - 3, 0), mnt_* = max(v - 4, 0)
    input logic [TMR_W-1:0] own_rc_i,
    input logic [TMR_W-1:0] own_rp_i,
    input logic [TMR_W-1:0] own_col_act_i,  // ACT -> column: max(rcd, HIT_LAG + 1)
    input logic [TMR_W-1:0] own_pre_act_i,  // ACT -> PRE: max(ras, HIT_LAG + 1)
    input logic [TMR_W-1:0] own_rtp_i,
    input logic [TMR_W-1:0] own_wtp_i,
    input logic [TMR_W-1:0] own_rda_act_i,
    input logic [TMR_W-1:0] own_wra_act_i,
    input logic [TMR_W-1:0] rp_less1_i,  // max(rp, 1) - 1, for the tRAS-lockout bound
    input logic [TMR_W-1:0] mnt_rc_i,
    input logic [TMR_W-1:0] mnt_rp_i,
    input logic [TMR_W-1:0] mnt_col_act_i,
    input logic [TMR_W-1:0] mnt_pre_act_i,
    // Page policy
    input logic auto_pre_i,  // closed policy: RDA/WRA when more_hits = 0
    input logic policy_pre_i,  // no candidate: request a policy precharge
    // Candidate and next candidate of the transaction scheduler (registers there)
    input logic cand_valid_i,
    input cand_t cand_i,
    input logic cand_next_valid_i,
    input cand_t cand_next_i,
    // Entry of the column grant seen this cycle (any bank)
    input logic col_gnt_write_i,
    input logic [ENTRY_W-1:0] col_gnt_entry_i,
    // Own grants seen this cycle (registered grants of the command scheduler, decoded)
    input logic gnt_act_i,
    input logic gnt_pre_i,
    input logic gnt_col_i,  // RD, RDA, WR or WRA
    input logic gnt_ap_i,  // RDA or WRA
    input logic gnt_wr_i,  // WR or WRA
    // Maintenance command of this bank in issue on row_issue (decoded by elb_bank_ctrl)
    input logic maint_close_i,  // PREA of the rank or PRE of the bank
    input logic maint_open_i,  // ACT of the bank
    input logic maint_idle_chk_i,  // REF or SRE of the rank (checked only)
    // Victim refresh (elb_rhm register; the grant's vic bit of an own ACT seen this cycle)
    input logic vic_req_i,
    input logic gnt_vic_i,
    output logic vic_done_o,  // the victim row is closed in this cycle (pulse)
    // Request register (the command scheduler's stage 1) and the key of the request computed now
    output logic req_valid_o,
    output bank_req_t req_o,
    output logic key_real_o,
    output logic key_vic_o,
    output logic key_hp_o,
    output logic key_top_o,
    output logic [AGE_W-1:0] key_ts_o,
    // State
    output logic state_open_o,  // state register
    output logic idle_o  // closed, ACT timer expired, nothing in flight
);

  // ------------------------------------------------------------------------------------------
  // Widths and checks
  // ------------------------------------------------------------------------------------------
  if (BANK >= elb_pkg::num_banks(CFG)) begin : g_chk_bank
    $error("elb_bank_fsm: BANK %0d outside the configuration", BANK);
  end

  typedef logic [TMR_W-1:0] tmr_t;

  function automatic tmr_t tmr_dec(tmr_t v);
    return (v == '0) ? '0 : v - tmr_t'(1);
  endfunction

  function automatic tmr_t tmr_max(tmr_t a, tmr_t b);
    return (a > b) ? a : b;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  logic  open_q;
  tmr_t  act_tmr_q;  // ACT: tRC, tRP, auto-precharge to ACT
  tmr_t  col_tmr_q;  // column: tRCD and the row-hit lag
  tmr_t  pre_tmr_q;  // PRE: tRAS (and the row-hit lag), tRTP, write recovery
  logic  act_ready_q;  // ACT timer expired in the previous cycle, no event seen then

  // ------------------------------------------------------------------------------------------
  // Selected candidate. In the cycle its own column grant is seen the candidate register may still
  // show the granted entry (it moves up at the end of this cycle): the bank takes the next
  // candidate instead, unless that names the granted entry too. The select depends on registers
  // only (grant register, candidate registers), never on the bank's timers.
  // ------------------------------------------------------------------------------------------
  logic  next_is_gnt;
  logic  sel_valid;
  cand_t sel;

  assign next_is_gnt = (cand_next_i.entry == col_gnt_entry_i)
                    && (cand_next_i.write == col_gnt_write_i);
  assign sel_valid = gnt_col_i ? (cand_next_valid_i && !next_is_gnt) : cand_valid_i;
  assign sel = gnt_col_i ? cand_next_i : cand_i;

  // Column owed: the open row was opened by an own ACT for a request (vic = 0) and has had no
  // column command since. Victim mode waits while the selected candidate is a row hit of such a
  // row, so that a victim refresh never closes a row between a request's ACT and its column
  // command: the request would activate the row again, each re-ACT counts against the row's
  // threshold and may trigger the next victim refresh (a livelock of the request). The wait ends
  // with that column grant (nothing is requested in its cycle) or as soon as the candidate is no
  // row hit; the column is allowed (tRCD, row-hit lag) before tRAS allows the victim-mode PRE.
  logic col_owed_q;
  logic vic_defer;
  logic vic_mode;

  assign vic_defer = vic_req_i && col_owed_q && sel_valid && sel.row_hit && !gnt_col_i;
  assign vic_mode  = vic_req_i && !vic_defer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_owed_q <= 1'b0;
    end else if (gnt_act_i) begin
      col_owed_q <= !gnt_vic_i;
    end else if (gnt_col_i || gnt_pre_i || maint_close_i || maint_open_i) begin
      col_owed_q <= 1'b0;
    end
  end

  // Order key of the request computed in this cycle; a policy precharge (no selected candidate)
  // has key_real = 0 and ranks below every request that serves a candidate. A victim-refresh
  // request ranks ahead of all others (key_vic) and carries no age.
  assign key_real_o = sel_valid || vic_mode;
  assign key_vic_o  = vic_mode;
  assign key_hp_o   = sel.hp && !vic_mode;
  assign key_top_o  = sel.top && !vic_mode;
  assign key_ts_o   = vic_mode ? '0 : sel.ts;

  // ------------------------------------------------------------------------------------------
  // Request (combinational from registered values only), then the request register
  // ------------------------------------------------------------------------------------------
  logic act_ok;
  logic col_ok;
  logic pre_ok;
  logic event_seen;  // own grant or maintenance command of the bank seen this cycle
  logic hold_all;  // no request: the state changes at the end of this cycle
  logic use_ap;
  elb_pkg::elb_cmd_e col_cmd;
  elb_pkg::elb_cmd_e req_cmd;
  logic req_valid;
  logic req_policy;
  logic req_vic;
  bank_req_t req_d;

  assign act_ok = (act_tmr_q == '0);
  assign col_ok = (col_tmr_q == '0);
  assign pre_ok = (pre_tmr_q == '0);
  assign event_seen = gnt_act_i || gnt_pre_i || gnt_col_i || maint_close_i || maint_open_i;
  assign hold_all = gnt_act_i || gnt_pre_i || gnt_ap_i || maint_close_i || maint_open_i;
  assign use_ap = auto_pre_i && !sel.more_hits;

  always_comb begin
    if (sel.write) begin
      col_cmd = use_ap ? elb_pkg::ELB_CMD_WRA : elb_pkg::ELB_CMD_WR;
    end else begin
      col_cmd = use_ap ? elb_pkg::ELB_CMD_RDA : elb_pkg::ELB_CMD_RD;
    end
  end

  // After an own RD/WR is seen only a column may be requested: the PRE timer is loaded at the end
  // of this cycle (the bank is open then, so no ACT either).
  // Victim mode: no candidate is served. An open row (the aggressor's or any other) is closed
  // once its PRE timer allows it (so after the column commands already granted); then the victim
  // row is opened and, after tRAS, closed. In the cycle of an own column grant nothing is
  // requested (the PRE timer is loaded at the end of it). With a column owed and a row-hit
  // candidate the bank is not yet in victim mode (vic_defer) and requests that column.
  always_comb begin
    req_valid  = 1'b0;
    req_policy = 1'b0;
    req_vic    = 1'b0;
    req_cmd    = elb_pkg::ELB_CMD_NOP;
    if (!hold_all) begin
      if (vic_mode) begin
        req_vic = 1'b1;
        if (!open_q) begin
          req_cmd   = elb_pkg::ELB_CMD_ACT;
          req_valid = act_ok && !gnt_col_i;
        end else begin
          req_cmd   = elb_pkg::ELB_CMD_PRE;
          req_valid = pre_ok && !gnt_col_i;
        end
      end else if (sel_valid) begin
        if (!open_q) begin
          req_cmd   = elb_pkg::ELB_CMD_ACT;
          req_valid = act_ok && !gnt_col_i;
        end else if (sel.row_hit) begin
          req_cmd   = col_cmd;
          req_valid = col_ok;
        end else begin
          req_cmd   = elb_pkg::ELB_CMD_PRE;
          req_valid = pre_ok && !gnt_col_i;
        end
      end else if (open_q && policy_pre_i) begin
        req_cmd    = elb_pkg::ELB_CMD_PRE;
        req_valid  = pre_ok && !gnt_col_i;
        req_policy = 1'b1;
      end
    end
  end

  // A policy precharge and a victim-refresh command have no entry behind them.
  always_comb begin
    req_d = '0;
    req_d.cmd = req_cmd;
    req_d.vic = req_vic;
    if (!req_policy && !req_vic) begin
      req_d.write = sel.write;
      req_d.hp = sel.hp;
      req_d.ts = sel.ts;
      req_d.entry = sel.entry;
    end
  end

  // Request register: valid is control state, the payload a datapath register loaded with a
  // request.
  logic req_valid_q;
  bank_req_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      req_q <= req_d;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // ------------------------------------------------------------------------------------------
  // Timers: every load combines with the running bound by maximum. Own events are seen one cycle
  // after their grant, maintenance commands two; the loads are formed from registers and csr.
  // ------------------------------------------------------------------------------------------
  tmr_t act_tmr_dec;
  tmr_t col_tmr_dec;
  tmr_t pre_tmr_dec;
  tmr_t ap_lock;  // tRAS lockout: internal precharge at g + 2 + pre_tmr_q, then tRP
  tmr_t ap_val;
  tmr_t act_tmr_d;
  tmr_t col_tmr_d;
  tmr_t pre_tmr_d;

  assign act_tmr_dec = tmr_dec(act_tmr_q);
  assign col_tmr_dec = tmr_dec(col_tmr_q);
  assign pre_tmr_dec = tmr_dec(pre_tmr_q);
  assign ap_lock = pre_tmr_q + rp_less1_i;
  assign ap_val = tmr_max(ap_lock, gnt_wr_i ? own_wra_act_i : own_rda_act_i);

  // One load value per timer, selected by the event of the cycle (at most one per bank), then
  // one maximum with the running count. An ACT replaces the column and PRE bounds: those of the
  // previous row were met by the precharge that closed it, which the ACT itself waited for.
  tmr_t act_load;
  tmr_t col_load;
  tmr_t pre_load;
  logic row_open;

  assign row_open = maint_open_i || gnt_act_i;

  always_comb begin
    act_load = '0;
    if (maint_close_i) begin
      act_load = mnt_rp_i;
    end else if (maint_open_i) begin
      act_load = mnt_rc_i;
    end else if (gnt_act_i) begin
      act_load = own_rc_i;
    end else if (gnt_pre_i) begin
      act_load = own_rp_i;
    end else if (gnt_ap_i) begin
      act_load = ap_val;
    end
  end

  always_comb begin
    col_load = maint_open_i ? mnt_col_act_i : own_col_act_i;
    pre_load = maint_open_i ? mnt_pre_act_i : own_pre_act_i;
    if (!row_open) begin
      pre_load = gnt_wr_i ? own_wtp_i : own_rtp_i;
    end
  end

  assign act_tmr_d = tmr_max(act_tmr_dec, act_load);
  assign col_tmr_d = row_open ? col_load : col_tmr_dec;
  assign pre_tmr_d = row_open ? pre_load : gnt_col_i ? tmr_max(pre_tmr_dec, pre_load) : pre_tmr_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_tmr_q   <= '0;
      col_tmr_q   <= '0;
      pre_tmr_q   <= '0;
      act_ready_q <= 1'b1;
    end else begin
      act_tmr_q   <= act_tmr_d;
      col_tmr_q   <= col_tmr_d;
      pre_tmr_q   <= pre_tmr_d;
      act_ready_q <= act_ok && !event_seen;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Open state
  // ------------------------------------------------------------------------------------------
  logic open_d;

  always_comb begin
    open_d = open_q;
    if (maint_close_i) begin
      open_d = 1'b0;
    end else if (maint_open_i || gnt_act_i) begin
      open_d = 1'b1;
    end else if (gnt_pre_i || gnt_ap_i) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_d;
    end
  end

  assign state_open_o = open_q;

  // Victim row: opened by an own ACT granted with vic = 1; closed by the own PRE or a maintenance
  // PREA/PRE (a replay's), which completes the victim pair. If the request falls while the victim
  // row is open (elb_rhm cleared by an init start), the row is an ordinary open row.
  logic vic_open_q;
  logic vic_close;

  assign vic_close  = vic_open_q && (gnt_pre_i || maint_close_i);
  assign vic_done_o = vic_close && vic_req_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_open_q <= 1'b0;
    end else if (gnt_act_i) begin
      vic_open_q <= gnt_vic_i;
    end else if (vic_close || gnt_ap_i || !vic_req_i) begin
      vic_open_q <= 1'b0;
    end
  end
  assign idle_o = !open_q && act_ready_q && !event_seen;

  // The grouping bit of the candidate is the transaction scheduler's; the timing registers serve
  // the independent timer check below.
  logic unused_inputs;
  assign unused_inputs = ^{sel.grp, tm_i};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic req_is_col;
  assign req_is_col = (req_cmd == elb_pkg::ELB_CMD_RD) || (req_cmd == elb_pkg::ELB_CMD_RDA)
      || (req_cmd == elb_pkg::ELB_CMD_WR) || (req_cmd == elb_pkg::ELB_CMD_WRA);

  // Commands fit the bank state.
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_valid && (req_cmd == elb_pkg::ELB_CMD_ACT)) |-> !open_q)
  else $error("elb_bank_fsm[%0d]: ACT requested for an open bank", BANK);
  a_pre_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_valid && (req_cmd == elb_pkg::ELB_CMD_PRE)) |-> open_q)
  else $error("elb_bank_fsm[%0d]: PRE requested for a closed bank", BANK);
  a_col_open :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && req_is_col) |-> open_q)
  else $error("elb_bank_fsm[%0d]: column requested for a closed bank", BANK);
  a_hold_no_req :
  assert property (@(posedge clk) disable iff (!rst_n) hold_all |-> !req_valid)
  else $error("elb_bank_fsm[%0d]: request while its own row grant is seen", BANK);
  // The request computed while the own column grant is seen is a column command for another
  // entry: one entry is never requested twice.
  a_gnt_col_other_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_col_i && req_valid) |-> (req_is_col
      && ((req_d.entry != col_gnt_entry_i) || (req_d.write != col_gnt_write_i))))
  else $error("elb_bank_fsm[%0d]: granted entry requested again in its grant cycle", BANK);
  // The registered request fits the state it is shown with (the state changes only with an event
  // seen, and no request is made then except a column after a column).
  a_reg_state :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_o |-> ((req_o.cmd
      == elb_pkg::ELB_CMD_ACT) == !open_q))
  else $error("elb_bank_fsm[%0d]: registered request does not fit the bank state", BANK);

  // Grants seen: closed bank for ACT, open bank for the others; one event per cycle.
  a_gnt_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_act_i |-> !open_q)
  else $error("elb_bank_fsm[%0d]: ACT granted to an open bank", BANK);
  a_gnt_open :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_pre_i || gnt_col_i) |-> open_q)
  else $error("elb_bank_fsm[%0d]: PRE or column granted to a closed bank", BANK);
  // Victim mode serves no candidate; a victim row is never read or written.
  a_vic_no_col :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && vic_mode) |-> (!req_is_col
      && req_vic))
  else $error("elb_bank_fsm[%0d]: column or candidate request in victim mode", BANK);
  // While a victim refresh is requested, a request for a candidate is only the owed column
  // command of a row opened for a request, and that row is not closed by victim mode while its
  // candidate hits it.
  a_vic_defer_col_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_valid && vic_req_i && !req_vic) |-> (req_is_col && col_owed_q && !vic_open_q))
  else $error("elb_bank_fsm[%0d]: candidate request other than an owed column", BANK);
  a_vic_no_close_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_valid && req_vic && (req_cmd == elb_pkg::ELB_CMD_PRE) && col_owed_q) |-> !(sel_valid
      && sel.row_hit))
  else $error("elb_bank_fsm[%0d]: victim PRE of a row owed its column command", BANK);
  a_col_owed_open :
  assert property (@(posedge clk) disable iff (!rst_n) col_owed_q |-> (open_q && !vic_open_q))
  else $error("elb_bank_fsm[%0d]: column owed while closed or on a victim row", BANK);
  a_vic_only_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && req_vic) |-> vic_req_i)
  else $error("elb_bank_fsm[%0d]: victim request outside victim mode", BANK);
  a_vic_row_no_col :
  assert property (@(posedge clk) disable iff (!rst_n) vic_open_q |-> !gnt_col_i)
  else $error("elb_bank_fsm[%0d]: column command granted to a victim row", BANK);
  a_vic_done_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n) vic_done_o |-> vic_req_i)
  else $error("elb_bank_fsm[%0d]: victim row closed outside victim mode", BANK);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {gnt_act_i, gnt_pre_i, gnt_col_i, maint_close_i || maint_open_i}
  ))
  else $error("elb_bank_fsm[%0d]: two commands of the bank seen in one cycle", BANK);
  a_maint_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) maint_open_i |-> !open_q)
  else $error("elb_bank_fsm[%0d]: maintenance ACT to an open bank", BANK);
  a_maint_ref_closed :
  assert property (@(posedge clk) disable iff (!rst_n) maint_idle_chk_i |-> !open_q)
  else $error("elb_bank_fsm[%0d]: REF or SRE with the bank open", BANK);

  // Independent timer check from the timing registers: bounds kept as absolute grant cycles (own
  // grants are seen one cycle after their grant, maintenance commands two), by the DDR4 rules and
  // the row-hit lag bounds of the specification.
  int chk_now;
  int chk_rc_b;  // ACT >= last ACT + tRC
  int chk_rp_b;  // ACT >= last PRE/PREA + tRP
  int chk_ap_b;  // ACT >= auto-precharge bounds
  int chk_rcd_b;  // column >= last ACT + max(tRCD, HIT_LAG + 1)
  int chk_ras_b;  // PRE >= last ACT + max(tRAS, HIT_LAG + 1)
  int chk_rtp_b;  // PRE >= last RD + tRTP
  int chk_wtp_b;  // PRE >= last WR + write recovery
  int chk_own_g;
  int chk_mnt_g;
  int chk_ap_pre;  // true internal precharge of an RDA/WRA (tRAS lockout)
  int chk_lag;

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  assign chk_own_g = chk_now - 1;
  assign chk_mnt_g = chk_now - 2;
  assign chk_ap_pre = imax(chk_own_g, imax(chk_ras_b, imax(chk_rtp_b, chk_wtp_b)));
  assign chk_lag = int'(HIT_LAG) + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_now   <= 0;
      chk_rc_b  <= 0;
      chk_rp_b  <= 0;
      chk_ap_b  <= 0;
      chk_rcd_b <= 0;
      chk_ras_b <= 0;
      chk_rtp_b <= 0;
      chk_wtp_b <= 0;
    end else begin
      chk_now <= chk_now + 1;
      if (maint_close_i) begin
        chk_rp_b <= imax(chk_rp_b, chk_mnt_g + int'(tm_i.rp));
      end else if (maint_open_i || gnt_act_i) begin
        chk_rc_b  <= imax(chk_rc_b, (maint_open_i ? chk_mnt_g : chk_own_g) + int'(tm_i.rc));
        chk_rcd_b <= (maint_open_i ? chk_mnt_g : chk_own_g) + imax(int'(tm_i.rcd), chk_lag);
        chk_ras_b <= (maint_open_i ? chk_mnt_g : chk_own_g) + imax(int'(tm_i.ras), chk_lag);
        chk_rtp_b <= 0;
        chk_wtp_b <= 0;
      end else if (gnt_pre_i) begin
        chk_rp_b <= imax(chk_rp_b, chk_own_g + int'(tm_i.rp));
      end else if (gnt_col_i) begin
        if (gnt_wr_i) begin
          chk_wtp_b <= imax(chk_wtp_b, chk_own_g + int'(tm_i.wtp));
        end else begin
          chk_rtp_b <= imax(chk_rtp_b, chk_own_g + int'(tm_i.rtp));
        end
        if (gnt_ap_i) begin
          chk_ap_b <= imax(
              chk_ap_b,
              imax(
                  chk_ap_pre + int'(tm_i.rp),
                  chk_own_g + (gnt_wr_i ? int'(tm_i.wra_act) : int'(tm_i.rda_act)))
          );
        end
      end
    end
  end

  a_tm_rc :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_act_i |-> (chk_own_g >= chk_rc_b))
  else $error("elb_bank_fsm[%0d]: tRC violated", BANK);
  a_tm_rp :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_act_i |-> (chk_own_g >= chk_rp_b))
  else $error("elb_bank_fsm[%0d]: tRP violated", BANK);
  a_tm_ap :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_act_i |-> (chk_own_g >= chk_ap_b))
  else $error("elb_bank_fsm[%0d]: auto-precharge to ACT violated", BANK);
  a_tm_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_col_i |-> (chk_own_g >= chk_rcd_b))
  else $error("elb_bank_fsm[%0d]: tRCD or row-hit lag violated", BANK);
  a_tm_ras :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_pre_i |-> (chk_own_g >= chk_ras_b))
  else $error("elb_bank_fsm[%0d]: tRAS violated", BANK);
  a_tm_rtp :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_pre_i |-> (chk_own_g >= chk_rtp_b))
  else $error("elb_bank_fsm[%0d]: tRTP violated", BANK);
  a_tm_wtp :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_pre_i |-> (chk_own_g >= chk_wtp_b))
  else $error("elb_bank_fsm[%0d]: write recovery violated", BANK);
  // Maintenance commands, checked when seen against their grant cycle.
  int chk_pre_b;
  int chk_act_b;

  assign chk_pre_b = imax(chk_ras_b, imax(chk_rtp_b, chk_wtp_b));
  assign chk_act_b = imax(chk_rc_b, imax(chk_rp_b, chk_ap_b));

  a_tm_maint_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_close_i && open_q) |-> (chk_mnt_g >= chk_pre_b))
  else $error("elb_bank_fsm[%0d]: maintenance precharge before tRAS/tRTP/tWR", BANK);
  a_tm_maint_act :
  assert property (@(posedge clk) disable iff (!rst_n) maint_open_i |-> (chk_mnt_g >= chk_act_b))
  else $error("elb_bank_fsm[%0d]: maintenance ACT before tRC/tRP", BANK);
  a_tm_maint_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_idle_chk_i |-> (chk_mnt_g >= chk_act_b))
  else $error("elb_bank_fsm[%0d]: REF or SRE before the bank is idle", BANK);
`endif

endmodule : elb_bank_fsm
