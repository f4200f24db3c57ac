// elb_refresh_upd: DFI controller-update windows and PHY update handshakes.
// Function: a counter of ctrlupd_interval cycles (0 = off, restarted at the end of each window)
//   makes a window owed. want_o asks the refresh sequencer for the channel (phy_o: the request
//   is a PHY update, which goes before an urgent refresh); go_i starts it. Then active_o stops
//   every rank until the end; once quiet_i (every rank idle, DFI idle) either
//   dfi_ctrlupd_req is held for at least ctrlupd_min cycles and while dfi_ctrlupd_ack is high, at
//   most ctrlupd_max cycles, or dfi_phyupd_ack is held while dfi_phyupd_req is high.
// Latency: dfi_ctrlupd_req and dfi_phyupd_ack are registers (state decode); the acknowledge
//   rises the cycle after quiet_i is seen and falls the cycle after dfi_phyupd_req falls.
// Errors: none detected here. The one counter on a handshake is the request's length (held
//   ctrlupd_min to ctrlupd_max cycles, as the DFI requires of the controller); an ack still high
//   when the request falls keeps the stop, with no timer, until it falls. The handshake timeouts
//   have one detector each, the safety monitor's watchdogs at the pins.
// A PHY request withdrawn before its acknowledge, or run_i falling (a new initialization),
//   ends the update before its handshake.
module elb_refresh_upd
  import elb_pkg::*;
(
    // Clock and reset
    input  logic        clk,
    input  logic        rst_n,
    // Control and programmed values
    input  logic        run_i,               // init done
    input  logic        cnt_clr_i,
    input  logic [23:0] ctrlupd_interval_i,
    input  logic [15:0] ctrlupd_min_i,
    input  logic [15:0] ctrlupd_max_i,
    // Sequencer handshake
    output logic        want_o,
    output logic        phy_o,
    input  logic        go_i,
    output logic        active_o,
    output logic        closing_o,           // waiting for quiet_i
    input  logic        quiet_i,
    // DFI update interface
    output logic        dfi_ctrlupd_req,
    input  logic        dfi_ctrlupd_ack,
    input  logic        dfi_phyupd_req,
    output logic        dfi_phyupd_ack,
    // Counters
    output logic [15:0] ctrlupd_cnt_o,
    output logic [15:0] phyupd_cnt_o
);

  typedef enum logic [2:0] {
    U_IDLE,
    U_CLOSE,
    U_CTRL,
    U_CTRL_END,  // request low, the PHY still acknowledges: stop kept
    U_PHY
  } upd_state_e;

  upd_state_e state_q;
  upd_state_e state_d;
  logic kind_phy_q;
  logic [15:0] win_q;
  logic ctrl_owed_q;
  logic ctrl_done;
  logic phy_done;

  // ------------------------------------------------------------------------------------------
  // Controller-update interval
  // ------------------------------------------------------------------------------------------
  logic [23:0] iv_q;
  logic iv_started_q;
  logic iv_on;

  assign iv_on = run_i && (ctrlupd_interval_i != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iv_q <= '0;
      iv_started_q <= 1'b0;
      ctrl_owed_q <= 1'b0;
    end else if (!iv_on) begin
      iv_started_q <= 1'b0;
      ctrl_owed_q  <= 1'b0;
    end else if (ctrl_done) begin
      iv_started_q <= 1'b0;
      ctrl_owed_q  <= 1'b0;
    end else if (!iv_started_q) begin
      iv_q <= ctrlupd_interval_i - 1'b1;
      iv_started_q <= 1'b1;
    end else if (!ctrl_owed_q) begin
      if (iv_q == '0) begin
        ctrl_owed_q <= 1'b1;
      end else begin
        iv_q <= iv_q - 1'b1;
      end
    end
  end

  assign want_o = (state_q == U_IDLE) && run_i && (dfi_phyupd_req || ctrl_owed_q);
  assign phy_o  = dfi_phyupd_req;

  // ------------------------------------------------------------------------------------------
  // Window state
  // ------------------------------------------------------------------------------------------
  logic win_min;
  logic win_max;

  assign win_min = (win_q >= ctrlupd_min_i);
  assign win_max = (win_q >= ctrlupd_max_i);

  always_comb begin
    state_d = state_q;
    case (state_q)
      U_IDLE: if (go_i) state_d = U_CLOSE;
      U_CLOSE: begin
        if ((kind_phy_q && !dfi_phyupd_req) || !run_i) begin
          state_d = U_IDLE;
        end else if (quiet_i) begin
          state_d = kind_phy_q ? U_PHY : U_CTRL;
        end
      end
      // The request ends at the minimum once the PHY does not acknowledge, at the maximum in
      // any case; an acknowledge still high then holds the stop (not timed: the watchdog's).
      U_CTRL: begin
        if ((win_min && !dfi_ctrlupd_ack) || win_max) begin
          state_d = dfi_ctrlupd_ack ? U_CTRL_END : U_IDLE;
        end
      end
      U_CTRL_END: if (!dfi_ctrlupd_ack) state_d = U_IDLE;
      U_PHY: if (!dfi_phyupd_req) state_d = U_IDLE;
      default: state_d = U_IDLE;
    endcase
  end

  assign ctrl_done = ((state_q == U_CTRL) || (state_q == U_CTRL_END)) && (state_d == U_IDLE);
  assign phy_done  = (state_q == U_PHY) && (state_d == U_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= U_IDLE;
      kind_phy_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == U_IDLE) && go_i) begin
        kind_phy_q <= dfi_phyupd_req;
      end
    end
  end

  // Cycles the controller-update request has been high (1 in its first cycle); nothing is
  // counted during a PHY update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= '0;
    end else if (state_d == U_CTRL) begin
      if ((state_q == state_d) && (win_q != '1)) begin
        win_q <= win_q + 1'b1;
      end else if (state_q != state_d) begin
        win_q <= 16'd1;
      end
    end else begin
      win_q <= '0;
    end
  end

  assign active_o = (state_q != U_IDLE);
  assign closing_o = (state_q == U_CLOSE);
  assign dfi_ctrlupd_req = (state_q == U_CTRL);
  assign dfi_phyupd_ack = (state_q == U_PHY);

  // ------------------------------------------------------------------------------------------
  // Counters (saturating)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrlupd_cnt_o <= '0;
      phyupd_cnt_o  <= '0;
    end else if (cnt_clr_i) begin
      ctrlupd_cnt_o <= '0;
      phyupd_cnt_o  <= '0;
    end else begin
      if (ctrl_done && (ctrlupd_cnt_o != '1)) ctrlupd_cnt_o <= ctrlupd_cnt_o + 1'b1;
      if (phy_done && (phyupd_cnt_o != '1)) phyupd_cnt_o <= phyupd_cnt_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // The request is held while the acknowledge is high, up to the maximum.
  a_ctrlupd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_ctrlupd_req && dfi_ctrlupd_ack && !win_max) |=> dfi_ctrlupd_req)
  else $error("elb_refresh_upd: dfi_ctrlupd_req fell while dfi_ctrlupd_ack was high");
  a_ctrlupd_min :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_ctrlupd_req && !win_min && !win_max) |=> dfi_ctrlupd_req)
  else $error("elb_refresh_upd: dfi_ctrlupd_req shorter than its minimum");
  a_phyupd_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_phyupd_ack |-> $past(dfi_phyupd_req))
  else $error("elb_refresh_upd: dfi_phyupd_ack without dfi_phyupd_req");
  a_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n) go_i |-> want_o)
  else $error("elb_refresh_upd: started without a request");
`endif

endmodule : elb_refresh_upd
