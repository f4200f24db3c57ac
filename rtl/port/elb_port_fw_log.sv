// elb_port_fw_log: violation log of the address firewall (doc/units/port.rst, "Violation log
// and fault"), one instance for all ports.
// Function: takes the registered violation records of every port (up to one read and one write
//   per port and cycle) in the order port 0 read, port 0 write, port 1 read, ... The first
//   violation after a clear is held in the first record (the earliest in that order of its
//   cycle); the last record takes the latest violation of every cycle with violations; the
//   count adds every violation, saturating. clr_i clears the valid flag and the count; the
//   violations of the clear's cycle are logged after it. A second saturating counter counts
//   register writes refused by a firewall lock (lock_ign_i), cleared only by reset.
// Latency: a record at evt_i in cycle t is in sts_o at t + 1.
// Handshakes: none; inputs are one-cycle events, outputs registered levels.
module elb_port_fw_log #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    localparam int unsigned NP = CFG.num_ports
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Violation records per port, [p][0] read, [p][1] write, each with its valid bit
    input  elb_pkg::elb_fw_evt_t [NP-1:0][1:0] evt_i,
    // Log clear (FW_LOG_STATUS.VALID written 1) and refused register write, one-cycle pulses
    input  logic                               clr_i,
    input  logic                               lock_ign_i,
    // Log status for the register block
    output elb_pkg::elb_fw_sts_t               sts_o
);

  localparam int unsigned NE = 2 * NP;  // event sources, in log order
  localparam int unsigned NW = $clog2(NE + 1);  // violations of one cycle
  localparam int unsigned CW = 32;

  typedef elb_pkg::elb_fw_evt_t evt_t;

  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_port_fw_log: configuration outside the supported bounds");
  end

  // ------------------------------------------------------------------------------------------
  // Events in log order; first (lowest) and last (highest) of the cycle as one-hot selects
  // ------------------------------------------------------------------------------------------
  evt_t [NE-1:0] evt;
  logic [NE-1:0] vld;
  logic [NE-1:0] sel_first;
  logic [NE-1:0] sel_last;

  for (genvar k = 0; k < NE; k++) begin : g_evt
    assign evt[k] = evt_i[k/2][k%2];
    assign vld[k] = evt_i[k/2][k%2].valid;
    if (k == 0) begin : g_lo
      assign sel_first[k] = vld[k];
    end else begin : g_lo_n
      assign sel_first[k] = vld[k] && !(|vld[k-1:0]);
    end
    if (k == NE - 1) begin : g_hi
      assign sel_last[k] = vld[k];
    end else begin : g_hi_n
      assign sel_last[k] = vld[k] && !(|vld[NE-1:k+1]);
    end
  end

  logic any;
  evt_t rec_first;
  evt_t rec_last;
  logic [NW-1:0] num;

  assign any = |vld;

  // AND-OR selects of the records, and the number of violations of the cycle.
  always_comb begin
    rec_first = '0;
    rec_last  = '0;
    num       = '0;
    for (int unsigned k = 0; k < NE; k++) begin
      rec_first = rec_first | (sel_first[k] ? evt[k] : '0);
      rec_last  = rec_last | (sel_last[k] ? evt[k] : '0);
      num       = num + NW'(vld[k]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Log registers
  // ------------------------------------------------------------------------------------------
  logic valid_q;
  evt_t first_q;
  evt_t last_q;
  logic [CW-1:0] cnt_q;
  logic [CW-1:0] lock_cnt_q;
  logic load_first;
  logic [CW-1:0] cnt_base;
  logic [CW:0] cnt_sum;

  assign load_first = any && (!valid_q || clr_i);
  assign cnt_base   = clr_i ? '0 : cnt_q;
  // The carry out of the sum saturates the count at all ones.
  assign cnt_sum    = {1'b0, cnt_base} + (CW + 1)'(num);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= (valid_q && !clr_i) || any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (load_first) begin
      first_q <= rec_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (any) begin
      last_q <= rec_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
    end else if (any || clr_i) begin
      cnt_q <= cnt_sum[CW] ? '1 : cnt_sum[CW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_cnt_q <= '0;
    end else if (lock_ign_i) begin
      lock_cnt_q <= elb_pkg::cnt_step(lock_cnt_q, 1'b1);
    end
  end

  always_comb begin
    sts_o = '0;
    sts_o.valid = valid_q;
    sts_o.first = first_q;
    sts_o.first.valid = valid_q;
    sts_o.last = last_q;
    sts_o.last.valid = valid_q;
    sts_o.cnt = cnt_q;
    sts_o.lock_cnt = lock_cnt_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The first and last selects are one-hot when a violation arrives, empty otherwise.
  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (any -> ($onehot(
      sel_first
  ) && $onehot(
      sel_last
  ))) && (!any -> (sel_first == '0)))
  else $error("elb_port_fw_log: first or last select not one-hot");
  // The first record holds while the log is valid and not cleared.
  a_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_q && !clr_i) |=> $stable(first_q))
  else $error("elb_port_fw_log: first record changed while held");
  // The count never decreases except by a clear, and grows by the violations of the cycle.
  a_cnt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!clr_i && (cnt_q != '1)) |=> (cnt_q >= $past(
      cnt_q
  )))
  else $error("elb_port_fw_log: count decreased without a clear");
  a_cnt_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_q |-> (cnt_q == '0))
  else $error("elb_port_fw_log: count without a logged violation");
`endif

endmodule : elb_port_fw_log
