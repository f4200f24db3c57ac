// elb_ecc_wb: write-back capture of corrected data (doc/units/ecc.rst, "Write-back of
// corrected data").
// Function: the corrected line and address of a port or scrub read whose granule is CE are held
//   (one at a time, with RMW_CTRL.WB_EN set), when no write of the granule was issued between
//   the read's column command and the capture (a mirror of the DFI read path's in-flight FIFO
//   with the read addresses, following its issue, completion and flush events). The holder then
//   requests a write slot from the data buffers' internal requester, writes the line into it with
//   every strobe set, and offers the
//   write-back to the transaction scheduler. A write column command to the held address before
//   the slot is granted drops the line; after the grant it marks the write-back stale, and the
//   transaction scheduler retires a stale write-back in its insertion stage (the slot is then
//   freed by the drop).
// Latency: burst completed in t -> fill in t + 3 (the write check spans t + 1 to t + 3);
//   fill in t -> slot request from t + 1 -> data write after the grant -> offer after the
//   data write; each step waits for its handshake.
// Handshakes: slot_req_o level / slot_gnt_i pulse; wd valid/ready; wb valid/ready (valid held,
//   payload stable until ready). lost_o: one-cycle pulse per CE line not written back here.
module elb_ecc_wb #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type rd_fill_t = logic,
    parameter type dram_addr_t = logic,
    parameter type col_issue_t = logic,
    parameter type wd_t = logic,
    localparam int unsigned SLOT_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned PORT_W = elb_pkg::port_w(CFG)
) (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Registers
    input  elb_pkg::elb_csr_t              csr_i,
    // DFI read path events: column commands to the DFI, completed bursts, flush
    input  col_issue_t                     col_issue_i,
    input  logic                           rd_pop_i,
    input  logic                           rd_flush_i,
    // Addresses of the decoder's input and first stage, the decoded granule and its address
    input  logic                           dec_valid_i,
    input  dram_addr_t                     dec_addr_i,
    input  logic                           s1_valid_i,
    input  dram_addr_t                     s1_addr_i,
    input  logic                           fill_valid_i,
    input  rd_fill_t                       fill_i,
    input  dram_addr_t                     fill_addr_i,
    // Write slot of the internal requester and the data write into it
    output logic                           slot_req_o,
    input  logic                           slot_gnt_i,
    input  logic              [SLOT_W-1:0] slot_idx_i,
    output logic                           wd_valid_o,
    output wd_t                            wd_o,
    input  logic                           wd_ready_i,
    // Write-back offer to the transaction scheduler
    output logic                           wb_valid_o,
    output dram_addr_t                     wb_addr_o,
    output logic              [PORT_W-1:0] wb_port_o,
    output logic              [SLOT_W-1:0] wb_slot_o,
    output logic                           wb_stale_o,
    input  logic                           wb_ready_i,
    // Lost write-backs (pulse) and a line held
    output logic                           lost_o,
    output logic                           pend_o
);

  localparam int unsigned IF_DEPTH = 32;  // reads in flight: the DFI read path's FIFO depth
  localparam int unsigned IF_PTR_W = $clog2(IF_DEPTH);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,  // nothing held
    ST_SLOT  = 2'd1,  // line held, slot requested
    ST_DATA  = 2'd2,  // slot granted, line being written into it
    ST_OFFER = 2'd3   // data in the slot, write-back offered to the write pool
  } state_e;

  // ------------------------------------------------------------------------------------------
  // Writes of the granule after the read: a mirror of the DFI read path's in-flight FIFO
  // ------------------------------------------------------------------------------------------
  // Each read issued to the DFI (col_issue_i) enters the mirror with its address in issue
  // order; a write column command marks every entry of its address dirty; the head leaves with
  // the DFI read path's completion (rd_pop_i, also for a discarded burst) and everything with its
  // flush, exactly as the in-flight FIFO does. One address compare per entry against the issued
  // write, in the cycle of the write.
  logic rd_issue;
  logic wr_issue;
  logic [IF_DEPTH-1:0] mv_q;
  logic [IF_DEPTH-1:0] md_q;
  dram_addr_t [IF_DEPTH-1:0] ma_q;
  logic [IF_PTR_W-1:0] mwp_q;
  logic [IF_PTR_W-1:0] mrp_q;
  logic [IF_DEPTH-1:0] wr_match;
  logic clean_pop;
  logic clean1_q;
  logic clean2_q;
  logic clean3_q;
  logic clean_fill;

  assign rd_issue = col_issue_i.valid && ((col_issue_i.cmd == elb_pkg::ELB_CMD_RD)
      || (col_issue_i.cmd == elb_pkg::ELB_CMD_RDA));
  assign wr_issue = col_issue_i.valid && ((col_issue_i.cmd == elb_pkg::ELB_CMD_WR)
      || (col_issue_i.cmd == elb_pkg::ELB_CMD_WRA));

  always_comb begin
    for (int unsigned e = 0; e < IF_DEPTH; e++) begin
      wr_match[e] = wr_issue && mv_q[e] && (ma_q[e] == col_issue_i.req.addr);
    end
  end

  // The completing read is clean when no write of its address was issued after it.
  assign clean_pop = !md_q[mrp_q] && !wr_match[mrp_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_q  <= '0;
      md_q  <= '0;
      mwp_q <= '0;
      mrp_q <= '0;
    end else if (rd_flush_i) begin
      mv_q  <= '0;
      md_q  <= '0;
      mwp_q <= '0;
      mrp_q <= '0;
    end else begin
      md_q <= md_q | wr_match;
      if (rd_pop_i) begin
        mv_q[mrp_q] <= 1'b0;
        mrp_q <= mrp_q + IF_PTR_W'(1);
      end
      if (rd_issue) begin
        mv_q[mwp_q] <= 1'b1;
        md_q[mwp_q] <= 1'b0;
        mwp_q <= mwp_q + IF_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      ma_q[mwp_q] <= col_issue_i.req.addr;
    end
  end

  // The decoded granule of a burst completed in t is the fill of t + 1 + ELB_DEC_LAT = t + 3
  // (DFI output register, two decode stages): a write of its address issued in t + 1 to t + 3
  // also counts, compared with the burst's address where it is in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean1_q <= 1'b0;
      clean2_q <= 1'b0;
      clean3_q <= 1'b0;
    end else begin
      clean1_q <= rd_pop_i && !rd_flush_i && clean_pop;
      clean2_q <= clean1_q && !(wr_issue && (col_issue_i.req.addr == dec_addr_i));
      clean3_q <= clean2_q && !(wr_issue && (col_issue_i.req.addr == s1_addr_i));
    end
  end

  assign clean_fill = clean3_q && !(wr_issue && (col_issue_i.req.addr == fill_addr_i));

  // ------------------------------------------------------------------------------------------
  // Holder
  // ------------------------------------------------------------------------------------------
  state_e state_q;
  dram_addr_t addr_q;
  logic [PORT_W-1:0] port_q;
  logic [SLOT_W-1:0] slot_q;
  logic [elb_pkg::gran_bits(CFG)-1:0] data_q;
  logic stale_q;
  logic ce_fill;
  logic capture;
  logic hit_wr;

  assign ce_fill = fill_valid_i && fill_i.ce && ((fill_i.src == elb_pkg::ELB_SRC_PORT)
      || (fill_i.src == elb_pkg::ELB_SRC_SCRUB));
  assign capture = ce_fill && (state_q == ST_IDLE) && csr_i.rmw.wb_en
      && (csr_i.rmw.wb_quota != '0) && clean_fill;
  assign hit_wr = wr_issue && (col_issue_i.req.addr == addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      stale_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (capture) begin
            state_q <= ST_SLOT;
          end
        end
        ST_SLOT: begin
          if (slot_gnt_i) begin
            state_q <= ST_DATA;
          end else if (hit_wr) begin
            state_q <= ST_IDLE;
          end
        end
        ST_DATA: begin
          if (wd_ready_i) begin
            state_q <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (wb_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
      if (capture) begin
        stale_q <= 1'b0;
      end else if (hit_wr) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      addr_q <= fill_addr_i;
      port_q <= (fill_i.src == elb_pkg::ELB_SRC_PORT) ? fill_i.port : '0;
      data_q <= fill_i.data;
    end
    if ((state_q == ST_SLOT) && slot_gnt_i) begin
      slot_q <= slot_idx_i;
    end
  end

  assign slot_req_o = (state_q == ST_SLOT) && !hit_wr;

  always_comb begin
    wd_o = '0;
    wd_o.slot = slot_q;
    wd_o.strb = '1;
    wd_o.data = data_q;
  end

  assign wd_valid_o = (state_q == ST_DATA);
  assign wb_valid_o = (state_q == ST_OFFER);
  assign wb_addr_o = addr_q;
  // The write-back of a port read belongs to that port (statistics, interference monitor).
  assign wb_port_o = port_q;
  assign wb_slot_o = slot_q;
  // A write of the granule issued up to the cycle of the offer's transfer makes it stale.
  assign wb_stale_o = stale_q || hit_wr;

  // A CE line not written back: holder busy or the read overtaken by a write, or dropped before
  // its slot (with write-back on).
  assign lost_o = (ce_fill && csr_i.rmw.wb_en && (csr_i.rmw.wb_quota != '0) && !capture)
      || ((state_q == ST_SLOT) && !slot_gnt_i && hit_wr);
  assign pend_o = (state_q != ST_IDLE);

  // Register fields other than the write-back's; fill fields of the return buffers.
  logic unused;
  assign unused = ^{csr_i, fill_i, col_issue_i, dec_valid_i, s1_valid_i};

`ifndef SYNTHESIS
  a_pop_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_pop_i && !rd_flush_i) |-> mv_q[mrp_q])
  else $error("elb_ecc_wb: completed burst without a read in the mirror");

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_issue && !rd_flush_i) |-> (!mv_q[mwp_q] || rd_pop_i))
  else $error("elb_ecc_wb: more reads in flight than the mirror holds");

  // The write check's window follows the burst through the decoder's stages.
  a_fill_chain :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid_i |-> ($past(
      s1_valid_i
  ) && $past(
      dec_valid_i, 2
  )))
  else $error("elb_ecc_wb: fill not two cycles after its decoder input");

  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_valid_o && !wd_ready_i) |=> wd_valid_o)
  else $error("elb_ecc_wb: slot write withdrawn");

  a_slot_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) slot_gnt_i |-> slot_req_o)
  else $error("elb_ecc_wb: slot granted without a request");
`endif

endmodule : elb_ecc_wb
