// elb_pkg: shared definitions of the Elbe-DDRC memory controller.
// Holds the one configuration struct elb_cfg_t and the two shipped configurations, the derived
// widths as constant functions of a configuration, the command and fault encodings, and the
// register-output struct elb_csr_t that the register block drives into every unit.
// Datapath structs whose widths follow the configuration are declared by the ELB_TYPEDEFS macro
// in elb_typedefs.svh, so that every module receives them as type parameters.
// The register map's bounds (ELB_MAX_*) fix the register layout for every configuration; a
// configuration above them is refused at elaboration by elb_cfg_check.
package elb_pkg;

  // ------------------------------------------------------------------------------------------
  // Bounds of the register layout (a configuration must stay within them)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned ELB_MAX_PORTS = 8;
  localparam int unsigned ELB_MAX_RANKS = 2;
  localparam int unsigned ELB_MAX_ROW_W = 18;
  localparam int unsigned ELB_MAX_GCOL_W = 8;
  localparam int unsigned ELB_MAX_BG_W = 2;
  localparam int unsigned ELB_MAX_BA_W = 2;
  localparam int unsigned ELB_MAX_LANES = 9;
  localparam int unsigned ELB_MR_COUNT = 7;
  localparam int unsigned ELB_MR_W = 18;
  localparam int unsigned ELB_ADDR_SEL_W = 6;
  localparam int unsigned ELB_QOS_W = 4;
  localparam int unsigned ELB_NUM_QOS = 16;
  localparam int unsigned ELB_APB_ADDR_W = 12;
  localparam int unsigned ELB_APB_DATA_W = 32;
  localparam int unsigned ELB_NUM_FAULTS = 16;
  localparam int unsigned ELB_NUM_MAINT = 4;
  localparam int unsigned ELB_TAP_W = 7;
  localparam int unsigned ELB_DFI_ADDR_W = 18;
  localparam int unsigned ELB_BURST_LEN = 8;
  localparam int unsigned ELB_MAX_FW_REGIONS = 16;  // address firewall regions
  localparam int unsigned ELB_RHM_MAX_K = 16;  // activation-counting table entries per bank
  localparam int unsigned ELB_MAX_ID_W = 16;  // AXI ID bits

  // Fixed pipeline depths that units schedule against (core cycles).
  localparam int unsigned ELB_WRD_LAT = 2;  // write-data read request -> data out of elb_dbuf
  localparam int unsigned ELB_ENC_LAT = 1;  // data in -> coded burst out of the ECC encoder
  localparam int unsigned ELB_SLIP_W = 2;  // write slip on the DFI phases, nCK (below the ratio)
  localparam int unsigned ELB_CRC_BURST_NCK = 5;  // BL8 with write CRC: 10 UI on DQ
  localparam int unsigned ELB_DEC_LAT = 2;  // coded burst in -> corrected granule out of decoder

  // ------------------------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ELB_MEM_DDR4 = 2'd0,
    ELB_MEM_LPDDR4X = 2'd1
  } elb_mem_e;

  typedef struct packed {
    int unsigned num_ports;       // AXI4 ports
    int unsigned axi_data_w;      // AXI data width in bits
    int unsigned axi_addr_w;      // AXI address width in bits
    int unsigned axi_id_w;        // AXI ID width in bits
    int unsigned num_ranks;       // ranks (chip selects)
    int unsigned num_bg;          // bank groups per rank
    int unsigned banks_per_bg;    // banks per bank group
    int unsigned row_w;           // DRAM row address bits
    int unsigned col_w;           // DRAM column address bits (10 for DDR4)
    int unsigned dq_data_w;       // DQ data bits per beat
    int unsigned dq_check_w;      // DQ check bits per beat (sideband ECC)
    int unsigned dfi_ratio;       // DFI frequency ratio (phases per core cycle), power of 2
    int unsigned row_phase;       // DFI phase that carries row commands
    int unsigned col_phase;       // DFI phase that carries column commands
    int unsigned rd_pool;         // read entries in the transaction pool
    int unsigned wr_pool;         // write entries (and write data slots)
    int unsigned rob_depth;       // return-buffer granules per port
    int unsigned axi_fifo_depth;  // depth of each AXI channel async FIFO
    int unsigned port_txn_depth;  // outstanding AXI bursts tracked per port and direction
    int unsigned excl_entries;    // exclusive-monitor reservations per port
    int unsigned ts_w;            // insertion time-stamp width (age compares, wrap-safe)
    int unsigned cnt_w;           // statistics counter width
    int unsigned replay_depth;    // CA-parity replay buffer entries
    int unsigned mem_type;        // elb_mem_e
    int unsigned fw_regions;      // address firewall regions (region 0 is the background)
    int unsigned rhm_k;           // activation counting: aggressor-table entries per bank
  } elb_cfg_t;

  localparam elb_cfg_t ELB_CFG_VISION_MAIN = '{
      num_ports: 6,
      axi_data_w: 256,
      axi_addr_w: 34,
      axi_id_w: 8,
      num_ranks: 2,
      num_bg: 4,
      banks_per_bg: 4,
      row_w: 16,
      col_w: 10,
      dq_data_w: 64,
      dq_check_w: 8,
      dfi_ratio: 4,
      row_phase: 0,
      col_phase: 2,
      rd_pool: 64,
      wr_pool: 32,
      rob_depth: 32,
      axi_fifo_depth: 8,
      port_txn_depth: 16,
      excl_entries: 4,
      ts_w: 12,
      cnt_w: 32,
      replay_depth: 32,
      mem_type: 0,
      fw_regions: 16,
      rhm_k: 8
  };

  localparam elb_cfg_t ELB_CFG_DASHCAM_LITE = '{
      num_ports: 2,
      axi_data_w: 64,
      axi_addr_w: 32,
      axi_id_w: 2,
      num_ranks: 1,
      num_bg: 2,
      banks_per_bg: 4,
      row_w: 16,
      col_w: 10,
      dq_data_w: 32,
      dq_check_w: 8,
      dfi_ratio: 2,
      row_phase: 0,
      col_phase: 1,
      rd_pool: 8,
      wr_pool: 8,
      rob_depth: 8,
      axi_fifo_depth: 8,
      port_txn_depth: 8,
      excl_entries: 2,
      ts_w: 12,
      cnt_w: 32,
      replay_depth: 16,
      mem_type: 0,
      fw_regions: 8,
      rhm_k: 4
  };

  // Selects a shipped configuration by name (for tool command lines, which cannot pass a struct).
  function automatic elb_cfg_t elb_cfg_by_name(input string name);
    if (name == "dashcam_lite") return ELB_CFG_DASHCAM_LITE;
    return ELB_CFG_VISION_MAIN;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Derived widths (constant functions of a configuration)
  // ------------------------------------------------------------------------------------------
  // Width of an index into n items, at least 1 bit.
  function automatic int unsigned idx_w(input int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic int unsigned port_w(input elb_cfg_t c);
    return idx_w(c.num_ports);
  endfunction
  function automatic int unsigned rank_w(input elb_cfg_t c);
    return idx_w(c.num_ranks);
  endfunction
  function automatic int unsigned bg_w(input elb_cfg_t c);
    return idx_w(c.num_bg);
  endfunction
  function automatic int unsigned ba_w(input elb_cfg_t c);
    return idx_w(c.banks_per_bg);
  endfunction
  // Banks of one rank and of the whole channel; flat bank = (rank * num_bg + bg) * bpg + ba.
  function automatic int unsigned banks_per_rank(input elb_cfg_t c);
    return c.num_bg * c.banks_per_bg;
  endfunction
  function automatic int unsigned num_banks(input elb_cfg_t c);
    return c.num_ranks * c.num_bg * c.banks_per_bg;
  endfunction
  function automatic int unsigned bank_w(input elb_cfg_t c);
    return idx_w(num_banks(c));
  endfunction
  // Granule: one BL8 column access.
  function automatic int unsigned gran_bytes(input elb_cfg_t c);
    return c.dq_data_w;  // dq_data_w / 8 bytes per beat x 8 beats
  endfunction
  function automatic int unsigned gran_bits(input elb_cfg_t c);
    return c.dq_data_w * ELB_BURST_LEN;
  endfunction
  function automatic int unsigned gran_off_w(input elb_cfg_t c);
    return $clog2(gran_bytes(c));
  endfunction
  // Coded beat (data + check) and coded burst widths.
  function automatic int unsigned beat_w(input elb_cfg_t c);
    return c.dq_data_w + c.dq_check_w;
  endfunction
  function automatic int unsigned burst_w(input elb_cfg_t c);
    return beat_w(c) * ELB_BURST_LEN;
  endfunction
  // Byte lanes on DQ (data + check).
  function automatic int unsigned num_lanes(input elb_cfg_t c);
    return beat_w(c) / 8;
  endfunction
  // Granule column: the column address above the burst offset (col[col_w-1:3]).
  function automatic int unsigned gcol_w(input elb_cfg_t c);
    return c.col_w - 3;
  endfunction
  // DFI: data bits per phase (two beats per DRAM clock), mask bits per phase.
  function automatic int unsigned dfi_data_w(input elb_cfg_t c);
    return 2 * beat_w(c);
  endfunction
  function automatic int unsigned dfi_mask_w(input elb_cfg_t c);
    return dfi_data_w(c) / 8;
  endfunction
  // Core cycles that one burst occupies on DQ: 4 DRAM clocks / ratio (1 at 1:4, 2 at 1:2).
  function automatic int unsigned burst_cycles(input elb_cfg_t c);
    return (ELB_BURST_LEN / 2) / c.dfi_ratio;
  endfunction
  function automatic int unsigned ratio_log2(input elb_cfg_t c);
    return $clog2(c.dfi_ratio);
  endfunction
  // AXI
  function automatic int unsigned axi_strb_w(input elb_cfg_t c);
    return c.axi_data_w / 8;
  endfunction
  function automatic int unsigned axi_beats_per_gran(input elb_cfg_t c);
    return gran_bits(c) / c.axi_data_w;
  endfunction
  // Largest AXI byte count of one granule access: a FIXED burst puts up to min(256, GB) beats
  // of up to axi_strb_w bytes each into one granule (an INCR or WRAP granule carries at most GB).
  function automatic int unsigned stat_bytes_max(input elb_cfg_t c);
    return ((gran_bytes(c) < 256) ? gran_bytes(c) : 256) * axi_strb_w(c);
  endfunction
  // Width of that byte count (the statistics events of one granule).
  function automatic int unsigned stat_bytes_w(input elb_cfg_t c);
    return $clog2(stat_bytes_max(c) + 1);
  endfunction
  // Pools and buffers
  function automatic int unsigned rd_entry_w(input elb_cfg_t c);
    return idx_w(c.rd_pool);
  endfunction
  function automatic int unsigned wr_entry_w(input elb_cfg_t c);
    return idx_w(c.wr_pool);
  endfunction
  function automatic int unsigned entry_w(input elb_cfg_t c);
    return (rd_entry_w(c) > wr_entry_w(c)) ? rd_entry_w(c) : wr_entry_w(c);
  endfunction
  function automatic int unsigned wslot_w(input elb_cfg_t c);
    return idx_w(c.wr_pool);
  endfunction
  function automatic int unsigned rob_idx_w(input elb_cfg_t c);
    return idx_w(c.rob_depth);
  endfunction
  function automatic int unsigned buf_idx_w(input elb_cfg_t c);
    return (wslot_w(c) > rob_idx_w(c)) ? wslot_w(c) : rob_idx_w(c);
  endfunction

  // Elaboration check of a configuration: returns 1 when it is legal. Modules call it in a
  // generate-if and stop elaboration with $error when it fails.
  function automatic bit elb_cfg_ok(input elb_cfg_t c);
    bit ok;
    ok = 1'b1;
    ok &= (c.num_ports >= 1) && (c.num_ports <= ELB_MAX_PORTS);
    ok &= (c.num_ranks >= 1) && (c.num_ranks <= ELB_MAX_RANKS);
    ok &= (c.num_bg == 2) || (c.num_bg == 4);
    ok &= (c.banks_per_bg == 4);
    ok &= (c.row_w >= 12) && (c.row_w <= ELB_MAX_ROW_W);
    ok &= (c.col_w == 10);
    ok &= (c.dq_data_w == 32) || (c.dq_data_w == 64);
    ok &= (c.dq_check_w == 8);
    ok &= (c.dfi_ratio == 2) || (c.dfi_ratio == 4);
    ok &= (c.row_phase < c.dfi_ratio) && (c.col_phase < c.dfi_ratio);
    ok &= (c.row_phase != c.col_phase);
    ok &= (c.axi_data_w >= 32) && (c.axi_data_w <= gran_bits(c));
    ok &= ((1 << $clog2(c.axi_data_w)) == c.axi_data_w);
    ok &= (c.axi_id_w >= 1) && (c.axi_id_w <= ELB_MAX_ID_W);
    ok &= (c.axi_addr_w >= 20) && (c.axi_addr_w <= 40);
    ok &= (c.rd_pool >= 4) && (c.wr_pool >= 4);
    ok &= ((1 << $clog2(c.axi_fifo_depth)) == c.axi_fifo_depth);
    ok &= (c.rob_depth >= 2);
    ok &= (num_lanes(c) <= ELB_MAX_LANES);
    ok &= (gcol_w(c) <= ELB_MAX_GCOL_W);
    ok &= (c.fw_regions >= 1) && (c.fw_regions <= ELB_MAX_FW_REGIONS);
    ok &= (c.rhm_k >= 1) && (c.rhm_k <= ELB_RHM_MAX_K);
    return ok;
  endfunction

  // Saturating step of a 32-bit event counter (status and statistics counters of the units).
  function automatic logic [31:0] cnt_step(input logic [31:0] v, input logic inc);
    return (inc && (v != '1)) ? v + 32'd1 : v;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Encodings
  // ------------------------------------------------------------------------------------------
  // DRAM commands as the command scheduler issues them. RDA/WRA are RD/WR with auto-precharge.
  typedef enum logic [3:0] {
    ELB_CMD_NOP  = 4'd0,   // deselect
    ELB_CMD_ACT  = 4'd1,
    ELB_CMD_PRE  = 4'd2,   // one bank
    ELB_CMD_PREA = 4'd3,   // all banks of the rank(s)
    ELB_CMD_RD   = 4'd4,
    ELB_CMD_RDA  = 4'd5,
    ELB_CMD_WR   = 4'd6,
    ELB_CMD_WRA  = 4'd7,
    ELB_CMD_REF  = 4'd8,
    ELB_CMD_MRS  = 4'd9,
    ELB_CMD_ZQCL = 4'd10,
    ELB_CMD_ZQCS = 4'd11,
    ELB_CMD_SRE  = 4'd12,  // self-refresh entry (REF with CKE low)
    ELB_CMD_SRX  = 4'd13,  // self-refresh exit (CKE high, then DES)
    ELB_CMD_PDE  = 4'd14,  // power-down entry (CKE low)
    ELB_CMD_PDX  = 4'd15   // power-down exit (CKE high)
  } elb_cmd_e;

  // QoS classes after the register mapping of AxQOS.
  // ELB_CLS_REG: the port is within its minimum-bandwidth reservation (set by the arbiter's
  // regulator); it ranks with HIGH in the read reserve and in both scheduler levels.
  typedef enum logic [1:0] {
    ELB_CLS_LOW = 2'd0,
    ELB_CLS_NORMAL = 2'd1,
    ELB_CLS_HIGH = 2'd2,
    ELB_CLS_REG = 2'd3
  } elb_qos_cls_e;

  // Page policy (register PAGE_POLICY).
  typedef enum logic [1:0] {
    ELB_PAGE_OPEN = 2'd0,
    ELB_PAGE_CLOSED = 2'd1,
    ELB_PAGE_ADAPTIVE = 2'd2
  } elb_page_e;

  // First-level pick mode (register SCHED_MODE).
  typedef enum logic {
    ELB_PICK_FRFCFS   = 1'b0,
    ELB_PICK_GROUPING = 1'b1
  } elb_pick_e;

  // AXI response codes.
  typedef enum logic [1:0] {
    ELB_RESP_OKAY   = 2'b00,
    ELB_RESP_EXOKAY = 2'b01,
    ELB_RESP_SLVERR = 2'b10,
    ELB_RESP_DECERR = 2'b11
  } elb_resp_e;

  // Maintenance command sources into the command scheduler, in fixed priority (0 highest).
  typedef enum logic [1:0] {
    ELB_MAINT_SAFETY = 2'd0,
    ELB_MAINT_INIT = 2'd1,
    ELB_MAINT_REFRESH = 2'd2,
    ELB_MAINT_POWER = 2'd3
  } elb_maint_src_e;

  // Fault classes: index into the fault status, counter and interrupt-enable registers.
  typedef enum logic [3:0] {
    ELB_FLT_ECC_CE       = 4'd0,   // correctable ECC error on a read
    ELB_FLT_ECC_UE       = 4'd1,   // uncorrectable ECC error or poisoned data on a read
    ELB_FLT_RAM_PARITY   = 4'd2,   // parity error on an internal RAM word
    ELB_FLT_RD_TIMEOUT   = 4'd3,   // read exceeded its programmed age
    ELB_FLT_WR_TIMEOUT   = 4'd4,   // write exceeded its programmed age (B was posted)
    ELB_FLT_CA_PAR_CE    = 4'd5,   // CA parity error, replay succeeded
    ELB_FLT_CA_PAR_UE    = 4'd6,   // CA parity error, replay limit exceeded
    ELB_FLT_DFI_TIMEOUT  = 4'd7,   // a DFI handshake did not complete in its bound
    ELB_FLT_REF_DEADLINE = 4'd8,   // a rank's refresh deadline was missed
    ELB_FLT_BIST         = 4'd9,   // ECC boot self-test failed
    ELB_FLT_DECERR       = 4'd10,  // AXI access outside the programmed capacity
    ELB_FLT_INIT         = 4'd11,  // initialization or training failed
    ELB_FLT_FIREWALL     = 4'd12,  // access denied by the address firewall
    ELB_FLT_WRITE_CRC    = 4'd13,  // ALERT_n pulse classified as write CRC
    ELB_FLT_RSVD14       = 4'd14,
    ELB_FLT_RSVD15       = 4'd15
  } elb_fault_e;

  // Fault classes that drive fault_ue (the others drive fault_ce).
  localparam logic [ELB_NUM_FAULTS-1:0] ELB_FAULT_IS_UE = 16'b0010_1011_1101_0110;
  // Fault classes whose kind is programmed (FW_CTRL.FAULT_UE for FIREWALL; for WRITE_CRC the
  // write-CRC retry's state); IS_UE is their reset kind.
  localparam logic [ELB_NUM_FAULTS-1:0] ELB_FAULT_PROG = 16'b0011_0000_0000_0000;

  // ------------------------------------------------------------------------------------------
  // Register outputs into the units (applied values). Timing fields are command-to-command
  // distances in core cycles, converted by the register block from the nCK registers at apply
  // time (see doc/registers.rst for each derivation). Widths are the register layout's.
  // ------------------------------------------------------------------------------------------
  typedef logic [7:0] elb_t8_t;
  typedef logic [15:0] elb_t16_t;

  typedef struct packed {
    // Same bank (bank machine)
    elb_t8_t  rcd;         // ACT -> RD/WR
    elb_t8_t  rp;          // PRE -> ACT
    elb_t8_t  ras;         // ACT -> PRE
    elb_t8_t  rc;          // ACT -> ACT
    elb_t8_t  rtp;         // RD -> PRE       (AL + tRTP)
    elb_t8_t  wtp;         // WR -> PRE       (WL + BL/2 + tWR)
    elb_t8_t  rda_act;     // RDA -> ACT      (AL + tRTP + tRP)
    elb_t8_t  wra_act;     // WRA -> ACT      (WL + BL/2 + tWR + tRP)
    // Same rank (command scheduler)
    elb_t8_t  rrd_s;       // ACT -> ACT, other bank group
    elb_t8_t  rrd_l;       // ACT -> ACT, same bank group
    elb_t8_t  faw;         // window of four ACTs
    elb_t8_t  ccd_s;       // column -> column, other bank group
    elb_t8_t  ccd_l;       // column -> column, same bank group
    elb_t8_t  wtr_s;       // WR -> RD, other bank group (WL + BL/2 + tWTR_S)
    elb_t8_t  wtr_l;       // WR -> RD, same bank group  (WL + BL/2 + tWTR_L)
    elb_t8_t  rtw;         // RD -> WR, any bank (RL + BL/2 + RTW gap - WL)
    // Rank to rank
    elb_t8_t  rd_rd_rank;  // RD -> RD, other rank (BL/2 + tRTRS)
    elb_t8_t  wr_wr_rank;  // WR -> WR, other rank (BL/2 + tRTRS)
    elb_t8_t  rd_wr_rank;  // RD -> WR, other rank (RL + BL/2 + tRTRS - WL)
    elb_t8_t  wr_rd_rank;  // WR -> RD, other rank (WL + BL/2 + tRTRS - RL, at least 1)
    // Maintenance
    elb_t8_t  mrd;         // MRS -> MRS
    elb_t8_t  mod;         // MRS -> other command
    elb_t8_t  xp;          // power-down exit -> command
    elb_t8_t  cke;         // minimum CKE low or high pulse (tCKE, also tCKESR floor)
    elb_t8_t  zqcs;        // ZQCS -> command
    elb_t16_t rfc;         // REF -> command
    elb_t16_t refi;        // refresh interval
    elb_t16_t xpr;         // CKE high at init -> first command
    elb_t16_t xs;          // self-refresh exit -> command without DLL
    elb_t16_t xsdll;       // self-refresh exit -> command needing DLL
    elb_t16_t zqinit;      // ZQCL at init -> command
    elb_t16_t zqoper;      // ZQCL in operation -> command
  } elb_timing_t;

  localparam int unsigned ELB_ODT_TIME_W = 4;  // ODT delay and length fields, nCK

  typedef struct packed {
    // DFI latencies in DRAM clocks (nCK): the DFI unit splits them into cycle and phase.
    logic [7:0] wrlat;  // tphy_wrlat: WR command -> dfi_wrdata_en
    logic [7:0] wrdata;  // tphy_wrdata: dfi_wrdata_en -> dfi_wrdata
    logic [7:0] rddata_en;  // trddata_en: RD command -> dfi_rddata_en
    logic [7:0] rdlat_max;  // tphy_rdlat: dfi_rddata_en -> dfi_rddata_valid, maximum (core cycles)
    logic [7:0] rl;  // read latency RL = AL + CL + PL (nCK)
    logic [7:0] wl;  // write latency WL = AL + CWL + PL (nCK)
    // ODT per target rank: [t][r] set drives rank r's ODT for a command to target rank t, from
    // delay nCK after the command for len nCK.
    logic [ELB_MAX_RANKS-1:0][ELB_MAX_RANKS-1:0] odt_wr_map;
    logic [ELB_MAX_RANKS-1:0][ELB_MAX_RANKS-1:0] odt_rd_map;
    logic [ELB_ODT_TIME_W-1:0] odt_wr_delay;
    logic [ELB_ODT_TIME_W-1:0] odt_wr_len;
    logic [ELB_ODT_TIME_W-1:0] odt_rd_delay;
    logic [ELB_ODT_TIME_W-1:0] odt_rd_len;
    logic parity_en;  // drive CA parity (MR5 parity latency programmed by software)
    logic wr_crc_en;  // write CRC: 10-UI bursts, 5 nCK write spacing (MR2 A12 by software)
  } elb_dfi_cfg_t;

  typedef struct packed {
    // System-address bit selected for each DRAM address bit; xor_* enable and row bit.
    logic [ELB_ADDR_SEL_W-1:0] rank_sel;
    logic [ELB_MAX_BG_W-1:0][ELB_ADDR_SEL_W-1:0] bg_sel;
    logic [ELB_MAX_BA_W-1:0][ELB_ADDR_SEL_W-1:0] ba_sel;
    logic [ELB_MAX_ROW_W-1:0][ELB_ADDR_SEL_W-1:0] row_sel;
    logic [ELB_MAX_GCOL_W-1:0][ELB_ADDR_SEL_W-1:0] col_sel;
    logic [ELB_MAX_BG_W-1:0] bg_xor_en;
    logic [ELB_MAX_BG_W-1:0][4:0] bg_xor_row;  // row bit XORed into each BG bit
    logic [ELB_MAX_BA_W-1:0] ba_xor_en;
    logic [ELB_MAX_BA_W-1:0][4:0] ba_xor_row;  // row bit XORed into each BA bit
    logic [15:0] capacity_mb;  // decode error at or above this many MiB
  } elb_map_cfg_t;

  typedef struct packed {
    logic [ELB_MAX_PORTS-1:0]      port_en;        // accept AXI requests
    logic [ELB_MAX_PORTS-1:0][5:0] wr_quota;       // write-data slots per port
    logic [ELB_MAX_PORTS-1:0][3:0] arb_weight;     // WRR weight per port
    logic [ELB_NUM_QOS-1:0][1:0]   qos_class;      // AxQOS -> elb_qos_cls_e
    logic [6:0]                    rd_hp_reserve;  // read entries kept for high class
    logic [15:0]                   rd_timeout;     // core cycles, 0 = off
    logic [15:0]                   wr_timeout;     // core cycles, 0 = off
    logic                          excl_en;        // exclusive monitors enabled
  } elb_port_cfg_t;

  typedef struct packed {
    logic [0:0]  pick_mode;       // elb_pick_e
    logic [7:0]  group_cap;       // grouping: row hits served from one source before fallback
    logic [1:0]  page_policy;     // elb_page_e
    logic [5:0]  wr_hi_wm;        // write drain starts at this many queued writes
    logic [5:0]  wr_lo_wm;        // write drain stops at this many
    logic [11:0] promote_cycles;  // a read waiting this long is promoted to high class, 0 = off
    logic        fwd_en;          // read forwarding from the write data SRAM
    logic [7:0]  drain_max_wr;    // write column grants per drain run, 0 = no limit
    logic [15:0] drain_rd_wait;   // cycles a normal read may wait in a drain run, 0 = no limit
  } elb_sched_cfg_t;

  typedef struct packed {
    logic [23:0] reset_cycles;  // RESET_n low after power stable (tINIT1), core cycles
    logic [23:0] cke_cycles;  // RESET_n high -> CKE high (tINIT3), core cycles
    logic [23:0] timeout_cycles;  // DFI init complete / grant timeout, core cycles, 0 = off
    logic [ELB_MAX_RANKS-1:0][ELB_MR_COUNT-1:0][ELB_MR_W-1:0] mr;  // MR0..MR6 per rank
    logic [ELB_MAX_RANKS-1:0] rank_en;  // ranks populated
    logic skip_training;  // training stages skipped (training-done raised after ZQCL)
    logic ecc_en;  // ECC check and correction on reads
  } elb_init_cfg_t;

  // DFI PHY update types (dfi_phyupd_type).
  localparam int unsigned ELB_NUM_PHYUPD_TYPES = 4;

  typedef struct packed {
    logic ref_en;  // periodic refresh
    logic [3:0] ref_postpone;  // refreshes that may be postponed (<= 8)
    logic [3:0] ref_pullin;  // refreshes that may be pulled in (<= 8)
    logic [23:0] zqcs_interval;  // core cycles, 0 = off
    logic [23:0] ctrlupd_interval;  // core cycles, 0 = off
    logic [15:0] ref_pullin_idle;  // rank idle, pools empty this long before a pull-in, 0 = off
    logic [15:0] ctrlupd_min;  // tctrlupd_min, core cycles
    logic [15:0] ctrlupd_max;  // tctrlupd_max, core cycles
    logic [15:0] phyupd_resp;  // tphyupd_resp, core cycles
    logic [ELB_NUM_PHYUPD_TYPES-1:0][15:0] phyupd_max;  // tphyupd_type0..3, 0 = no bound
  } elb_maint_cfg_t;

  // Power-state manager (rtl/power).
  typedef struct packed {
    logic [15:0] pd_idle;      // idle cycles before power-down, 0 = off
    logic [23:0] sr_idle;      // idle cycles before self-refresh, 0 = off
    logic        quiesce_sr;   // enter self-refresh when quiesced
    logic        lp_en;        // DRAM clock stop and DFI low power in self-refresh
    logic [3:0]  lp_wakeup;    // dfi_lp_wakeup code
    logic [7:0]  lp_resp;      // core cycles the PHY has to raise dfi_lp_ack (tlp_resp)
    logic [7:0]  lp_wake_max;  // core cycles dfi_lp_ack may take to fall after the request
    logic [7:0]  cksre;        // SRE -> DRAM clock stop (tCKSRE), core cycles
    logic [7:0]  cksrx;        // DRAM clock restart -> SRX (tCKSRX), core cycles
  } elb_pwr_cfg_t;

  // Power state of a rank (PWR_STATUS), Q-channel state, DFI low-power handshake state.
  typedef enum logic [2:0] {
    ELB_PWR_ACTIVE = 3'd0,  // normal operation
    ELB_PWR_CLOSE  = 3'd1,  // stopped, banks being closed
    ELB_PWR_ENTRY  = 3'd2,  // PDE or SRE requested
    ELB_PWR_PD     = 3'd3,  // precharge power-down
    ELB_PWR_PDX    = 3'd4,  // PDX requested
    ELB_PWR_SR     = 3'd5,  // self-refresh
    ELB_PWR_WAKE   = 3'd6,  // self-refresh, DFI low-power exit and DRAM clock restart
    ELB_PWR_SRX    = 3'd7   // SRX requested
  } elb_pwr_rank_e;

  typedef enum logic [2:0] {
    ELB_Q_RUN     = 3'd0,
    ELB_Q_DENY    = 3'd1,
    ELB_Q_DRAIN   = 3'd2,
    ELB_Q_STOPPED = 3'd3,
    ELB_Q_EXIT    = 3'd4
  } elb_qch_e;

  typedef enum logic [2:0] {
    ELB_LP_OFF      = 3'd0,
    ELB_LP_REQ      = 3'd1,
    ELB_LP_ON       = 3'd2,
    ELB_LP_EXIT     = 3'd3,
    ELB_LP_DECLINED = 3'd4
  } elb_lp_e;

  // Port arbiter QoS: minimum-bandwidth regulators and interference monitor (rtl/arb).
  // One regulator per port and direction (index 0 reads, 1 writes).
  localparam int unsigned ELB_QOS_RATE_W = 16;  // granules per regulation window
  localparam int unsigned ELB_QOS_BURST_W = 8;  // token bucket depth
  localparam int unsigned ELB_QOS_WIN_W = 16;  // regulation and monitor windows, core cycles
  localparam int unsigned ELB_INTF_CNT_W = 16;  // interference-monitor counts per window

  typedef struct packed {
    logic                       en;     // regulator enabled
    logic [ELB_QOS_RATE_W-1:0]  rate;   // granules per window, 0 = off
    logic [ELB_QOS_BURST_W-1:0] burst;  // bucket depth, 0 acts as 1
  } elb_qos_reg_cfg_t;

  typedef struct packed {
    logic [ELB_QOS_WIN_W-1:0]                  reg_window;   // regulation window, 0 = off
    elb_qos_reg_cfg_t [1:0][ELB_MAX_PORTS-1:0] regulator;    // [direction][port]
    logic                                      intf_en;      // boost enable
    logic                                      intf_irq_en;  // interrupt while boosted
    logic [ELB_QOS_WIN_W-1:0]                  intf_window;  // monitor window, 0 = off
    logic [ELB_INTF_CNT_W-1:0]                 intf_thr;     // gap threshold per window
  } elb_qos_cfg_t;

  // Safety monitor: fault reporting, CA parity replay, DFI watchdogs, error injection
  // (rtl/safety). fault_clr and the *_clr fields are one-cycle W1C pulses of the register file.
  localparam int unsigned ELB_FLT_SRC = 8;  // detector bits per fault class (flt_src of elb_safety)
  localparam int unsigned ELB_WDOG_NUM = 6;  // DFI handshake watchdogs (elb_wdog_e)
  localparam int unsigned ELB_PAR_RAMS = 4;  // RAM kinds with a parity status bit (elb_par_ram_e)

  // DFI handshake watchdogs: bit of WDOG_STATUS and DFI_TIMEOUT source.
  typedef enum logic [2:0] {
    ELB_WDOG_INIT        = 3'd0,  // dfi_init_complete after dfi_init_start
    ELB_WDOG_CTRLUPD     = 3'd1,  // dfi_ctrlupd_ack fallen before tctrlupd_max
    ELB_WDOG_PHYUPD      = 3'd2,  // dfi_phyupd_ack within tphyupd_resp of dfi_phyupd_req
    ELB_WDOG_LP          = 3'd3,  // dfi_lp_ack fallen after the low-power requests fell
    ELB_WDOG_RDDATA      = 3'd4,  // dfi_rddata_valid while read words are expected
    ELB_WDOG_PHYUPD_HOLD = 3'd5   // dfi_phyupd_req fallen within tphyupd_type of its ack
  } elb_wdog_e;

  // RAM kinds for parity status and parity injection (INJ_CTRL.RAM_SEL).
  typedef enum logic [1:0] {
    ELB_PAR_WSRAM = 2'd0,  // write data SRAM
    ELB_PAR_ROB   = 2'd1,  // read return buffers
    ELB_PAR_RBUF  = 2'd2,  // replay buffer
    ELB_PAR_AFIFO = 2'd3   // AXI async FIFOs of the port front ends
  } elb_par_ram_e;

  // AXI async FIFOs of a port, for the parity injection (INJ_CTRL.AFIFO_CH).
  localparam int unsigned ELB_AFIFO_NUM = 5;
  typedef enum logic [2:0] {
    ELB_AFIFO_AW = 3'd0,
    ELB_AFIFO_W  = 3'd1,
    ELB_AFIFO_AR = 3'd2,
    ELB_AFIFO_B  = 3'd3,
    ELB_AFIFO_R  = 3'd4
  } elb_afifo_e;

  typedef struct packed {
    logic                      replay_en;       // replay on ALERT_n
    logic [3:0]                retry_max;       // replays restarted by a further alert
    logic [7:0]                alert_window;    // issue -> ALERT_n seen, core cycles
    logic [15:0]               alert_timeout;   // longest ALERT_n low time, core cycles
    logic [23:0]               tmo_init;        // DFI watchdog bounds, core cycles, 0 = off
    logic [7:0]                tmo_rd;
    logic                      inj_sticky;      // injection on every event while enabled
    logic                      inj_addr_match;  // write-data injection only at inj_addr
    logic [2:0]                inj_beat;        // beat of the write-data injection
    logic [1:0]                inj_ram_sel;     // elb_par_ram_e of the parity injection
    logic [2:0]                inj_afifo_ch;    // elb_afifo_e of an async FIFO injection
    logic [2:0]                inj_afifo_port;  // port of an async FIFO injection
    logic [7:0]                inj_ca_count;    // commands with inverted CA parity (0 acts as 1)
    logic [31:0]               inj_data_mask;   // data bits 31..0 of the beat to invert
    logic [7:0]                inj_check_mask;  // check bits of the beat to invert
    logic [31:0]               inj_addr;        // granule address, packed as elb_ecc_log_t.addr
    logic                      bist_en;         // run the ECC boot self-test at init
    logic                      bist_inj;        // self-test failure injection (BIST_CTRL.INJECT)
    logic [ELB_NUM_FAULTS-1:0] fault_irq_en;    // interrupt enable per fault class
    logic [ELB_NUM_FAULTS-1:0] fault_clr;       // FAULT_STATUS written with 1 (pulse)
    logic [ELB_WDOG_NUM-1:0]   wdog_clr;        // WDOG_STATUS written with 1 (pulse)
    logic [ELB_PAR_RAMS-1:0]   par_clr;         // PARITY_STATUS written with 1 (pulse)
    logic                      inj_crc_arm;     // INJ_CRC.ARM written with 1 (pulse)
    logic [7:0]                inj_crc_count;   // writes whose CRC an arming inverts
    logic [ELB_MAX_LANES-1:0]  inj_crc_lanes;   // byte lanes whose CRC is inverted
    logic [3:0]                glitch_min;      // ALERT_n pulses below this (nCK): glitches
    logic [7:0]                crc_max;         // pulses up to this width (nCK): write CRC
    logic                      crc_retry_en;    // write-CRC retry (CRC_CTRL.RETRY_EN)
    logic [3:0]                crc_retry_max;   // retries before WRITE_CRC is uncorrectable
    logic [7:0]                crc_window;      // CRC window Wc, core cycles
  } elb_safety_cfg_t;

  // Statistics counters: snapshot, latency bucket edges (rtl/regs).
  localparam int unsigned ELB_LAT_BINS = 8;  // read-latency buckets per port
  localparam int unsigned ELB_LAT_W = 16;  // read latency and bucket edges, core cycles
  localparam int unsigned ELB_STAT_IDX_W = 8;  // return-buffer index in the statistics events
  // AXI bytes of one granule in the events: stat_bytes_w of the largest legal configuration
  // (64 beats of 64 bytes in one FIXED granule); elb_port checks its configuration against it.
  localparam int unsigned ELB_STAT_BYTES_W = 13;
  localparam int unsigned ELB_STAT_AR_W = 2;  // AR arrivals per core cycle in the events
  localparam int unsigned ELB_MAX_BANKS = ELB_MAX_RANKS << (ELB_MAX_BG_W + ELB_MAX_BA_W);

  typedef struct packed {
    logic [ELB_LAT_BINS-2:0][ELB_LAT_W-1:0] lat_edge;  // bucket edges, rising
  } elb_cnt_cfg_t;

  // Per-port statistics counters, in the order of their registers.
  typedef enum int unsigned {
    ELB_STAT_RD_GRAN = 0,
    ELB_STAT_RD_BYTES = 1,
    ELB_STAT_WR_GRAN = 2,
    ELB_STAT_WR_BYTES = 3,
    ELB_STAT_ROW_HIT = 4,
    ELB_STAT_ROW_MISS = 5,
    ELB_STAT_ROW_CONFLICT = 6
  } elb_port_stat_e;
  localparam int unsigned ELB_PORT_STATS = 7;

  // Sticky saturation flags of the statistics counter groups (STAT_SAT).
  typedef struct packed {
    logic grp_cap;
    logic [ELB_MAX_RANKS-1:0] rank_row;
    logic [ELB_MAX_PORTS-1:0] port_lat;
    logic [ELB_MAX_PORTS-1:0] port_row;
    logic [ELB_MAX_PORTS-1:0] port_bw;
  } elb_stat_sat_t;

  // Snapshot registers of the statistics counters, as read over APB.
  typedef struct packed {
    elb_stat_sat_t sat;
    logic [31:0] grp_cap;
    logic [ELB_MAX_RANKS-1:0][2:0][31:0] rank;  // hit, miss, conflict
    logic [ELB_MAX_PORTS-1:0][ELB_LAT_BINS-1:0][31:0] lat;
    logic [ELB_MAX_PORTS-1:0][ELB_PORT_STATS-1:0][31:0] port;  // elb_port_stat_e order
  } elb_stat_t;

  // Training sequencer (rtl/init): steps, TRAIN_STATUS.STEP, taps per rank and lane
  // (TRAIN_TAP[l][r]).
  localparam int unsigned ELB_TRAIN_STEPS = 3;
  localparam int unsigned ELB_TRAIN_CYC_W = 24;  // TRAIN_CYCLES

  typedef enum logic [1:0] {
    ELB_TRAIN_WRLVL  = 2'd0,  // write leveling
    ELB_TRAIN_RDGATE = 2'd1,  // read gate
    ELB_TRAIN_RDEYE  = 2'd2   // read data eye
  } elb_train_step_e;

  typedef enum logic [2:0] {
    ELB_TSTEP_IDLE   = 3'd0,  // not run since the last init start (or skipped)
    ELB_TSTEP_WRLVL  = 3'd1,
    ELB_TSTEP_RDGATE = 3'd2,
    ELB_TSTEP_RDEYE  = 3'd3,
    ELB_TSTEP_PASS   = 3'd4,
    ELB_TSTEP_FAIL   = 3'd5
  } elb_train_state_e;

  typedef struct packed {
    logic [ELB_TAP_W-1:0] rdeye;
    logic [ELB_TAP_W-1:0] rdgate;
    logic [ELB_TAP_W-1:0] wrlvl;
  } elb_train_tap_t;

  typedef struct packed {
    logic                                                  wrlvl_en;   // TRAIN_CTRL
    logic                                                  rdgate_en;
    logic                                                  rdeye_en;
    // TRAIN_TAP[l][r]: the taps in use, indexed [r][l]
    elb_train_tap_t [ELB_MAX_RANKS-1:0][ELB_MAX_LANES-1:0] tap;
  } elb_train_cfg_t;

  // ECC read-modify-write and write-back of corrected data (rtl/ecc, rtl/txn, rtl/dbuf).
  // Source of a pool entry: port request or one of the internal requesters. Reads of an
  // internal source never enter a port's return buffer.
  typedef enum logic [1:0] {
    ELB_SRC_PORT  = 2'd0,  // read or write of a port
    ELB_SRC_RMW   = 2'd1,  // read of a read-modify-write (buf_idx: its write's slot)
    ELB_SRC_SCRUB = 2'd2,  // patrol scrub read
    ELB_SRC_WB    = 2'd3   // write-back of a corrected granule (write pool)
  } elb_src_e;

  // Read-modify-write reads queued or in flight whose merge has not completed, at most.
  localparam int unsigned ELB_RMW_MAX = 4;
  // Top-level runs of the two scheduler levels (doc/units/txn.rst, "Wait of a high-priority
  // read"; doc/units/cmd.rst, "Order"). A read of class HIGH or REG at insertion is picked ahead
  // of every other request, in its bank and in the command pick. Per bank, after this many
  // consecutive column grants of such reads while a promoted, WAR-holding or RMW read or an
  // urgent write of the bank is eligible, the top level is off until a grant of another entry
  // of the bank: 8 covers the granules a port with eight 256-byte bursts outstanding has in one
  // bank under the reset address map (one per burst), and 8 row hits take 16 core cycles at
  // tCCD_L, short against the promotion timer.
  localparam int unsigned ELB_TOP_RUN_BANK = 8;
  // Command pick: after this many consecutive column grants of top-level requests while another
  // column request is eligible, the top key is off until a grant of another column request:
  // the bypass guard's limit, so a column request waits for at most one such run.
  localparam int unsigned ELB_TOP_RUN_CMD = 16;
  // Write-backs of corrected reads held by the ECC unit's queue (power of two), at most.
  localparam int unsigned ELB_WB_DEPTH = 4;

  typedef struct packed {
    logic       wb_en;     // write back the corrected line of a correctable port or scrub read
    logic [5:0] wb_quota;  // write data slots of the write-back requester
  } elb_rmw_cfg_t;

  // ECC patrol scrubber and error log (rtl/ecc). Scrub addresses are packed DRAM granule
  // addresses {rank, bg, ba, row, gcol}, right-aligned, as in elb_ecc_log_t. The *_clr fields are
  // one-cycle pulses of the register file (W1C bits and WO actions).
  localparam int unsigned ELB_SCRUB_INT_W = 24;  // scrub interval, core cycles
  localparam int unsigned ELB_SCRUB_ADDR_W = 32;  // packed granule address in the registers
  localparam int unsigned ELB_SCRUB_INFLIGHT = 2;  // scrub reads in flight, at most
  localparam int unsigned ELB_ECC_NUM_CLS = 4;  // error classes (elb_ecc_cls_e)
  localparam int unsigned ELB_ECC_IRQ_W = 5;  // ECC_IRQ_STATUS: one bit per class, scrub pass
  localparam int unsigned ELB_ECC_IRQ_PASS = 4;  // ECC_IRQ_STATUS bit of a completed scrub pass

  // Class of a logged ECC error, decided from the syndromes of all beats (doc/units/ecc.rst).
  typedef enum logic [1:0] {
    ELB_ECC_CLS_CE     = 2'd0,  // corrected
    ELB_ECC_CLS_UE     = 2'd1,  // other uncorrectable pattern
    ELB_ECC_CLS_ADDR   = 2'd2,  // every beat's syndrome a nonzero fold-space element
    ELB_ECC_CLS_POISON = 2'd3   // every beat's syndrome the poison pattern
  } elb_ecc_cls_e;

  // Record of one ECC error (the decoder's log output; first and last record of the log).
  typedef struct packed {
    logic         valid;
    logic         ue;
    elb_ecc_cls_e cls;
    logic [39:0]  addr;      // DRAM address packed as {rank, bg, ba, row, gcol}, right-aligned
    logic [7:0]   beat;      // beats in error (bit per beat)
    logic [7:0]   syndrome;  // syndrome of the first beat in error
  } elb_ecc_log_t;

  typedef struct packed {
    logic [ELB_SCRUB_INT_W-1:0]  interval;    // core cycles from one read to the next, 0 = off
    logic [ELB_SCRUB_INT_W-1:0]  age_limit;   // core cycles of waiting before escalation, 0 = off
    logic [ELB_SCRUB_ADDR_W-1:0] start_addr;  // first granule of the range
    logic [ELB_SCRUB_ADDR_W-1:0] end_addr;    // last granule of the range
    logic                        scrub_clr;   // SCRUB_CTRL.CLEAR: zero the scrub counts
    logic [ELB_ECC_IRQ_W-1:0]    irq_en;      // ECC_IRQ_ENABLE
    logic [ELB_ECC_IRQ_W-1:0]    irq_clr;     // ECC_IRQ_STATUS written with 1
    logic                        first_clr;   // ECC_LOG_STATUS.VALID written with 1
    logic                        last_clr;    // ECC_LAST_STATUS.VALID written with 1
    logic                        cnt_clr;     // ECC_LOG_CTRL.CLEAR: zero the class counts
  } elb_scrub_cfg_t;

  // Address firewall (rtl/port): region table, log records and status.
  localparam int unsigned ELB_FW_PAGE_LOG = 12;  // 4 KB region granularity
  localparam int unsigned ELB_FW_ADDR_W = 40;  // system address bits in the registers
  localparam int unsigned ELB_FW_PAGE_W = ELB_FW_ADDR_W - ELB_FW_PAGE_LOG;  // page number bits
  localparam int unsigned ELB_FW_REGION_W = $clog2(ELB_MAX_FW_REGIONS);
  localparam int unsigned ELB_FW_PORT_W = $clog2(ELB_MAX_PORTS);

  typedef struct packed {
    logic [ELB_MAX_PORTS-1:0] wr;     // write permission per port
    logic [ELB_MAX_PORTS-1:0] rd;     // read permission per port
    logic                     lock;   // region registers locked (in the register file)
    logic                     sec;    // secure only: AxPROT[1] = 1 is denied
    logic                     en;     // the region takes part in the decision
    logic [ELB_FW_PAGE_W-1:0] limit;  // last 4 KB page, inclusive
    logic [ELB_FW_PAGE_W-1:0] base;   // first 4 KB page
  } elb_fw_region_t;

  typedef struct packed {
    elb_fw_region_t [ELB_MAX_FW_REGIONS-1:0] region;
    logic                                    fault_ue;  // kind of fault class FIREWALL
    logic                                    log_clr;   // FW_LOG_STATUS.VALID written 1 (pulse)
    logic                                    lock_ign;  // a write to a locked register (pulse)
  } elb_fw_cfg_t;

  // One violation: a denied granule (fields wider than the configuration are zero-extended).
  typedef struct packed {
    logic                       valid;
    logic [ELB_FW_ADDR_W-1:0]   addr;    // system byte address of the granule's first beat
    logic [ELB_FW_PORT_W-1:0]   port;
    logic                       write;
    logic [2:0]                 prot;    // AxPROT of the burst
    logic [ELB_FW_REGION_W-1:0] region;  // deciding region (0 when none)
    logic [ELB_MAX_ID_W-1:0]    id;
  } elb_fw_evt_t;

  typedef struct packed {
    logic        valid;     // a violation since the last clear
    elb_fw_evt_t first;     // the first one since the clear
    elb_fw_evt_t last;      // the latest one
    logic [31:0] cnt;       // violations since the clear, saturating
    logic [31:0] lock_cnt;  // writes to locked registers since reset, saturating
  } elb_fw_sts_t;

  typedef struct packed {
    elb_timing_t tm;
    elb_dfi_cfg_t dfi;
    elb_map_cfg_t map;
    elb_port_cfg_t port;
    elb_sched_cfg_t sched;
    elb_init_cfg_t init;
    elb_maint_cfg_t maint;
    elb_pwr_cfg_t pwr;
    elb_qos_cfg_t qos;
    elb_safety_cfg_t safety;
    elb_cnt_cfg_t cnt;
    elb_train_cfg_t train;
    elb_rmw_cfg_t rmw;
    elb_scrub_cfg_t scrub;
    logic [ELB_NUM_FAULTS-1:0] fault_inject;  // error-injection requests (safety unit, later)
  } elb_csr_t;

  // ------------------------------------------------------------------------------------------
  // Unit status into the register block (read-only register values), one struct per unit.
  // ------------------------------------------------------------------------------------------
  // Transaction scheduler (rtl/txn).
  typedef struct packed {
    logic       drain;    // a write drain run is in progress
    logic [6:0] rd_used;  // valid read entries
    logic [6:0] wr_used;  // valid write entries
  } elb_sched_sts_t;

  typedef struct packed {
    logic [1:0][ELB_MAX_PORTS-1:0][31:0]          reg_cnt;  // regulated granules [dir][port]
    logic [ELB_MAX_PORTS-1:0][ELB_INTF_CNT_W-1:0] alone;    // standalone row hits, last window
    logic [ELB_MAX_PORTS-1:0][ELB_INTF_CNT_W-1:0] shared;   // shared row hits, last window
    logic [ELB_MAX_PORTS-1:0][ELB_INTF_CNT_W-1:0] gap;      // alone - shared (0 if negative)
    logic [ELB_MAX_PORTS-1:0]                     boost;    // boosted in this window
    logic                                         irq;      // interrupt level (boost, enabled)
  } elb_qos_sts_t;

  // Refresh and ZQ status (rtl/refresh).
  localparam int unsigned ELB_REF_OWED_W = 5;  // owed refreshes, two's complement, -8 to +15

  typedef struct packed {
    logic [ELB_MAX_RANKS-1:0][31:0] ref_cnt;  // REFs issued, saturating
    logic [ELB_MAX_RANKS-1:0][31:0] postpone_cnt;  // refreshes postponed, saturating
    logic [ELB_MAX_RANKS-1:0][31:0] pullin_cnt;  // refreshes pulled in, saturating
    logic [ELB_MAX_RANKS-1:0][ELB_REF_OWED_W-1:0] owed;  // refreshes owed (negative: ahead)
    logic [ELB_MAX_RANKS-1:0] deadline;  // owed count at the postponement limit
    logic [ELB_MAX_RANKS-1:0] zqcs_owed;  // a ZQCS is owed
    logic [15:0] ctrlupd_cnt;  // controller-update windows, saturating
    logic [15:0] phyupd_cnt;  // PHY updates, saturating
  } elb_ref_sts_t;

  typedef struct packed {
    elb_pwr_rank_e [ELB_MAX_RANKS-1:0] rank_state;  // power state per rank
    elb_qch_e                          qch_state;   // Q-channel
    elb_lp_e                           lp_state;    // DFI low-power handshake
    logic [ELB_MAX_RANKS-1:0][31:0]    pd_cyc;      // core cycles in power-down
    logic [ELB_MAX_RANKS-1:0][31:0]    sr_cyc;      // core cycles in self-refresh
    logic [ELB_MAX_RANKS-1:0][31:0]    pd_cnt;      // power-down entries
    logic [ELB_MAX_RANKS-1:0][31:0]    sr_cnt;      // self-refresh entries
  } elb_pwr_sts_t;

  typedef struct packed {
    logic [ELB_NUM_FAULTS-1:0]       fault_sts;        // FAULT_STATUS
    logic [ELB_NUM_FAULTS-1:0][31:0] fault_cnt;        // FAULT_CNT, saturating
    logic                            fault_irq;        // fault part of the interrupt (registered)
    logic                            replay_active;    // alert handling in progress
    logic                            stopped;          // safety_stop
    logic [3:0]                      replay_attempts;
    logic [7:0]                      replay_last_len;
    logic [7:0]                      rbuf_occupancy;
    logic [ELB_WDOG_NUM-1:0]         wdog_sts;         // WDOG_STATUS
    logic [2:0]                      inj_pend;         // ECC, CA parity, RAM parity armed
    logic [7:0]                      inj_count;
    logic [ELB_PAR_RAMS-1:0]         par_sts;          // PARITY_STATUS
    logic                            bist_done;
    logic                            bist_fail;
    logic [7:0]                      bist_step;
    logic [15:0]                     alert_crc_cnt;    // ALERT_CNT.CRC
    logic [15:0]                     alert_par_cnt;    // ALERT_CNT.PARITY
    logic [15:0]                     glitch_cnt;       // ALERT_STATUS.GLITCH
    logic [7:0]                      alert_width;      // ALERT_STATUS.LAST_WIDTH, nCK
    logic [1:0]                      alert_class;      // ALERT_STATUS.LAST_CLASS
    logic [15:0]                     crc_retries;      // CRC_STATUS.RETRIES
    logic [7:0]                      crc_ue_cnt;       // CRC_STATUS.UE
    logic [7:0]                      crc_retained;     // CRC_STATUS.RETAINED
    logic [31:0]                     crc_win_first;    // CRC_WIN_FIRST
    logic [31:0]                     crc_win_last;     // CRC_WIN_LAST
    logic                            crc_kind_ue;      // kind of WRITE_CRC (FAULT_CLASS bit 13)
  } elb_safety_sts_t;

  // DFI interface status: write CRC injection (INJ_CRC_STATUS).
  typedef struct packed {
    logic [7:0] crc_inj_remain;  // injections still armed
    logic [7:0] crc_inj_made;    // injections made, wrapping
  } elb_dfi_sts_t;

  typedef struct packed {
    elb_train_state_e step;  // TRAIN_STATUS.STEP
    logic [ELB_MAX_LANES-1:0] err_lanes;  // lanes that failed err_step
    logic [ELB_TRAIN_STEPS-1:0] err_step;  // the failing step (elb_train_step_e)
    logic timeout;  // a training wait timed out
    logic alert;  // failed on a CA parity alert
    logic [idx_w(ELB_MAX_RANKS)-1:0] rank;  // TRAIN_STATUS.RANK
    logic [3:0] repeats;  // steps repeated after an alert
    // TRAIN_EYE[l][r], indexed [r][l]
    logic [ELB_MAX_RANKS-1:0][ELB_MAX_LANES-1:0][ELB_TAP_W-1:0] eye_first;
    logic [ELB_MAX_RANKS-1:0][ELB_MAX_LANES-1:0][ELB_TAP_W-1:0] eye_last;
    logic [ELB_TRAIN_CYC_W-1:0] cycles;  // TRAIN_CYCLES
    logic [ELB_TRAIN_STEPS-1:0] tap_wr;  // load TRAIN_TAP field (pulse, step)
    logic [idx_w(ELB_MAX_RANKS)-1:0] tap_rank;  // the rank of the fields loaded
    logic [ELB_MAX_LANES-1:0][ELB_TAP_W-1:0] tap;  // the trained values loaded
  } elb_train_sts_t;

  typedef struct packed {
    logic [6:0]  rmw_wait;     // write entries whose read-modify-write read is queued or in flight
    logic        wb_pend;      // a corrected line is held for its write-back
    logic [31:0] rmw_cnt;      // merges completed, saturating
    logic [31:0] rmw_ue_cnt;   // merges of an uncorrectable read (slot poisoned), saturating
    logic [31:0] wb_cnt;       // write-backs inserted into the write pool, saturating
    logic [31:0] wb_drop_cnt;  // write-backs dropped, saturating
  } elb_rmw_sts_t;

  // Patrol scrubber status (elb_ecc_scrub).
  typedef struct packed {
    logic                                    active;     // on: interval nonzero, ECC enabled
    logic                                    waiting;    // a read offered, not yet taken
    logic [$clog2(ELB_SCRUB_INFLIGHT+1)-1:0] in_flight;  // reads taken, result not back
    logic [ELB_SCRUB_ADDR_W-1:0]             addr;       // granule of the next read
    logic [31:0]                             passes;     // passes completed, saturating
    logic [31:0]                             granules;   // results returned, saturating
    logic [31:0]                             ce;         // corrected results, saturating
    logic [31:0]                             ue;         // uncorrectable results, saturating
  } elb_scrub_walk_t;

  // Error log status (elb_ecc_log).
  typedef struct packed {
    elb_ecc_log_t                     first;      // first record, held until cleared
    logic                             first_ovf;  // a record arrived while it was held
    elb_ecc_log_t                     last;       // last record (valid: one since the clear)
    logic [ELB_ECC_NUM_CLS-1:0][31:0] cnt;        // records per class, saturating
    logic [ELB_ECC_IRQ_W-1:0]         irq_sts;    // ECC_IRQ_STATUS
    logic                             irq;        // interrupt level (registered)
  } elb_ecc_log_sts_t;

  typedef struct packed {
    elb_scrub_walk_t  walk;
    elb_ecc_log_sts_t log;
  } elb_scrub_sts_t;

  // Activation counting against row hammer (rtl/rhm). Not in csr: only the unit reads it.
  localparam int unsigned ELB_RHM_CNT_W = 21;  // counts, spillover and window ACT counts
  localparam int unsigned ELB_RHM_THR_W = 16;  // threshold
  localparam int unsigned ELB_RHM_WIN_W = 16;  // window, tREFI units

  typedef struct packed {
    logic                     en;         // count ACTs and trigger
    logic                     mode;       // 0 victim refresh, 1 extra REF
    logic [1:0]               blast;      // blast radius (0 acts as 1, 3 as 2)
    logic                     irq_en;     // interrupt of the alarm status
    logic [ELB_RHM_THR_W-1:0] threshold;  // trigger count (0 acts as 1)
    logic [ELB_RHM_WIN_W-1:0] window;     // tREFI expiries per window (0 acts as 1)
    logic                     alarm_clr;  // RHM_STATUS.ALARM written with 1 (pulse)
  } elb_rhm_cfg_t;

  typedef struct packed {
    logic                                        alarm;       // RHM_STATUS.ALARM
    logic                                        irq;         // alarm and its enable (registered)
    logic [ELB_MAX_RANKS-1:0]                    pend;        // a request queued or running
    logic [31:0]                                 alarm_cnt;   // triggers, saturating
    logic [31:0]                                 merge_cnt;   // merged triggers, saturating
    logic [31:0]                                 vic_cnt;     // victim pairs, saturating
    logic [ELB_MAX_RANKS-1:0][31:0]              xref_cnt;    // extra REFs per rank, saturating
    logic                                        last_valid;
    logic [ELB_MAX_ROW_W-1:0]                    last_row;
    logic [ELB_MAX_BA_W-1:0]                     last_ba;
    logic [ELB_MAX_BG_W-1:0]                     last_bg;
    logic [$clog2(ELB_MAX_RANKS)-1:0]            last_rank;
    logic [ELB_MAX_BANKS-1:0][ELB_RHM_CNT_W-1:0] act_cnt;     // ACTs per bank, last window
  } elb_rhm_sts_t;

  typedef struct packed {
    elb_sched_sts_t sched;
    elb_qos_sts_t qos;
    elb_ref_sts_t refresh;
    elb_pwr_sts_t pwr;
    elb_safety_sts_t safety;
    elb_dfi_sts_t dfi;
    elb_train_sts_t train;
    elb_rmw_sts_t rmw;
    elb_scrub_sts_t scrub;
    elb_fw_sts_t fw;
    elb_rhm_sts_t rhm;
  } elb_sts_t;

  // Events from the units into the register block's counters and status (one core cycle each).
  typedef struct packed {
    logic [ELB_MAX_PORTS-1:0] rd_gran;  // a read granule returned to the port's buffer
    logic [ELB_MAX_PORTS-1:0] wr_gran;  // a write granule issued to DRAM
    logic row_hit;  // column command issued without its own ACT
    logic row_miss;  // ACT issued for a queued request
    logic grp_cap_hit;  // a bank's grouping run reached the grouping cap
    // Statistics: port front ends (one cycle each, per port)
    logic [ELB_MAX_PORTS-1:0][ELB_STAT_AR_W-1:0] st_ar;  // AR bursts arrived in core_clk
    logic [ELB_MAX_PORTS-1:0] st_flush;  // the port flushes after its aresetn
    logic [ELB_MAX_PORTS-1:0] st_alloc;  // a read granule reserved a return-buffer entry
    logic [ELB_MAX_PORTS-1:0] st_alloc_first;  // ... and it is its burst's first granule
    logic [ELB_MAX_PORTS-1:0][ELB_STAT_IDX_W-1:0] st_alloc_idx;  // the reserved entry
    logic [ELB_MAX_PORTS-1:0] st_derr_first;  // a burst's first granule is a decode error
    logic [ELB_MAX_PORTS-1:0] st_rout;  // the return buffer offers a granule to the port
    logic [ELB_MAX_PORTS-1:0] st_rout_fire;  // ... and the port takes it (last R FIFO entry)
    logic [ELB_MAX_PORTS-1:0][ELB_STAT_IDX_W-1:0] st_rout_idx;  // its return-buffer entry
    logic [ELB_MAX_PORTS-1:0] st_rd;  // a read granule handed to the port arbiter
    logic [ELB_MAX_PORTS-1:0][ELB_STAT_BYTES_W-1:0] st_rd_bytes;  // its AXI bytes
    logic [ELB_MAX_PORTS-1:0] st_wr;  // a write granule handed to the port arbiter
    logic [ELB_MAX_PORTS-1:0][ELB_STAT_BYTES_W-1:0] st_wr_bytes;  // its AXI bytes
    // Statistics: issued commands
    logic st_col;  // RD, RDA, WR or WRA issued
    logic [$clog2(ELB_MAX_PORTS)-1:0] st_col_port;  // its port
    logic [$clog2(ELB_MAX_BANKS)-1:0] st_col_bank;  // its flat bank
    logic st_act;  // ACT issued (st_row_bank)
    logic st_pre;  // single-bank PRE issued (st_row_bank)
    logic [$clog2(ELB_MAX_BANKS)-1:0] st_row_bank;  // flat bank of st_act / st_pre
    logic [ELB_NUM_FAULTS-1:0] fault;  // detector pulses, indexed by elb_fault_e
  } elb_event_t;

endpackage : elb_pkg
