// elb_typedefs.svh: datapath structs of Elbe-DDRC whose widths follow the configuration.
// `ELB_TYPEDEFS(C) declares, in the scope where it is expanded (a module), the localparams ELB_*_W
// and the struct types below for configuration C (an elb_pkg::elb_cfg_t constant). The top level
// expands it once and passes the types to the units as type parameters; a unit testbench expands
// it for its own configuration. Field meanings are in doc/architecture.rst, section "Interfaces".
`ifndef ELB_TYPEDEFS_SVH
`define ELB_TYPEDEFS_SVH

`define ELB_TYPEDEFS(C) \
  localparam int unsigned ELB_PORT_W = elb_pkg::port_w(C); \
  localparam int unsigned ELB_ID_W = C.axi_id_w; \
  localparam int unsigned ELB_RANK_W = elb_pkg::rank_w(C); \
  localparam int unsigned ELB_BG_W = elb_pkg::bg_w(C); \
  localparam int unsigned ELB_BA_W = elb_pkg::ba_w(C); \
  localparam int unsigned ELB_BANK_W = elb_pkg::bank_w(C); \
  localparam int unsigned ELB_ROW_W = C.row_w; \
  localparam int unsigned ELB_GCOL_W = elb_pkg::gcol_w(C); \
  localparam int unsigned ELB_GRAN_BITS = elb_pkg::gran_bits(C); \
  localparam int unsigned ELB_GRAN_BYTES = elb_pkg::gran_bytes(C); \
  localparam int unsigned ELB_BURST_W = elb_pkg::burst_w(C); \
  localparam int unsigned ELB_ENTRY_W = elb_pkg::entry_w(C); \
  localparam int unsigned ELB_BUF_W = elb_pkg::buf_idx_w(C); \
  localparam int unsigned ELB_WSLOT_W = elb_pkg::wslot_w(C); \
  localparam int unsigned ELB_ROB_W = elb_pkg::rob_idx_w(C); \
  localparam int unsigned ELB_TS_W = C.ts_w; \
  /* Granule address in DRAM terms; equal addresses mean the same granule. */ \
  typedef struct packed { \
    logic [ELB_RANK_W-1:0] rank; \
    logic [ELB_BG_W-1:0] bg; \
    logic [ELB_BA_W-1:0] ba; \
    logic [ELB_ROW_W-1:0] row; \
    logic [ELB_GCOL_W-1:0] col; \
  } elb_dram_addr_t; \
  /* Granule request: port front end -> port arbiter -> transaction pools. */ \
  typedef struct packed { \
    logic [ELB_PORT_W-1:0] port; \
    logic [ELB_ID_W-1:0] id; \
    logic [elb_pkg::ELB_QOS_W-1:0] qos; \
    elb_pkg::elb_qos_cls_e cls; \
    elb_dram_addr_t addr; \
    logic [ELB_BUF_W-1:0] buf_idx; \
    logic full; \
    logic excl; \
  } elb_req_t; \
  /* Per-bank candidate: transaction scheduler -> bank machine. */ \
  typedef struct packed { \
    logic write; \
    logic hp; \
    logic more_hits; \
    elb_pkg::elb_src_e src;  /* port request or internal requester */ \
    logic [ELB_PORT_W-1:0] port; \
    logic [ELB_BUF_W-1:0] buf_idx; \
    logic [ELB_ENTRY_W-1:0] entry; \
    logic [ELB_TS_W-1:0] ts; \
    elb_dram_addr_t addr; \
  } elb_sched_req_t; \
  /* Per-bank candidate in index form: transaction scheduler -> bank machine. */ \
  typedef struct packed { \
    logic write;  /* entry of the write pool, else of the read pool */ \
    logic hp;  /* high-priority, promoted or regulated read; urgent write */ \
    logic top;  /* read of class HIGH or REG at insertion (the pick's top level) */ \
    logic row_hit;  /* the entry's row-hit bit: it hits the bank's open row */ \
    logic more_hits;  /* another queued entry of the bank hits the open row */ \
    logic grp;  /* the entry is a row hit of the bank's grouping source */ \
    logic [ELB_TS_W-1:0] ts;  /* insertion time stamp: the wrap-safe age key */ \
    logic [ELB_ENTRY_W-1:0] entry; \
  } elb_cand_t; \
  /* Bank command request in index form: bank machine -> command scheduler. */ \
  typedef struct packed { \
    elb_pkg::elb_cmd_e cmd;  /* ACT, PRE, RD, RDA, WR, WRA */ \
    logic vic;  /* victim-refresh ACT or PRE (row of elb_rhm, not counted by it) */ \
    logic write; \
    logic hp; \
    logic [ELB_TS_W-1:0] ts; \
    logic [ELB_ENTRY_W-1:0] entry; \
  } elb_bank_req_t; \
  /* Granted bank command in index form, registered in the command scheduler: */ \
  /* -> bank machines, transaction scheduler (retirement, pool read, grouping). */ \
  typedef struct packed { \
    logic valid; \
    elb_pkg::elb_cmd_e cmd; \
    logic vic;  /* victim-refresh ACT or PRE */ \
    logic write; \
    logic [ELB_BANK_W-1:0] bank; \
    logic [ELB_ENTRY_W-1:0] entry; \
  } elb_gnt_t; \
  /* Command request: bank machine -> command scheduler. */ \
  typedef struct packed { \
    elb_pkg::elb_cmd_e cmd; \
    elb_sched_req_t req; \
  } elb_bank_cmd_t; \
  /* Issued column command: command scheduler -> DFI, transaction scheduler, bank machines. */ \
  typedef struct packed { \
    logic valid; \
    elb_pkg::elb_cmd_e cmd; \
    logic [elb_pkg::ELB_SLIP_W-1:0] slip;  /* write delay from the column phase, nCK */ \
    elb_sched_req_t req; \
  } elb_col_issue_t; \
  /* Issued row-slot command (ACT, PRE, PREA, REF, MRS, ZQ, power): same consumers. */ \
  typedef struct packed { \
    logic valid; \
    elb_pkg::elb_cmd_e cmd; \
    logic maint; \
    logic vic;  /* victim-refresh ACT or PRE of a bank machine (maint = 0) */ \
    logic [C.num_ranks-1:0] cs; \
    logic [ELB_BANK_W-1:0] bank; \
    logic [ELB_BG_W-1:0] bg; \
    logic [ELB_BA_W-1:0] ba; \
    logic [elb_pkg::ELB_DFI_ADDR_W-1:0] a; \
  } elb_row_issue_t; \
  /* Maintenance command request: refresh, power, init, safety -> command scheduler. */ \
  typedef struct packed { \
    elb_pkg::elb_cmd_e cmd; \
    logic [C.num_ranks-1:0] cs; \
    logic [ELB_BG_W-1:0] bg; \
    logic [ELB_BA_W-1:0] ba; \
    logic [elb_pkg::ELB_DFI_ADDR_W-1:0] a; \
  } elb_maint_req_t; \
  /* Write data granule: port front end -> write data SRAM. */ \
  typedef struct packed { \
    logic [ELB_WSLOT_W-1:0] slot; \
    logic poison; \
    logic [ELB_GRAN_BYTES-1:0] strb; \
    logic [ELB_GRAN_BITS-1:0] data; \
  } elb_wd_t; \
  /* Write data read request: DFI write path -> write data SRAM. */ \
  typedef struct packed { \
    logic [ELB_WSLOT_W-1:0] slot; \
    logic free; \
    elb_dram_addr_t addr; \
  } elb_wrd_req_t; \
  /* Write data read result: write data SRAM -> ECC encoder (ELB_WRD_LAT after the request). */ \
  typedef struct packed { \
    logic perr; \
    logic poison; \
    elb_dram_addr_t addr; \
    logic [ELB_GRAN_BYTES-1:0] strb; \
    logic [ELB_GRAN_BITS-1:0] data; \
  } elb_wrd_t; \
  /* Coded write burst: ECC encoder -> DFI write path (ELB_ENC_LAT). Beat b, lane l: */ \
  /* data[b*beat_w +: beat_w], mask[b*lanes + l] = 1 masks the byte (DM). */ \
  typedef struct packed { \
    logic [ELB_BURST_W/8-1:0] mask; \
    logic [ELB_BURST_W-1:0] data; \
  } elb_wrd_coded_t; \
  /* Raw read burst: DFI read path -> ECC decoder, with its destination. */ \
  typedef struct packed { \
    elb_pkg::elb_src_e src; \
    logic [ELB_PORT_W-1:0] port; \
    logic [ELB_BUF_W-1:0] buf_idx; \
    elb_dram_addr_t addr; \
    logic [ELB_BURST_W-1:0] data; \
  } elb_rd_raw_t; \
  /* Corrected read granule: ECC decoder -> return buffer of its port, or the internal */ \
  /* requester of src (ELB_DEC_LAT). */ \
  typedef struct packed { \
    elb_pkg::elb_src_e src; \
    logic [ELB_PORT_W-1:0] port; \
    logic [ELB_BUF_W-1:0] buf_idx; \
    logic ce; \
    logic ue; \
    logic [ELB_GRAN_BITS-1:0] data; \
  } elb_rd_fill_t; \
  /* Return-buffer granule leaving for the port, in per-ID order. */ \
  typedef struct packed { \
    logic [ELB_ROB_W-1:0] idx; \
    logic err; \
    logic [ELB_GRAN_BITS-1:0] data; \
  } elb_rob_out_t; \
  /* Read forwarding from the write data SRAM: transaction scheduler -> data buffers. */ \
  typedef struct packed { \
    logic [ELB_WSLOT_W-1:0] slot; \
    logic [ELB_PORT_W-1:0] port; \
    logic [ELB_ROB_W-1:0] buf_idx; \
  } elb_fwd_req_t;

`endif  // ELB_TYPEDEFS_SVH
