// fv_dbuf_rob: formal harness of the read return buffer elb_dbuf_rob for SymbiYosys
// (elb_dbuf_rob.sby), in a reduced configuration (4 entries, 1-bit AXI IDs, 8-bit granules,
// 4-bit time base). The buffer's reservation credit properties are the properties: the count
// of reservations not yet freed stays within 0..N and equals the reserved entries, a
// reservation takes a free entry and a free returns a reserved one (each credit returned
// exactly once). Data, releases, the time base, the timeout, output ready and parity injection
// are free; the harness assumes reset in the first cycle and the buffer's input rules:
// reservation valid held with a stable ID until ready, data and releases only for reserved
// entries not yet released, and no release of the entry whose data comes released.
module fv_dbuf_rob (
    // Clock, reset
    input logic       clk,
    input logic       rst_n,
    // Time base and timeout
    input logic [3:0] now_i,
    input logic [3:0] timeout_i,
    // Reservation
    input logic       alloc_valid_i,
    input logic       alloc_id_i,
    // Data
    input logic       wr_valid_i,
    input logic [1:0] wr_idx_i,
    input logic       wr_err_i,
    input logic [7:0] wr_data_i,
    input logic       wr_rel_i,
    // Release
    input logic       rel_valid_i,
    input logic [1:0] rel_idx_i,
    input logic       rel_err_i,
    // Output and parity injection
    input logic       out_ready_i,
    input logic       par_inv_arm_i
);
  localparam elb_pkg::elb_cfg_t CFG = '{
      num_ports: 1,
      axi_data_w: 64,
      axi_addr_w: 32,
      axi_id_w: 1,
      num_ranks: 1,
      num_bg: 2,
      banks_per_bg: 4,
      row_w: 16,
      col_w: 10,
      dq_data_w: 1,
      dq_check_w: 8,
      dfi_ratio: 2,
      row_phase: 0,
      col_phase: 1,
      rd_pool: 8,
      wr_pool: 8,
      rob_depth: 4,
      axi_fifo_depth: 8,
      port_txn_depth: 8,
      excl_entries: 2,
      ts_w: 12,
      cnt_w: 32,
      replay_depth: 16,
      mem_type: 0,
      fw_regions: 1,
      rhm_k: 1
  };

  typedef struct packed {
    logic [1:0] idx;
    logic       err;
    logic [7:0] data;
  } rob_out_t;

  logic alloc_ready;
  logic [1:0] alloc_idx;
  logic out_valid;
  rob_out_t out;
  logic gran;
  logic timeout;
  logic perr;
  logic par_inv_done;
  logic first_q = 1'b1;  // formal only: the first cycle of the trace
  logic alloc_stall_q = 1'b0;
  logic alloc_id_q;

  always_ff @(posedge clk) begin
    first_q       <= 1'b0;
    alloc_stall_q <= rst_n && alloc_valid_i && !alloc_ready;
    alloc_id_q    <= alloc_id_i;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (alloc_stall_q) assume (alloc_valid_i && (alloc_id_i == alloc_id_q));
    if (wr_valid_i) assume (u_rob.valid_q[wr_idx_i] && !u_rob.rel_q[wr_idx_i]);
    if (rel_valid_i) begin
      assume (u_rob.valid_q[rel_idx_i] && !u_rob.rel_q[rel_idx_i]);
      assume (!(wr_valid_i && wr_rel_i && (wr_idx_i == rel_idx_i)));
    end
  end

  elb_dbuf_rob #(
      .CFG      (CFG),
      .rob_out_t(rob_out_t),
      .TM_W     (4)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_ready_o (alloc_ready),
      .alloc_idx_o   (alloc_idx),
      .wr_valid_i    (wr_valid_i),
      .wr_idx_i      (wr_idx_i),
      .wr_err_i      (wr_err_i),
      .wr_data_i     (wr_data_i),
      .wr_rel_i      (wr_rel_i),
      .rel_valid_i   (rel_valid_i),
      .rel_idx_i     (rel_idx_i),
      .rel_err_i     (rel_err_i),
      .out_valid_o   (out_valid),
      .out_o         (out),
      .out_ready_i   (out_ready_i),
      .gran_o        (gran),
      .timeout_o     (timeout),
      .perr_o        (perr),
      .par_inv_arm_i (par_inv_arm_i),
      .par_inv_done_o(par_inv_done)
  );

  logic unused_out;
  assign unused_out = ^{alloc_idx, out_valid, out, gran, timeout, perr, par_inv_done};
endmodule : fv_dbuf_rob
