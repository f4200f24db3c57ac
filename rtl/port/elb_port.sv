// elb_port: port front end of Elbe-DDRC, one per AXI4 port (doc/units/port.rst).
// Function: AXI4 slave in its own aclk domain; AW, W, AR cross into core_clk and B, R back
//   through async FIFOs (W and R two beats per entry). Bursts (INCR, WRAP, FIXED, 1..256
//   beats, any size) are split into granule requests with beat maps, mapped to DRAM addresses
//   by elb_addr_map, given their data space (write-data slot before W beats are placed,
//   return-buffer entry before the read request leaves) and offered to the port arbiter. R is
//   rebuilt from returned granules in per-ID order, B posted in AW order once every granule of
//   the burst is in the pool. Decode errors and firewall denials (elb_port_fw beside each
//   address map) are answered here (SLVERR, no DRAM access); exclusive accesses use the
//   port's monitor.
// Latency: AR handshake -> rd_req_valid_o: AR FIFO (2-3 core edges) + address map (1);
//   rob_out -> R FIFO written at the next edge, RVALID 2-3 aclk edges later.
// Handshakes: valid/ready everywhere; see the unit specification for the combinational paths,
//   the exclusive-write withdrawal and the write lock of a multi-granule exclusive write.
// Reset: rst_n (core) and aresetn (aclk) each reset the port; after an aresetn alone the core
//   side drains the bursts accepted before it while the AXI side is held in reset.
`include "elb_typedefs.svh"

module elb_port #(
    parameter elb_pkg::elb_cfg_t CFG = elb_pkg::ELB_CFG_VISION_MAIN,
    parameter int unsigned PORT_IDX = 0,
    parameter type req_t = logic,
    parameter type wd_t = logic,
    parameter type rob_out_t = logic,
    parameter type dram_addr_t = logic,
    localparam int unsigned AW = CFG.axi_addr_w,
    localparam int unsigned DW = CFG.axi_data_w,
    localparam int unsigned IW = CFG.axi_id_w,
    localparam int unsigned SW = CFG.axi_data_w / 8,
    localparam int unsigned WS_W = elb_pkg::wslot_w(CFG),
    localparam int unsigned ROB_W = elb_pkg::rob_idx_w(CFG),
    localparam int unsigned ARC_W = $clog2(CFG.axi_fifo_depth) + 1,
    localparam int unsigned SBW = elb_pkg::stat_bytes_w(CFG)
) (
    // AXI4 slave, aclk domain
    input  logic                             aclk,
    input  logic                             aresetn,
    input  logic                 [   IW-1:0] s_axi_awid,
    input  logic                 [   AW-1:0] s_axi_awaddr,
    input  logic                 [      7:0] s_axi_awlen,
    input  logic                 [      2:0] s_axi_awsize,
    input  logic                 [      1:0] s_axi_awburst,
    input  logic                             s_axi_awlock,
    input  logic                 [      3:0] s_axi_awcache,
    input  logic                 [      2:0] s_axi_awprot,
    input  logic                 [      3:0] s_axi_awqos,
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  logic                 [   DW-1:0] s_axi_wdata,
    input  logic                 [   SW-1:0] s_axi_wstrb,
    input  logic                             s_axi_wlast,
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    output logic                 [   IW-1:0] s_axi_bid,
    output logic                 [      1:0] s_axi_bresp,
    output logic                             s_axi_bvalid,
    input  logic                             s_axi_bready,
    input  logic                 [   IW-1:0] s_axi_arid,
    input  logic                 [   AW-1:0] s_axi_araddr,
    input  logic                 [      7:0] s_axi_arlen,
    input  logic                 [      2:0] s_axi_arsize,
    input  logic                 [      1:0] s_axi_arburst,
    input  logic                             s_axi_arlock,
    input  logic                 [      3:0] s_axi_arcache,
    input  logic                 [      2:0] s_axi_arprot,
    input  logic                 [      3:0] s_axi_arqos,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    output logic                 [   IW-1:0] s_axi_rid,
    output logic                 [   DW-1:0] s_axi_rdata,
    output logic                 [      1:0] s_axi_rresp,
    output logic                             s_axi_rlast,
    output logic                             s_axi_rvalid,
    input  logic                             s_axi_rready,
    // Core clock, reset, scan and registers
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             test_mode_i,
    input  elb_pkg::elb_csr_t                csr_i,
    // Address firewall region table (register block)
    input  elb_pkg::elb_fw_cfg_t             fw_i,
    // Requests to the port arbiter
    output logic                             rd_req_valid_o,
    output req_t                             rd_req_o,
    input  logic                             rd_req_ready_i,
    output logic                             wr_req_valid_o,
    output req_t                             wr_req_o,
    input  logic                             wr_req_ready_i,
    // Multi-granule exclusive write in progress (registered): grant this port's writes only
    output logic                             wr_lock_o,
    // Write-data slots and SRAM write (elb_dbuf)
    output logic                             wslot_req_o,
    input  logic                             wslot_gnt_i,
    input  logic                 [ WS_W-1:0] wslot_idx_i,
    output logic                             wslot_free_valid_o,
    output logic                 [ WS_W-1:0] wslot_free_idx_o,
    output logic                             wd_valid_o,
    output wd_t                              wd_o,
    input  logic                             wd_ready_i,
    // Return buffer (elb_dbuf)
    output logic                             rob_alloc_valid_o,
    output logic                 [   IW-1:0] rob_alloc_id_o,
    input  logic                             rob_alloc_ready_i,
    input  logic                 [ROB_W-1:0] rob_alloc_idx_i,
    input  logic                             rob_out_valid_i,
    input  rob_out_t                         rob_out_i,
    output logic                             rob_out_ready_o,
    // Exclusive snoop: writes inserted into the write pool
    input  logic                             snoop_valid_i,
    input  dram_addr_t                       snoop_addr_i,
    // Fault: one pulse per burst with a decode error
    output logic                             flt_decerr_o,
    // Firewall: a violation in this cycle (fault source); violation records, [0] read, [1]
    // write, registered
    output logic                             flt_fw_o,
    output elb_pkg::elb_fw_evt_t [      1:0] fw_evt_o,
    // Quiesce: hold AW and AR acceptance; idle (hold in effect, every burst answered), activity
    input  logic                             accept_hold_i,
    output logic                             port_idle_o,
    output logic                             port_busy_o,
    // Parity error of an AXI async FIFO entry (core_clk, one-cycle pulse); parity injection
    // armed per FIFO (elb_pkg::elb_afifo_e) and made
    output logic                             flt_perr_o,
    input  logic                 [      4:0] afifo_inv_arm_i,
    output logic                             afifo_inv_done_o,
    // Statistics events, one cycle each (doc/units/port.rst, "Interfaces"): AR arrivals in
    // core_clk, flush, first read granule reserved / decode error, granule to the arbiter and its
    // AXI bytes
    output logic                 [ARC_W-1:0] st_ar_o,
    output logic                             st_flush_o,
    output logic                             st_alloc_first_o,
    output logic                             st_derr_first_o,
    output logic                             st_rd_o,
    output logic                             st_wr_o,
    output logic                 [  SBW-1:0] st_rd_bytes_o,
    output logic                 [  SBW-1:0] st_wr_bytes_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and internal records
  // ------------------------------------------------------------------------------------------
  localparam int unsigned GB = elb_pkg::gran_bytes(CFG);
  localparam int unsigned GOW = elb_pkg::gran_off_w(CFG);
  localparam int unsigned GBITS = elb_pkg::gran_bits(CFG);
  localparam int unsigned NBW = GOW + 1;
  localparam int unsigned PORT_W = elb_pkg::port_w(CFG);
  localparam int unsigned BUF_W = elb_pkg::buf_idx_w(CFG);
  localparam int unsigned FRW = elb_pkg::ELB_FW_REGION_W;
  localparam int unsigned DRAM_W = elb_pkg::rank_w(
      CFG
  ) + elb_pkg::bg_w(
      CFG
  ) + elb_pkg::ba_w(
      CFG
  ) + CFG.row_w + elb_pkg::gcol_w(
      CFG
  );

  // AXI address request (AW, AR): as split, and as carried by the async FIFO (with AxPROT,
  // which goes beside the split)
  typedef struct packed {
    logic [IW-1:0] id;
    logic [AW-1:0] addr;
    logic [7:0]    len;
    logic [2:0]    size;
    logic [1:0]    burst;
    logic          lock;
    logic [3:0]    qos;
  } ax_t;

  typedef struct packed {
    logic [IW-1:0] id;
    logic [AW-1:0] addr;
    logic [7:0]    len;
    logic [2:0]    size;
    logic [1:0]    burst;
    logic          lock;
    logic [2:0]    prot;
    logic [3:0]    qos;
  } axf_t;

  // Beat map of one granule
  typedef struct packed {
    logic [GOW-1:0] offs;    // byte offset of the first beat
    logic [2:0]     size;    // AxSIZE
    logic [GOW-1:0] wmask;   // offset bits that advance per beat
    logic [NBW-1:0] nbeats;  // beats of the burst in this granule
  } bmap_t;

  // Granule record without its address
  typedef struct packed {
    logic [IW-1:0] id;
    logic [3:0]    qos;
    bmap_t         bmap;
    logic          first;     // first granule of the burst
    logic          last;      // last granule of the burst
    logic          excl;      // supported exclusive access
    logic          excl_bad;  // exclusive access requested but not supported
    logic [3:0]    len4;      // AxLEN[3:0], for the exclusive match
    logic          perr;      // the AW or AR FIFO entry had a parity error: a decode error
    logic [2:0]    prot;      // AxPROT of the burst (firewall)
  } gpl_t;

  typedef struct packed {
    logic [AW-1:0] addr;  // granule-aligned system address
    gpl_t          pl;
  } gran_t;

  // Write granule with its slot, before and after its data is complete
  typedef struct packed {
    gran_t           g;
    logic [WS_W-1:0] slot;
  } wdesc_t;

  typedef struct packed {
    gpl_t            g;
    logic [WS_W-1:0] slot;
    logic            full;  // every strobe of the granule set
    logic            drop;  // not to be written (unsupported exclusive write, flush)
    logic            werr;  // a W FIFO entry of the granule had a parity error (poisoned)
  } wpl_t;

  typedef struct packed {
    logic [AW-1:0] addr;
    wpl_t          pl;
  } wrec_t;

  // Firewall verdict, registered in the address map's output register with the granule
  typedef struct packed {
    logic           deny;    // denied (ignored under a decode error or a parity error)
    logic [FRW-1:0] region;  // deciding region
    logic [AW-1:0]  saddr;   // system byte address of the granule's first beat, for the log
  } fwres_t;

  // Address map payloads: the granule's record and its firewall verdict
  typedef struct packed {
    fwres_t fw;
    gpl_t   g;
  } rmpl_t;

  typedef struct packed {
    fwres_t fw;
    wpl_t   w;
  } wmpl_t;

  // Async FIFO entries
  typedef struct packed {
    logic [DW-1:0] data;
    logic [SW-1:0] strb;
  } wbeat_t;

  typedef struct packed {
    logic   two;   // beat 1 is present
    logic   last;  // WLAST of the entry's final beat
    wbeat_t b1;
    wbeat_t b0;
  } wpair_t;

  typedef struct packed {
    logic [IW-1:0] id;
    logic          two;   // beat 1 is present
    logic          last;  // RLAST on the entry's final beat
    logic [1:0]    resp;
    logic [DW-1:0] d1;
    logic [DW-1:0] d0;
  } rpair_t;

  typedef struct packed {
    logic [IW-1:0] id;
    logic [1:0]    resp;
  } b_t;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!elb_pkg::elb_cfg_ok(CFG)) begin : g_chk_cfg
    $error("elb_port: configuration outside the supported bounds");
  end
  if (elb_pkg::axi_beats_per_gran(CFG) < 2) begin : g_chk_bpg
    $error("elb_port: the AXI bus must be narrower than a granule");
  end
  localparam int unsigned SB_MAX = elb_pkg::stat_bytes_max(CFG);
  if ((SBW > elb_pkg::ELB_STAT_BYTES_W) || ((1 << SBW) <= SB_MAX)) begin : g_chk_stat_bytes
    $error("elb_port: granule byte count does not fit the statistics events");
  end
  if (PORT_IDX >= CFG.num_ports) begin : g_chk_idx
    $error("elb_port: PORT_IDX %0d outside the configured ports", PORT_IDX);
  end
  if (CFG.axi_fifo_depth < 8) begin : g_chk_fifo
    $error("elb_port: axi_fifo_depth below 8 limits the rate through the async FIFOs");
  end
  if (CFG.excl_entries < 1) begin : g_chk_excl
    $error("elb_port: at least one exclusive reservation is needed");
  end
  if ($bits(dram_addr_t) != DRAM_W) begin : g_chk_dram_addr_t
    $error("elb_port: dram_addr_t does not match the configuration");
  end
  if ($bits(wd_t) != WS_W + 1 + GB + GBITS) begin : g_chk_wd_t
    $error("elb_port: wd_t does not match the configuration");
  end
  if ($bits(rob_out_t) != ROB_W + 1 + GBITS) begin : g_chk_rob_out_t
    $error("elb_port: rob_out_t does not match the configuration");
  end
  if ($bits(req_t) != PORT_W + IW + elb_pkg::ELB_QOS_W + 2 + DRAM_W + BUF_W + 2) begin : g_chk_req_t
    $error("elb_port: req_t does not match the configuration");
  end

  // AxCACHE has no use in this controller.
  logic unused_axi;
  assign unused_axi = ^{s_axi_awcache, s_axi_arcache};

  // ------------------------------------------------------------------------------------------
  // Clock-domain crossing, reset and flush
  // ------------------------------------------------------------------------------------------
  logic flush;
  logic drained;
  logic aw_valid;
  logic aw_ready;
  axf_t aw_f;
  ax_t aw;
  logic ar_valid;
  logic ar_ready;
  axf_t ar_f;
  ax_t ar;
  logic aw_perr;
  logic ar_perr;
  logic w_perr;
  logic w_valid;
  logic w_ready;
  wpair_t w;
  logic b_valid;
  logic b_ready;
  b_t b;
  logic r_valid;
  logic r_ready;
  rpair_t r;

  elb_port_cdc #(
      .CFG    (CFG),
      .ax_t   (axf_t),
      .wpair_t(wpair_t),
      .rpair_t(rpair_t),
      .b_t    (b_t)
  ) u_cdc (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .clk          (clk),
      .rst_n        (rst_n),
      .test_mode_i  (test_mode_i),
      .port_en_i    (csr_i.port.port_en[PORT_IDX]),
      .accept_hold_i(accept_hold_i),
      .port_idle_o  (port_idle_o),
      .port_busy_o  (port_busy_o),
      .flush_o      (flush),
      .drained_i    (drained),
      .aw_valid_o   (aw_valid),
      .aw_o         (aw_f),
      .aw_ready_i   (aw_ready),
      .ar_valid_o   (ar_valid),
      .ar_o         (ar_f),
      .ar_ready_i   (ar_ready),
      .w_valid_o    (w_valid),
      .w_o          (w),
      .w_ready_i    (w_ready),
      .b_valid_i    (b_valid),
      .b_i          (b),
      .b_ready_o    (b_ready),
      .r_valid_i    (r_valid),
      .r_i          (r),
      .r_ready_o    (r_ready),
      .aw_perr_o    (aw_perr),
      .ar_perr_o    (ar_perr),
      .w_perr_o     (w_perr),
      .perr_o       (flt_perr_o),
      .inv_arm_i    (afifo_inv_arm_i),
      .inv_done_o   (afifo_inv_done_o),
      .ar_arrived_o (st_ar_o)
  );

  // The splits take the request without AxPROT.
  always_comb begin
    aw = '{
        id: aw_f.id,
        addr: aw_f.addr,
        len: aw_f.len,
        size: aw_f.size,
        burst: aw_f.burst,
        lock: aw_f.lock,
        qos: aw_f.qos
    };
    ar = '{
        id: ar_f.id,
        addr: ar_f.addr,
        len: ar_f.len,
        size: ar_f.size,
        burst: ar_f.burst,
        lock: ar_f.lock,
        qos: ar_f.qos
    };
  end

  // ------------------------------------------------------------------------------------------
  // Read path: split -> address map -> read issue; R rebuild
  // ------------------------------------------------------------------------------------------
  logic rsplit_valid;
  logic rsplit_ready;
  gran_t rsplit;
  logic rsplit_idle;
  logic rmap_valid;
  logic rmap_ready;
  dram_addr_t rmap_addr;
  logic rmap_decerr;
  gpl_t rmap_pl;
  fwres_t rmap_fw;
  rmpl_t rmap_out;

  elb_port_split #(
      .CFG   (CFG),
      .ax_t  (ax_t),
      .gran_t(gran_t)
  ) u_ar_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .excl_en_i  (csr_i.port.excl_en),
      .flush_i    (flush),
      .in_valid_i (ar_valid),
      .in_ready_o (ar_ready),
      .in_i       (ar),
      .in_perr_i  (ar_perr),
      .out_valid_o(rsplit_valid),
      .out_ready_i(rsplit_ready),
      .out_o      (rsplit),
      .idle_o     (rsplit_idle)
  );

  // AxPROT of the burst beside the split: from the AR FIFO head while the split is idle (it
  // takes the head in the cycle it is shown), from the register taken with it while busy.
  logic [2:0] ar_prot_q;
  logic [2:0] rsplit_prot;
  logic rd_fw_deny;
  logic [FRW-1:0] rd_fw_region;
  rmpl_t rmap_in;

  assign rsplit_prot = rsplit_idle ? ar_f.prot : ar_prot_q;

  always_ff @(posedge clk) begin
    if (ar_valid && ar_ready) begin
      ar_prot_q <= ar_f.prot;
    end
  end

  // Firewall read lane, in parallel with the address map's bit selection.
  elb_port_fw #(
      .CFG     (CFG),
      .PORT_IDX(PORT_IDX),
      .WRITE   (1'b0)
  ) u_rd_fw (
      .clk     (clk),
      .rst_n   (rst_n),
      .fw_i    (fw_i),
      .addr_i  (rsplit.addr),
      .prot_i  (rsplit_prot),
      .deny_o  (rd_fw_deny),
      .region_o(rd_fw_region)
  );

  always_comb begin
    rmap_in = '0;
    rmap_in.g = rsplit.pl;
    rmap_in.g.prot = rsplit_prot;
    rmap_in.fw.deny = rd_fw_deny;
    rmap_in.fw.region = rd_fw_region;
    rmap_in.fw.saddr = {rsplit.addr[AW-1:GOW], rsplit.pl.bmap.offs};
  end

  elb_addr_map #(
      .CFG        (CFG),
      .dram_addr_t(dram_addr_t),
      .payload_t  (rmpl_t)
  ) u_rd_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_i        (csr_i),
      .in_valid_i   (rsplit_valid),
      .in_ready_o   (rsplit_ready),
      .in_addr_i    (rsplit.addr),
      .in_payload_i (rmap_in),
      .out_valid_o  (rmap_valid),
      .out_ready_i  (rmap_ready),
      .out_addr_o   (rmap_addr),
      .out_decerr_o (rmap_decerr),
      .out_payload_o(rmap_out)
  );

  assign rmap_pl = rmap_out.g;
  assign rmap_fw = rmap_out.fw;

  logic tbl_we;
  logic [ROB_W-1:0] tbl_idx;
  logic derr_busy;
  logic [IW-1:0] derr_id;
  logic derr_push;
  logic excl_set;
  logic rd_decerr;
  logic rd_noaccess;  // decode error, AR parity error or firewall denial: no DRAM access
  logic rresp_idle;

  assign rd_noaccess = rmap_decerr || rmap_pl.perr || rmap_fw.deny;

  elb_port_rd_issue #(
      .CFG        (CFG),
      .PORT_IDX   (PORT_IDX),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t),
      .gpl_t      (gpl_t)
  ) u_rd_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush_i          (flush),
      .in_valid_i       (rmap_valid),
      .in_ready_o       (rmap_ready),
      .in_addr_i        (rmap_addr),
      .in_decerr_i      (rd_noaccess),
      .in_i             (rmap_pl),
      .rob_alloc_valid_o(rob_alloc_valid_o),
      .rob_alloc_id_o   (rob_alloc_id_o),
      .rob_alloc_ready_i(rob_alloc_ready_i),
      .rob_alloc_idx_i  (rob_alloc_idx_i),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .tbl_we_o         (tbl_we),
      .tbl_idx_o        (tbl_idx),
      .derr_busy_i      (derr_busy),
      .derr_id_i        (derr_id),
      .derr_push_o      (derr_push),
      .excl_set_o       (excl_set),
      .decerr_o         (rd_decerr)
  );

  elb_port_rresp #(
      .CFG      (CFG),
      .gpl_t    (gpl_t),
      .rob_out_t(rob_out_t),
      .rpair_t  (rpair_t)
  ) u_rresp (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush_i        (flush),
      .tbl_we_i       (tbl_we),
      .tbl_idx_i      (tbl_idx),
      .tbl_i          (rmap_pl),
      .derr_push_i    (derr_push),
      .derr_i         (rmap_pl),
      .derr_busy_o    (derr_busy),
      .derr_id_o      (derr_id),
      .rob_out_valid_i(rob_out_valid_i),
      .rob_out_i      (rob_out_i),
      .rob_out_ready_o(rob_out_ready_o),
      .r_valid_o      (r_valid),
      .r_o            (r),
      .r_ready_i      (r_ready),
      .idle_o         (rresp_idle)
  );

  // Statistics events: bytes of a granule are its beats times the beat size.
  assign st_flush_o = flush;
  assign st_alloc_first_o = tbl_we && rmap_pl.first;
  assign st_derr_first_o = rmap_valid && rmap_ready && rd_noaccess && rmap_pl.first;
  assign st_rd_o = rd_req_valid_o && rd_req_ready_i;
  assign st_rd_bytes_o = SBW'(rmap_pl.bmap.nbeats) << rmap_pl.bmap.size;

  // ------------------------------------------------------------------------------------------
  // Write path: split -> slots, W placement -> address map -> write issue, B
  // ------------------------------------------------------------------------------------------
  logic wsplit_valid;
  logic wsplit_ready;
  gran_t wsplit;
  logic wsplit_idle;
  logic wdone_valid;
  logic wdone_ready;
  wrec_t wdone;
  logic wdata_idle;
  logic wmap_valid;
  logic wmap_ready;
  dram_addr_t wmap_addr;
  logic wmap_decerr;
  wpl_t wmap_pl;
  fwres_t wmap_fw;
  wmpl_t wmap_out;
  logic [2:0] aw_prot_q;
  logic [2:0] wsplit_prot;
  gran_t wsplit_g;

  // AxPROT of the burst beside the split, as for reads; it travels with each write granule.
  assign wsplit_prot = wsplit_idle ? aw_f.prot : aw_prot_q;

  always_ff @(posedge clk) begin
    if (aw_valid && aw_ready) begin
      aw_prot_q <= aw_f.prot;
    end
  end

  always_comb begin
    wsplit_g = wsplit;
    wsplit_g.pl.prot = wsplit_prot;
  end

  elb_port_split #(
      .CFG   (CFG),
      .ax_t  (ax_t),
      .gran_t(gran_t)
  ) u_aw_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .excl_en_i  (csr_i.port.excl_en),
      .flush_i    (flush),
      .in_valid_i (aw_valid),
      .in_ready_o (aw_ready),
      .in_i       (aw),
      .in_perr_i  (aw_perr),
      .out_valid_o(wsplit_valid),
      .out_ready_i(wsplit_ready),
      .out_o      (wsplit),
      .idle_o     (wsplit_idle)
  );

  elb_port_wdata #(
      .CFG    (CFG),
      .gran_t (gran_t),
      .wdesc_t(wdesc_t),
      .wpair_t(wpair_t),
      .wrec_t (wrec_t),
      .wd_t   (wd_t)
  ) u_wdata (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush),
      .in_valid_i (wsplit_valid),
      .in_ready_o (wsplit_ready),
      .in_i       (wsplit_g),
      .wslot_req_o(wslot_req_o),
      .wslot_gnt_i(wslot_gnt_i),
      .wslot_idx_i(wslot_idx_i),
      .w_valid_i  (w_valid),
      .w_i        (w),
      .w_perr_i   (w_perr),
      .w_ready_o  (w_ready),
      .wd_valid_o (wd_valid_o),
      .wd_o       (wd_o),
      .wd_ready_i (wd_ready_i),
      .out_valid_o(wdone_valid),
      .out_ready_i(wdone_ready),
      .out_o      (wdone),
      .idle_o     (wdata_idle)
  );

  // Firewall write lane, in parallel with the write address map's bit selection. The granules
  // of a multi-granule exclusive write take the verdict of the burst's first granule, so that
  // its collect-and-lock sequence never sees a burst in part denied.
  logic wr_fw_deny_lane;
  logic [FRW-1:0] wr_fw_region_lane;
  logic wr_excl_multi;
  logic wr_excl_deny_q;
  logic [FRW-1:0] wr_excl_region_q;
  wmpl_t wmap_in;

  elb_port_fw #(
      .CFG     (CFG),
      .PORT_IDX(PORT_IDX),
      .WRITE   (1'b1)
  ) u_wr_fw (
      .clk     (clk),
      .rst_n   (rst_n),
      .fw_i    (fw_i),
      .addr_i  (wdone.addr),
      .prot_i  (wdone.pl.g.prot),
      .deny_o  (wr_fw_deny_lane),
      .region_o(wr_fw_region_lane)
  );

  assign wr_excl_multi = wdone.pl.g.excl && !wdone.pl.g.first;

  always_ff @(posedge clk) begin
    if (wdone_valid && wdone_ready && wdone.pl.g.first) begin
      wr_excl_deny_q   <= wr_fw_deny_lane;
      wr_excl_region_q <= wr_fw_region_lane;
    end
  end

  always_comb begin
    wmap_in = '0;
    wmap_in.w = wdone.pl;
    wmap_in.fw.deny = wr_excl_multi ? wr_excl_deny_q : wr_fw_deny_lane;
    wmap_in.fw.region = wr_excl_multi ? wr_excl_region_q : wr_fw_region_lane;
    wmap_in.fw.saddr = {wdone.addr[AW-1:GOW], wdone.pl.g.bmap.offs};
  end

  elb_addr_map #(
      .CFG        (CFG),
      .dram_addr_t(dram_addr_t),
      .payload_t  (wmpl_t)
  ) u_wr_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_i        (csr_i),
      .in_valid_i   (wdone_valid),
      .in_ready_o   (wdone_ready),
      .in_addr_i    (wdone.addr),
      .in_payload_i (wmap_in),
      .out_valid_o  (wmap_valid),
      .out_ready_i  (wmap_ready),
      .out_addr_o   (wmap_addr),
      .out_decerr_o (wmap_decerr),
      .out_payload_o(wmap_out)
  );

  assign wmap_pl = wmap_out.w;
  assign wmap_fw = wmap_out.fw;

  logic excl_pass;
  logic excl_clear;
  dram_addr_t excl_chk_addr;
  wpl_t excl_chk;  // the monitor checks ID, offset, size and length of the offered granule
  logic unused_excl_chk;

  assign unused_excl_chk = ^excl_chk;
  logic wr_decerr;
  logic wr_noaccess;  // decode error, AW parity error or firewall denial: dropped, B SLVERR

  assign wr_noaccess = wmap_decerr || wmap_pl.g.perr || wmap_fw.deny;

  elb_port_wr_issue #(
      .CFG        (CFG),
      .PORT_IDX   (PORT_IDX),
      .req_t      (req_t),
      .dram_addr_t(dram_addr_t),
      .wpl_t      (wpl_t),
      .b_t        (b_t)
  ) u_wr_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush_i           (flush),
      .in_valid_i        (wmap_valid),
      .in_ready_o        (wmap_ready),
      .in_addr_i         (wmap_addr),
      .in_decerr_i       (wr_noaccess),
      .in_i              (wmap_pl),
      .chk_addr_o        (excl_chk_addr),
      .chk_o             (excl_chk),
      .excl_pass_i       (excl_pass),
      .excl_clear_o      (excl_clear),
      .wr_lock_o         (wr_lock_o),
      .wr_req_valid_o    (wr_req_valid_o),
      .wr_req_o          (wr_req_o),
      .wr_req_ready_i    (wr_req_ready_i),
      .wslot_free_valid_o(wslot_free_valid_o),
      .wslot_free_idx_o  (wslot_free_idx_o),
      .b_valid_o         (b_valid),
      .b_o               (b),
      .b_ready_i         (b_ready),
      .decerr_o          (wr_decerr)
  );

  // ------------------------------------------------------------------------------------------
  // Exclusive monitor: set by exclusive reads at their reservation, checked by exclusive writes
  // at the write map output
  // ------------------------------------------------------------------------------------------
  elb_port_excl #(
      .CFG        (CFG),
      .dram_addr_t(dram_addr_t)
  ) u_excl (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (flush),
      .snoop_valid_i(snoop_valid_i),
      .snoop_addr_i (snoop_addr_i),
      .set_i        (excl_set),
      .set_first_i  (rmap_pl.first),
      .set_id_i     (rmap_pl.id),
      .set_addr_i   (rmap_addr),
      .set_offs_i   (rmap_pl.bmap.offs),
      .set_size_i   (rmap_pl.bmap.size),
      .set_len_i    (rmap_pl.len4),
      .chk_id_i     (excl_chk.g.id),
      .chk_addr_i   (excl_chk_addr),
      .chk_offs_i   (excl_chk.g.bmap.offs),
      .chk_size_i   (excl_chk.g.bmap.size),
      .chk_len_i    (excl_chk.g.len4),
      .chk_pass_o   (excl_pass),
      .clear_i      (excl_clear)
  );

  // ------------------------------------------------------------------------------------------
  // Drain condition of a flush: nothing accepted before the reset is left in the core side
  // ------------------------------------------------------------------------------------------
  assign drained = rsplit_idle && wsplit_idle && wdata_idle && !rmap_valid && !wmap_valid
      && rresp_idle;

  // ------------------------------------------------------------------------------------------
  // Firewall violations: a denied granule taken at a map output, unless it is a decode error or
  // a parity error (answered as such). The fault source is combinational like flt_decerr_o; the
  // records for the log are registered.
  // ------------------------------------------------------------------------------------------
  logic rd_fw_viol;
  logic wr_fw_viol;
  elb_pkg::elb_fw_evt_t rd_fw_rec;
  elb_pkg::elb_fw_evt_t wr_fw_rec;
  logic [1:0] fw_evt_valid_q;
  elb_pkg::elb_fw_evt_t [1:0] fw_evt_q;

  assign rd_fw_viol = rmap_valid && rmap_ready && rmap_fw.deny && !rmap_decerr && !rmap_pl.perr;
  assign wr_fw_viol = wmap_valid && wmap_ready && wmap_fw.deny && !wmap_decerr && !wmap_pl.g.perr;
  assign flt_fw_o   = rd_fw_viol || wr_fw_viol;

  always_comb begin
    rd_fw_rec = '0;
    rd_fw_rec.valid = 1'b1;
    rd_fw_rec.addr = elb_pkg::ELB_FW_ADDR_W'(rmap_fw.saddr);
    rd_fw_rec.port = elb_pkg::ELB_FW_PORT_W'(PORT_IDX);
    rd_fw_rec.write = 1'b0;
    rd_fw_rec.prot = rmap_pl.prot;
    rd_fw_rec.region = rmap_fw.region;
    rd_fw_rec.id = elb_pkg::ELB_MAX_ID_W'(rmap_pl.id);
    wr_fw_rec = '0;
    wr_fw_rec.valid = 1'b1;
    wr_fw_rec.addr = elb_pkg::ELB_FW_ADDR_W'(wmap_fw.saddr);
    wr_fw_rec.port = elb_pkg::ELB_FW_PORT_W'(PORT_IDX);
    wr_fw_rec.write = 1'b1;
    wr_fw_rec.prot = wmap_pl.g.prot;
    wr_fw_rec.region = wmap_fw.region;
    wr_fw_rec.id = elb_pkg::ELB_MAX_ID_W'(wmap_pl.g.id);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_evt_valid_q <= '0;
    end else begin
      fw_evt_valid_q <= {wr_fw_viol, rd_fw_viol};
    end
  end

  // Records: datapath, loaded with their event.
  always_ff @(posedge clk) begin
    if (rd_fw_viol) begin
      fw_evt_q[0] <= rd_fw_rec;
    end
    if (wr_fw_viol) begin
      fw_evt_q[1] <= wr_fw_rec;
    end
  end

  always_comb begin
    fw_evt_o = fw_evt_q;
    fw_evt_o[0].valid = fw_evt_valid_q[0];
    fw_evt_o[1].valid = fw_evt_valid_q[1];
  end

  // ------------------------------------------------------------------------------------------
  // Decode-error fault: one pulse per burst; a read and a write burst in the same cycle give
  // two pulses in consecutive cycles. A burst answered for a parity error is reported as
  // RAM_PARITY (flt_perr_o), not here.
  // ------------------------------------------------------------------------------------------
  logic [1:0] flt_pend_q;
  logic [2:0] flt_total;

  assign flt_total = 3'(flt_pend_q) + 3'(rd_decerr && rmap_decerr && !rmap_pl.perr) +
      3'(wr_decerr && wmap_decerr && !wmap_pl.g.perr);
  assign st_wr_o = wr_req_valid_o && wr_req_ready_i;
  assign st_wr_bytes_o = SBW'(wmap_pl.g.bmap.nbeats) << wmap_pl.g.bmap.size;

  assign flt_decerr_o = (flt_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_pend_q <= '0;
    end else if (flt_total > 3'd3) begin
      flt_pend_q <= 2'd3;
    end else begin
      flt_pend_q <= 2'(flt_total - 3'(flt_decerr_o));
    end
  end

`ifndef SYNTHESIS
  // The request fields this port writes.
  a_rd_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid_o |-> (rd_req_o.port == PORT_W'(PORT_IDX)))
  else $error("elb_port: read request with a wrong port index");
  a_wr_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid_o |-> (wr_req_o.port == PORT_W'(PORT_IDX)))
  else $error("elb_port: write request with a wrong port index");
  // A denied granule never reaches the arbiter.
  a_rd_fw_no_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rmap_valid && rmap_fw.deny) |-> !rd_req_valid_o)
  else $error("elb_port: denied read granule offered to the arbiter");
  a_wr_fw_no_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wmap_valid && wmap_fw.deny) |-> !wr_req_valid_o)
  else $error("elb_port: denied write granule offered to the arbiter");
  // A violation record names a configured region.
  a_fw_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_fw_viol -> (int'(rmap_fw.region) < CFG.fw_regions)) &&
    (wr_fw_viol -> (int'(wmap_fw.region) < CFG.fw_regions)))
  else $error("elb_port: violation with a region outside the configuration");
  // Decode-error pulses are never lost (the pending count stays below its bound).
  a_flt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flt_total <= 3'd3)
  else $error("elb_port: decode-error pulses lost");
`endif

endmodule : elb_port
