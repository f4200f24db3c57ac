// elb_txn_pool_rd: pool read ports of the transaction scheduler for the granted commands.
//
// Function: reads the entry named by the column grant (col_rd_i) from its pool (read or write by
//   the grant's write bit, index entry) as a sched_req_t: write and entry from the grant; hp,
//   port, buffer index, time stamp, source and address from the entry; more_hits = some other
//   entry of the grant's bank has its row-hit bit set. For the row grant (row_rd_i) it reads the
//   row only (the ACT's), with write and entry from the grant and the other fields 0.
//   For the grouping state it also gives the granted column command's source (port, ID) and the
//   entry's same-source and row-hit bits, and whether another source of its bank is queued.
// Latency: combinational from the grants (registers of the command scheduler) and the entry
//   state: one N:1 select per pool and a 2:1 select per port.
// Handshakes: none. The read is defined whatever the grant's valid says; it names an entry's
//   content only while that entry is valid.
module elb_txn_pool_rd #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type sched_req_t = logic,
    parameter type gnt_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned NB = elb_pkg::num_banks(CFG),
    localparam int unsigned RN = CFG.rd_pool,
    localparam int unsigned WN = CFG.wr_pool,
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG),
    localparam int unsigned ID_W = CFG.axi_id_w,
    localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG),
    localparam int unsigned TS_W = CFG.ts_w
) (
    // Grants in index form (registered in the command scheduler), and their pool reads
    input  gnt_t                                       row_rd_i,
    output sched_req_t                                 row_rd_o,
    input  gnt_t                                       col_rd_i,
    output sched_req_t                                 col_rd_o,
    // Read pool entries
    input  logic              [    RN-1:0]             rd_hp_i,
    input  logic              [    RN-1:0]             rd_hit_i,
    input  logic              [    RN-1:0]             rd_same_now_i,
    input  logic              [    RN-1:0]             rd_gnt_other_i,
    input  logic              [    RN-1:0]             rd_fwd_i,
    input  dram_addr_t        [    RN-1:0]             rd_addr_i,
    input  logic              [    RN-1:0][PORT_W-1:0] rd_port_i,
    input  logic              [    RN-1:0][  ID_W-1:0] rd_id_i,
    input  logic              [    RN-1:0][ BUF_W-1:0] rd_buf_i,
    input  logic              [    RN-1:0][  TS_W-1:0] rd_ts_i,
    input  elb_pkg::elb_src_e [    RN-1:0]             rd_src_i,
    // Write pool entries
    input  logic              [    WN-1:0]             wr_hp_i,
    input  logic              [    WN-1:0]             wr_hit_i,
    input  logic              [    WN-1:0]             wr_same_now_i,
    input  logic              [    WN-1:0]             wr_gnt_other_i,
    input  dram_addr_t        [    WN-1:0]             wr_addr_i,
    input  logic              [    WN-1:0][PORT_W-1:0] wr_port_i,
    input  logic              [    WN-1:0][  ID_W-1:0] wr_id_i,
    input  logic              [    WN-1:0][ BUF_W-1:0] wr_buf_i,
    input  logic              [    WN-1:0][  TS_W-1:0] wr_ts_i,
    input  elb_pkg::elb_src_e [    WN-1:0]             wr_src_i,
    // Queued row hits per bank: at least one, at least two
    input  logic              [    NB-1:0]             hits_ge1_i,
    input  logic              [    NB-1:0]             hits_ge2_i,
    // Granted column command's source and bits, for the grouping state
    output logic              [PORT_W-1:0]             gnt_port_o,
    output logic              [  ID_W-1:0]             gnt_id_o,
    output logic                                       gnt_same_o,
    output logic                                       gnt_hit_o,
    output logic                                       gnt_other_o
);

  localparam int unsigned RD_IW = elb_pkg::idx_w(RN);
  localparam int unsigned WR_IW = elb_pkg::idx_w(WN);
  localparam int unsigned BANK_W = elb_pkg::bank_w(CFG);
  localparam int unsigned ENTRY_W = elb_pkg::entry_w(CFG);

  function automatic sched_req_t pool_read(input logic g_write, input logic [ENTRY_W-1:0] g_entry,
                                           input logic [BANK_W-1:0] g_bank);
    sched_req_t q;
    logic [RD_IW-1:0] ri;
    logic [WR_IW-1:0] wi;
    logic hit;
    ri = RD_IW'(g_entry);
    wi = WR_IW'(g_entry);
    q = '0;
    q.write = g_write;
    q.entry = g_entry;
    if (g_write) begin
      q.src = wr_src_i[wi];
      q.hp = wr_hp_i[wi];
      q.port = wr_port_i[wi];
      q.buf_idx = wr_buf_i[wi];
      q.ts = wr_ts_i[wi];
      q.addr = wr_addr_i[wi];
      hit = wr_hit_i[wi];
    end else begin
      q.src = rd_src_i[ri];
      q.hp = rd_hp_i[ri];
      q.port = rd_port_i[ri];
      q.buf_idx = rd_buf_i[ri];
      q.ts = rd_ts_i[ri];
      q.addr = rd_addr_i[ri];
      hit = rd_hit_i[ri];
    end
    // Another entry of the bank hits the open row.
    q.more_hits = hit ? hits_ge2_i[g_bank] : hits_ge1_i[g_bank];
    return q;
  endfunction

  // The grant's valid and command do not change the read (the command scheduler qualifies it).
  // The row grant needs only the row of the entry (ACT); the other fields are the grant's or 0.
  logic [RD_IW-1:0] row_rd_idx;
  logic [WR_IW-1:0] row_wr_idx;

  assign row_rd_idx = RD_IW'(row_rd_i.entry);
  assign row_wr_idx = WR_IW'(row_rd_i.entry);

  always_comb begin
    row_rd_o = '0;
    row_rd_o.write = row_rd_i.write;
    row_rd_o.entry = row_rd_i.entry;
    row_rd_o.addr.row = row_rd_i.write ? wr_addr_i[row_wr_idx].row : rd_addr_i[row_rd_idx].row;
  end
  assign col_rd_o = pool_read(col_rd_i.write, col_rd_i.entry, col_rd_i.bank);

  // The granted column command's source and bits, for the grouping state.
  logic [RD_IW-1:0] col_rd_idx;
  logic [WR_IW-1:0] col_wr_idx;

  assign col_rd_idx = RD_IW'(col_rd_i.entry);
  assign col_wr_idx = WR_IW'(col_rd_i.entry);

  always_comb begin
    if (col_rd_i.write) begin
      gnt_port_o = wr_port_i[col_wr_idx];
      gnt_id_o = wr_id_i[col_wr_idx];
      gnt_same_o = wr_same_now_i[col_wr_idx];
      gnt_hit_o = wr_hit_i[col_wr_idx];
      gnt_other_o = |wr_gnt_other_i;
    end else begin
      gnt_port_o = rd_port_i[col_rd_idx];
      gnt_id_o = rd_id_i[col_rd_idx];
      gnt_same_o = rd_same_now_i[col_rd_idx];
      gnt_hit_o = rd_hit_i[col_rd_idx];
      gnt_other_o = |(rd_gnt_other_i & ~rd_fwd_i);
    end
  end

  // Grant fields the reads do not use (the command scheduler qualifies valid and command).
  logic unused;
  assign unused = ^{row_rd_i.valid, row_rd_i.cmd, row_rd_i.bank, row_rd_i.vic, col_rd_i.valid,
                    col_rd_i.cmd, col_rd_i.vic};

endmodule : elb_txn_pool_rd
