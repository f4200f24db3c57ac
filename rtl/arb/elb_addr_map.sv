// elb_addr_map: maps a system byte address to the DRAM granule address of Elbe-DDRC.
// Function: each DRAM address bit (rank, bank group, bank, row, granule column) is the system
//   address bit chosen by its csr.map.*_sel field (a 64:1 select; selects at or above
//   CFG.axi_addr_w read 0). A bank-group or bank bit whose *_xor_en is set is XORed with the
//   mapped row bit chosen by *_xor_row (a row bit at or above CFG.row_w reads 0). An address at
//   or above csr.map.capacity_mb MiB is flagged with out_decerr_o; its DRAM address is still
//   formed but must not be used. The payload passes through unchanged.
// Latency: one registered stage; out_* show the result the cycle after the input transfer.
// Handshakes: valid/ready on both sides. in_ready_o = !out_valid_o | out_ready_i (no skid
//   buffer: the ready path is combinational from out_ready_i). out_* hold while
//   out_valid_o & !out_ready_i.
// Registers: csr.map is read in the cycle of the input transfer; software changes it only
//   while no request is in flight (quiesced channel).
module elb_addr_map #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type dram_addr_t = logic,
    parameter type payload_t = logic
) (
    // Clock and reset
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Register outputs (csr.map)
    input  elb_pkg::elb_csr_t                      csr_i,
    // Input: system byte address and payload
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  logic              [CFG.axi_addr_w-1:0] in_addr_i,
    input  payload_t                               in_payload_i,
    // Output: DRAM granule address, decode error and payload
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output dram_addr_t                             out_addr_o,
    output logic                                   out_decerr_o,
    output payload_t                               out_payload_o
);

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned RANK_W = elb_pkg::rank_w(CFG);
  localparam int unsigned BG_W = elb_pkg::bg_w(CFG);
  localparam int unsigned BA_W = elb_pkg::ba_w(CFG);
  localparam int unsigned ROW_W = CFG.row_w;
  localparam int unsigned GCOL_W = elb_pkg::gcol_w(CFG);
  localparam int unsigned SEL_RANGE = 1 << elb_pkg::ELB_ADDR_SEL_W;  // 64 selectable bits
  localparam int unsigned XOR_RANGE = 32;  // 5-bit row-bit index
  localparam int unsigned MIB_SHIFT = 20;  // 1 MiB = 2**20 bytes
  localparam int unsigned MIB_W = SEL_RANGE - MIB_SHIFT;  // MiB index of an address
  localparam int unsigned CAP_W = 16;  // csr.map.capacity_mb

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_addr_map: configuration outside the supported bounds");
  end
  if ($bits(dram_addr_t) != RANK_W + BG_W + BA_W + ROW_W + GCOL_W) begin : g_chk_addr_t
    $error("elb_addr_map: dram_addr_t does not match the configuration");
  end
  if ((CFG.num_ranks > 2) || (BG_W > elb_pkg::ELB_MAX_BG_W) || (BA_W > elb_pkg::ELB_MAX_BA_W))
  begin : g_chk_fields
    $error("elb_addr_map: more rank, bank-group or bank bits than the register layout holds");
  end
  if (AW > SEL_RANGE) begin : g_chk_aw
    $error("elb_addr_map: address wider than the select range");
  end

  // ------------------------------------------------------------------------------------------
  // Bit selection (combinational, ahead of the output register)
  // ------------------------------------------------------------------------------------------
  typedef logic [SEL_RANGE-1:0] sel_vec_t;
  typedef logic [XOR_RANGE-1:0] row_vec_t;

  sel_vec_t addr_ext;    // system address, zero above AW
  row_vec_t row_ext;     // mapped row, zero above ROW_W
  dram_addr_t map_addr;  // mapped DRAM address
  logic map_decerr;

  assign addr_ext = sel_vec_t'(in_addr_i);

  // Row and granule column: plain selects.
  always_comb begin
    row_ext = '0;
    for (int unsigned i = 0; i < ROW_W; i++) begin
      row_ext[i] = addr_ext[csr_i.map.row_sel[i]];
    end
  end

  always_comb begin
    map_addr = '0;
    map_addr.row = row_ext[ROW_W-1:0];
    for (int unsigned i = 0; i < GCOL_W; i++) begin
      map_addr.col[i] = addr_ext[csr_i.map.col_sel[i]];
    end
    // Rank: one select bit (two ranks at most); a single-rank configuration is rank 0.
    if (CFG.num_ranks > 1) begin
      map_addr.rank = RANK_W'(addr_ext[csr_i.map.rank_sel]);
    end
    // Bank group and bank, each optionally XORed with a mapped row bit (bank hashing).
    for (int unsigned i = 0; i < BG_W; i++) begin
      map_addr.bg[i] = addr_ext[csr_i.map.bg_sel[i]]
                     ^ (csr_i.map.bg_xor_en[i] & row_ext[csr_i.map.bg_xor_row[i]]);
    end
    for (int unsigned i = 0; i < BA_W; i++) begin
      map_addr.ba[i] = addr_ext[csr_i.map.ba_sel[i]]
                     ^ (csr_i.map.ba_xor_en[i] & row_ext[csr_i.map.ba_xor_row[i]]);
    end
  end

  // Decode error: address >= capacity_mb * 2**20, compared on the MiB index.
  assign map_decerr = (addr_ext[SEL_RANGE-1:MIB_SHIFT]
                       >= {{(MIB_W - CAP_W) {1'b0}}, csr_i.map.capacity_mb});

  // ------------------------------------------------------------------------------------------
  // Output register
  // ------------------------------------------------------------------------------------------
  logic in_fire;
  logic out_valid_q;
  dram_addr_t out_addr_q;
  logic out_decerr_q;
  payload_t out_payload_q;

  assign in_ready_o = !out_valid_q || out_ready_i;
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      out_valid_q <= in_valid_i;
    end
  end

  // Datapath: loaded on an input transfer, no reset.
  always_ff @(posedge clk) begin
    if (in_fire) begin
      out_addr_q <= map_addr;
      out_decerr_q <= map_decerr;
      out_payload_q <= in_payload_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_addr_o = out_addr_q;
  assign out_decerr_o = out_decerr_q;
  assign out_payload_o = out_payload_q;

  // Register fields outside csr.map are not used here.
  logic unused_csr;
  assign unused_csr = ^{csr_i.tm, csr_i.dfi, csr_i.port, csr_i.sched, csr_i.init, csr_i.maint,
                        csr_i.pwr, csr_i.qos, csr_i.safety, csr_i.cnt, csr_i.train, csr_i.rmw,
                        csr_i.scrub,
                        csr_i.fault_inject};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic out_stall;
  logic in_stall;
  assign out_stall = out_valid_o && !out_ready_i;
  assign in_stall  = in_valid_i && !in_ready_o;

  // Output handshake: valid held and payload stable until ready.
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid_o)
  else $error("elb_addr_map: out_valid_o dropped before out_ready_i");
  a_out_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_addr_o))
  else $error("elb_addr_map: out_addr_o changed while stalled");
  a_out_decerr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_decerr_o))
  else $error("elb_addr_map: out_decerr_o changed while stalled");
  a_out_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_payload_o))
  else $error("elb_addr_map: out_payload_o changed while stalled");
  // Input handshake (upstream rule): valid held and address stable until ready.
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> in_valid_i)
  else $error("elb_addr_map: in_valid_i dropped while stalled");
  a_in_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_stall |=> $stable(in_addr_i))
  else $error("elb_addr_map: in_addr_i changed while stalled");
  // Pipeline register: a stalled output accepts nothing.
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |-> !in_ready_o)
  else $error("elb_addr_map: input accepted over a stalled output");
`endif

endmodule : elb_addr_map
