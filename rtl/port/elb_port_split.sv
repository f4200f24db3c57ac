// elb_port_split: walks an AXI burst granule by granule (one instance for AR, one for AW).
// Function: from an AXI request (ax_t) it offers one granule record (gran_t) per core cycle:
//   granule-aligned system address, ID, QoS, beat map {offs, size, wmask, nbeats}, first/last,
//   exclusive flags, AxLEN[3:0], perr (the request's FIFO entry had a parity error). INCR walks
//   granules upwards inside the 4 KB page; WRAP of
//   2/4/8/16 beats is one granule (wrap inside it) or an INCR walk wrapping at the wrap
//   boundary; WRAP of another length is INCR; FIXED gives one granule per GB beats at most,
//   all beats at the start offset (wmask 0).
//   Exclusive: excl = AxLOCK & excl_en & supported (L in 1/2/4/8/16, FIXED only with L = 1,
//   L * 2**size at most 128 B, start aligned to it); excl_bad = AxLOCK &
//   excl_en & not supported.
// Latency: 0: in IDLE the first granule is formed combinationally from the FIFO head, which is
//   popped in that cycle; a record not taken at once is captured and offered from registers.
// Handshakes: in_ready_o = IDLE (it does not depend on in_valid_i or out_ready_i); out_valid_o /
//   out_o held and stable until out_ready_i. flush_i: the burst ends with the granule offered.
// Reset: IDLE; the burst registers are datapath (no reset).
module elb_port_split #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter type ax_t = logic,
    parameter type gran_t = logic
) (
    // Clock and reset
    input  logic  clk,
    input  logic  rst_n,
    // Register csr.port.excl_en and flush
    input  logic  excl_en_i,
    input  logic  flush_i,
    // AXI request from the channel FIFO
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  ax_t   in_i,
    // The request's FIFO entry has a parity error: every granule carries perr
    input  logic  in_perr_i,
    // Granule records
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output gran_t out_o,
    // No burst in progress
    output logic  idle_o
);

  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned IW = CFG.axi_id_w;
  localparam int unsigned GB = elb_pkg::gran_bytes(CFG);
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned NBW = GOW + 1;  // beat count of one granule, 1..GB
  localparam int unsigned LANE_W = $clog2(CFG.axi_data_w / 8);  // log2 of the bus bytes
  localparam int unsigned PAGE_LOG = 12;  // 4 KB: AXI bursts do not cross it
  localparam int unsigned PG_W = PAGE_LOG - GOW;  // granule index bits inside the page
  localparam int unsigned REM_W = 9;  // beats left, 1..256
  localparam int unsigned EXCL_MAX_LOG = 7;  // exclusive bursts are at most 128 bytes

  // Burst encodings (AxBURST)
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // Walk kinds
  typedef enum logic [1:0] {
    KIND_INCR = 2'd0,  // INCR, reserved burst code, WRAP of an illegal length
    KIND_WRAP_IN = 2'd1,  // WRAP inside one granule
    KIND_WRAP_WALK = 2'd2,  // WRAP larger than a granule: INCR walk wrapping at the boundary
    KIND_FIXED = 2'd3
  } kind_e;

  // ------------------------------------------------------------------------------------------
  // Decode of the FIFO head (first granule of a burst)
  // ------------------------------------------------------------------------------------------
  logic [2:0] h_size;  // clamped to the bus width
  logic h_wrap_len;  // WRAP length 2, 4, 8 or 16
  logic [2:0] h_len_log;  // log2(AxLEN + 1) for lengths 1, 2, 4, 8, 16
  logic h_len_pow2;
  logic [3:0] h_tot_log;  // log2 of the burst's bytes (power-of-two lengths)
  kind_e h_kind;
  logic [GOW-1:0] h_wmask;
  logic [PG_W-1:0] h_cmask;  // granule-index bits that advance (wrap boundary)
  logic h_excl_ok;
  logic h_excl;
  logic h_excl_bad;

  always_comb begin
    h_size = (in_i.size > 3'(LANE_W)) ? 3'(LANE_W) : in_i.size;
    h_len_pow2 = 1'b1;
    h_len_log = 3'd0;
    case (in_i.len)
      8'd0: h_len_log = 3'd0;
      8'd1: h_len_log = 3'd1;
      8'd3: h_len_log = 3'd2;
      8'd7: h_len_log = 3'd3;
      8'd15: h_len_log = 3'd4;
      default: h_len_pow2 = 1'b0;
    endcase
    h_wrap_len = h_len_pow2 && (in_i.len != 8'd0);
    h_tot_log  = 4'(h_len_log) + 4'(h_size);
    if (in_i.burst == BURST_FIXED) begin
      h_kind = KIND_FIXED;
    end else if ((in_i.burst == BURST_WRAP) && h_wrap_len) begin
      h_kind = (h_tot_log <= 4'(GOW)) ? KIND_WRAP_IN : KIND_WRAP_WALK;
    end else begin
      h_kind = KIND_INCR;
    end
  end

  // Wrap masks: the wrap size minus 1, in offset bits and in granule-index bits.
  logic [PAGE_LOG-1:0] h_wrap_bytes_m1;

  assign h_wrap_bytes_m1 = (PAGE_LOG'(1) << h_tot_log) - PAGE_LOG'(1);

  always_comb begin
    case (h_kind)
      KIND_FIXED: begin
        h_wmask = '0;
        h_cmask = '0;
      end
      KIND_WRAP_IN: begin
        h_wmask = h_wrap_bytes_m1[GOW-1:0];
        h_cmask = '0;
      end
      KIND_WRAP_WALK: begin
        h_wmask = '1;
        h_cmask = h_wrap_bytes_m1[PAGE_LOG-1:GOW];
      end
      default: begin
        h_wmask = '1;
        h_cmask = '1;
      end
    endcase
  end

  // Exclusive support (the AXI exclusive-access rules): power-of-two length up to 16, FIXED
  // only single, at most 128 B, start aligned to the total; the size must be legal for the bus.
  // A burst above one granule covers whole granules (at most 128 B / granule).
  logic [EXCL_MAX_LOG-1:0] h_tot_mask;

  assign h_tot_mask = (EXCL_MAX_LOG'(1) << h_tot_log) - EXCL_MAX_LOG'(1);

  always_comb begin
    h_excl_ok = h_len_pow2 && (h_tot_log <= 4'(EXCL_MAX_LOG)) && (in_i.size <= 3'(LANE_W));
    if ((in_i.burst == BURST_FIXED) && (in_i.len != 8'd0)) begin
      h_excl_ok = 1'b0;
    end
    if ((in_i.addr[EXCL_MAX_LOG-1:0] & h_tot_mask) != '0) begin
      h_excl_ok = 1'b0;
    end
    h_excl = in_i.lock && excl_en_i && h_excl_ok;
    h_excl_bad = in_i.lock && excl_en_i && !h_excl_ok;
  end

  // ------------------------------------------------------------------------------------------
  // Burst state: attributes and position
  // ------------------------------------------------------------------------------------------
  logic busy_q;
  logic [IW-1:0] id_q;
  logic [3:0] qos_q;
  logic [3:0] len4_q;
  logic [2:0] size_q;
  kind_e kind_q;
  logic [GOW-1:0] wmask_q;
  logic [PG_W-1:0] cmask_q;
  logic excl_q;
  logic excl_bad_q;
  logic perr_q;
  logic [AW-1:GOW] gaddr_q;  // granule address of the offered granule
  logic [GOW-1:0] offs_q;
  logic [REM_W-1:0] rem_q;
  logic first_q;

  // Selected source: head (IDLE) or registers (BUSY).
  logic [2:0] c_size;
  kind_e c_kind;
  logic [GOW-1:0] c_wmask;
  logic [PG_W-1:0] c_cmask;
  logic [AW-1:GOW] c_gaddr;
  logic [GOW-1:0] c_offs;
  logic [REM_W-1:0] c_rem;
  logic c_first;

  always_comb begin
    if (busy_q) begin
      c_size  = size_q;
      c_kind  = kind_q;
      c_wmask = wmask_q;
      c_cmask = cmask_q;
      c_gaddr = gaddr_q;
      c_offs  = offs_q;
      c_rem   = rem_q;
      c_first = first_q;
    end else begin
      c_size  = h_size;
      c_kind  = h_kind;
      c_wmask = h_wmask;
      c_cmask = h_cmask;
      c_gaddr = in_i.addr[AW-1:GOW];
      c_offs  = in_i.addr[GOW-1:0];
      c_rem   = REM_W'(in_i.len) + REM_W'(1);
      c_first = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Granule of the current position
  // ------------------------------------------------------------------------------------------
  logic [GOW-1:0] c_size_mask;
  logic [GOW-1:0] c_offs_aligned;  // offset aligned down to the beat size
  logic [NBW-1:0] c_to_end;  // beats from the (size-aligned) offset to the granule end
  logic [NBW-1:0] c_nbeats;
  logic c_last;

  assign c_size_mask = (GOW'(1) << c_size) - GOW'(1);
  assign c_offs_aligned = c_offs & ~c_size_mask;
  assign c_to_end = (NBW'(GB) - NBW'(c_offs_aligned)) >> c_size;

  always_comb begin
    case (c_kind)
      // FIXED: all beats at one address, up to a granule's worth of beats per record.
      KIND_FIXED: c_nbeats = (c_rem < REM_W'(GB)) ? NBW'(c_rem) : NBW'(GB);
      KIND_WRAP_IN: c_nbeats = NBW'(c_rem);  // 16 beats at most, all in this granule
      default: c_nbeats = (c_rem < REM_W'(c_to_end)) ? NBW'(c_rem) : c_to_end;
    endcase
  end

  assign c_last = (c_rem == REM_W'(c_nbeats));

  always_comb begin
    out_o = '0;
    out_o.addr = {c_gaddr, {GOW{1'b0}}};
    out_o.pl.id = busy_q ? id_q : in_i.id;
    out_o.pl.qos = busy_q ? qos_q : in_i.qos;
    out_o.pl.bmap.offs = c_offs;
    out_o.pl.bmap.size = c_size;
    out_o.pl.bmap.wmask = c_wmask;
    out_o.pl.bmap.nbeats = c_nbeats;
    out_o.pl.first = c_first;
    out_o.pl.last = c_last;
    out_o.pl.excl = busy_q ? excl_q : h_excl;
    out_o.pl.excl_bad = busy_q ? excl_bad_q : h_excl_bad;
    out_o.pl.len4 = busy_q ? len4_q : in_i.len[3:0];
    out_o.pl.perr = busy_q ? perr_q : in_perr_i;
  end

  assign out_valid_o = busy_q || in_valid_i;
  assign in_ready_o = !busy_q;
  assign idle_o = !busy_q;

  // ------------------------------------------------------------------------------------------
  // Next position: the granule address advances inside the 4 KB page, wrapping at the WRAP
  // boundary (c_cmask); FIXED keeps it. Later granules start at offset 0 (FIXED keeps it).
  // ------------------------------------------------------------------------------------------
  logic [ PG_W-1:0] c_pg;
  logic [ PG_W-1:0] n_pg;
  logic [ AW-1:GOW] n_gaddr;
  logic [  GOW-1:0] n_offs;
  logic [REM_W-1:0] n_rem;

  assign c_pg   = c_gaddr[PAGE_LOG-1:GOW];
  assign n_pg   = (c_pg & ~c_cmask) | ((c_pg + PG_W'(1)) & c_cmask);
  assign n_offs = (c_kind == KIND_FIXED) ? c_offs : '0;
  assign n_rem  = c_rem - REM_W'(c_nbeats);

  always_comb begin
    n_gaddr = c_gaddr;
    n_gaddr[PAGE_LOG-1:GOW] = n_pg;
  end

  logic out_fire;
  logic capture;  // a new burst enters the registers

  assign out_fire = out_valid_o && out_ready_i;
  assign capture  = !busy_q && in_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (out_fire) begin
      busy_q <= !c_last && !flush_i;
    end else if (capture) begin
      busy_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      id_q <= in_i.id;
      qos_q <= in_i.qos;
      len4_q <= in_i.len[3:0];
      size_q <= h_size;
      kind_q <= h_kind;
      wmask_q <= h_wmask;
      cmask_q <= h_cmask;
      excl_q <= h_excl;
      excl_bad_q <= h_excl_bad;
      perr_q <= in_perr_i;
    end
  end

  // Position: the next granule after a transfer, or the first one when it was not taken.
  always_ff @(posedge clk) begin
    if (out_fire) begin
      gaddr_q <= n_gaddr;
      offs_q  <= n_offs;
      rem_q   <= n_rem;
      first_q <= 1'b0;
    end else if (capture) begin
      gaddr_q <= c_gaddr;
      offs_q  <= c_offs;
      rem_q   <= c_rem;
      first_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Output handshake: a record once offered stays offered and stable until taken.
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid_o && !out_ready_i) |=> out_valid_o)
  else $error("elb_port_split: granule record withdrawn");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid_o && !out_ready_i) |=> $stable(
      out_o
  ))
  else $error("elb_port_split: granule record changed while offered");
  // Beat count of a granule: at least 1, at most the beats left.
  a_nbeats_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o |-> ((c_nbeats != '0) && (REM_W'(c_nbeats) <= c_rem)))
  else $error("elb_port_split: granule beat count out of range");
  // The head is popped only in IDLE.
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid_i && in_ready_o) |-> !busy_q)
  else $error("elb_port_split: FIFO popped during a burst");
`endif

endmodule : elb_port_split
