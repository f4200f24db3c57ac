/*
 * elb_ddrc_drv.h: bring-up driver of the Elbe-DDRC memory controller.
 *
 * The driver reaches the registers only through the caller's access callbacks, so it runs on any
 * bus or in a simulation. It follows the firmware order of doc/registers.rst:
 *   1. timing set, mode registers, init waits, ranks, address map, ports and interrupt enable,
 *   2. INIT_CTRL.START (applies the timing set, then runs the power-up sequence),
 *   3. wait for the training-done interrupt (or poll IRQ_STATUS), check and clear it,
 *   4. enable the ports.
 * No mode-register bit is set by the driver or the hardware: the caller supplies every MR value.
 */
#ifndef ELB_DDRC_DRV_H
#define ELB_DDRC_DRV_H

#include <stdint.h>

#include "elb_ddrc_regs.h"

/* Register access callbacks; offset is the byte offset from the block's APB base. */
typedef struct {
  void *ctx;
  void (*write32)(void *ctx, uint32_t offset, uint32_t value);
  uint32_t (*read32)(void *ctx, uint32_t offset);
  /* Optional: blocks until the interrupt line is high or the timeout passes; returns 0 when the
   * interrupt was seen. NULL: the driver polls IRQ_STATUS instead. */
  int (*wait_irq)(void *ctx, uint32_t timeout);
} elb_ddrc_io_t;

/* DDR4 timing parameters in DRAM clocks (nCK), as the DDR4 standard states them. */
typedef struct {
  uint16_t rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, wtr_s, wtr_l, wr, rtp;
  uint16_t rtrs;    /* rank-to-rank switching gap */
  uint16_t rtw_gap; /* read-to-write bus turnaround gap */
  uint16_t mrd, mod, xp, cke, zqcs, rfc, refi, xpr, xs, xsdll, zqinit, zqoper;
  uint16_t cl, cwl, al, pl; /* must match the values programmed into MR0, MR2, MR1, MR5 */
} elb_ddrc_timing_t;

/* DFI latencies: wrlat, wrdata, rddata_en in nCK, rdlat_max in core cycles. */
typedef struct {
  uint8_t wrlat, wrdata, rddata_en, rdlat_max;
  uint8_t parity_en; /* drive CA parity (program MR5 and pl to match) */
  /* ODT per target rank: bit 2t + r drives rank r's ODT for a write / read to rank t, from
   * delay nCK after the command for len nCK (doc/registers.rst, "ODT per target rank"). */
  uint8_t odt_wr_map, odt_rd_map;
  uint8_t odt_wr_delay, odt_wr_len, odt_rd_delay, odt_rd_len;
  /* Write CRC: 10-UI write bursts (program MR2 A12 to match; odt_wr_len one nCK longer). */
  uint8_t wr_crc_en;
} elb_ddrc_dfi_t;

/* Address map: system address bit index for each DRAM address bit. */
typedef struct {
  uint8_t rank_sel;
  uint8_t bg_sel[2];
  uint8_t ba_sel[2];
  uint8_t row_sel[18];
  uint8_t col_sel[8];       /* granule column bits (DRAM column bits 9:3) */
  uint8_t bg_xor_en[2];     /* XOR a row bit into each bank-group bit */
  uint8_t bg_xor_row[2];
  uint8_t ba_xor_en[2];
  uint8_t ba_xor_row[2];
  uint16_t capacity_mib;    /* decode error at or above this many MiB */
} elb_ddrc_map_t;

typedef struct {
  elb_ddrc_timing_t tm;
  elb_ddrc_dfi_t dfi;
  uint32_t mr[ELB_DDRC_MR_COUNT0][ELB_DDRC_MR_COUNT1]; /* MR0..MR6 per rank, 18 bits each */
  uint32_t rank_en;      /* populated ranks, bit per rank */
  uint32_t ecc_en;       /* ECC check and correction on reads */
  uint32_t reset_cycles; /* RESET_n low at power-up, core cycles */
  uint32_t cke_cycles;   /* RESET_n high to CKE high, core cycles */
  const elb_ddrc_map_t *map; /* NULL: keep the reset address map */
  uint32_t port_en;      /* ports enabled after bring-up, bit per port */
  uint32_t alert_window; /* CA parity: core cycles from a command to its ALERT_n seen by the
                          * controller (PHY command delay + PL + tPAR_ALERT_ON + PHY alert delay,
                          * plus 1); 0 keeps the reset value. Used when dfi.parity_en is set. */
  uint32_t crc_retry;    /* write CRC (dfi.wr_crc_en): 1 retries a write-CRC error (retention of
                          * issued writes for crc_window); MR[r][5] then keeps A3 = 0 */
  uint32_t crc_window;   /* core cycles from a write's issue to its CRC ALERT_n in the input
                          * register (PHY command delay, WL, 10-UI burst, tCRC_ALERT max, slip,
                          * PHY alert delay, plus 2); 0 keeps the reset value */
} elb_ddrc_cfg_t;

/* Return codes */
#define ELB_DDRC_OK 0
#define ELB_DDRC_ERR_TIMEOUT (-1) /* no training-done interrupt / apply within the limit */
#define ELB_DDRC_ERR_INIT (-2)    /* FAULT_STATUS.INIT, .BIST or .DFI_TIMEOUT set (a late
                                   * dfi_init_complete is WDOG_STATUS.INIT): init failed */
#define ELB_DDRC_ERR_ID (-3)      /* ID register does not identify Elbe-DDRC */
#define ELB_DDRC_ERR_ARG (-4)     /* argument outside the configuration or misaligned */
#define ELB_DDRC_ERR_LOCKED (-5)  /* firewall register locked: the write was ignored */

/* Writes the shadowed timing set (active only after an apply or init start). */
void elb_ddrc_write_timing(const elb_ddrc_io_t *io, const elb_ddrc_timing_t *tm,
                           const elb_ddrc_dfi_t *dfi);

/* Full bring-up in the firmware order. limit: poll count (or wait_irq timeout). */
int elb_ddrc_bringup(const elb_ddrc_io_t *io, const elb_ddrc_cfg_t *cfg, uint32_t limit);

/* Timing change in operation: ports off, write, apply (waits for quiesce), ports back on. */
int elb_ddrc_retime(const elb_ddrc_io_t *io, const elb_ddrc_timing_t *tm,
                    const elb_ddrc_dfi_t *dfi, uint32_t limit);

/* Training results of one rank (doc/registers.rst, "Training"): the trained taps of each lane
 * (TRAIN_TAP[l][rank]) and its read-eye edges (TRAIN_EYE[l][rank]). */
typedef struct {
  uint8_t wrlvl, rdgate, rdeye; /* taps in use (trained, or as programmed for a skipped step) */
  uint8_t eye_first, eye_last;  /* first passing window of the rank's last eye sweep */
} elb_ddrc_train_lane_t;

/* Reads lanes (at most ELB_DDRC_TRAIN_TAP_COUNT0) of rank into res; ELB_DDRC_ERR_ARG for a rank
 * or lane count outside the register map. */
int elb_ddrc_train_read(const elb_ddrc_io_t *io, uint32_t rank, uint32_t lanes,
                        elb_ddrc_train_lane_t *res);

/* One consistent set of statistics counters (doc/units/regs.rst, "Statistics counters"). */
typedef struct {
  uint32_t sat;     /* STAT_SAT: saturation flags per group */
  uint32_t grp_cap; /* grouping runs that reached the cap */
  uint32_t rank[ELB_DDRC_STAT_RANK_HIT_COUNT][3]; /* row hit, miss, conflict per rank */
  uint32_t rd_gran[ELB_DDRC_STAT_RD_GRAN_COUNT], rd_bytes[ELB_DDRC_STAT_RD_GRAN_COUNT];
  uint32_t wr_gran[ELB_DDRC_STAT_RD_GRAN_COUNT], wr_bytes[ELB_DDRC_STAT_RD_GRAN_COUNT];
  uint32_t row[ELB_DDRC_STAT_RD_GRAN_COUNT][3]; /* row hit, miss, conflict per port */
  uint32_t lat[ELB_DDRC_STAT_LAT_BIN_COUNT0][ELB_DDRC_STAT_LAT_BIN_COUNT1]; /* buckets per port */
} elb_ddrc_stat_t;

/* Takes a snapshot (clear_live != 0: the live counters restart, so successive calls give
 * intervals) and reads the snapshot of the first nports ports into st. */
void elb_ddrc_stat_read(const elb_ddrc_io_t *io, int clear_live, uint32_t nports,
                        elb_ddrc_stat_t *st);

/* Patrol scrubber (doc/units/ecc.rst, "Patrol scrubber"): reads the packed granule addresses
 * first to last, one every interval core cycles (0: scrubber off). A read that has waited
 * age_limit core cycles at the lowest priority is raised to normal priority at the read pool (0:
 * never raised; under port read load a pass then has no time bound). The scrubber is stopped
 * first, so the walk restarts at first. */
void elb_ddrc_scrub_start(const elb_ddrc_io_t *io, uint32_t first, uint32_t last,
                          uint32_t interval, uint32_t age_limit);

/* Write-back of corrected reads: on or off, and the write data slots its requester may hold
 * (at least the queue depth of 4 lets every queued write-back hold its slot). */
void elb_ddrc_wb_config(const elb_ddrc_io_t *io, int enable, uint32_t quota);

/* One address firewall region (doc/registers.rst, "Address firewall"). Addresses are system
 * (AXI) byte addresses: base is 4 KB aligned, limit is the region's last byte (limit + 1 is 4 KB
 * aligned). Region 0 is the background: its base and limit are ignored. */
typedef struct {
  uint64_t base;
  uint64_t limit;
  uint8_t rd_ports;    /* read permission, bit per port */
  uint8_t wr_ports;    /* write permission, bit per port */
  uint8_t secure_only; /* deny accesses with AxPROT[1] = 1 (non-secure) */
  uint8_t enable;
  uint8_t lock;        /* lock the region's registers until reset */
} elb_ddrc_fw_region_t;

/* Programs region r: base and limit first, then the attributes (enable and lock last, in the
 * same write), and reads the attributes back. Returns ELB_DDRC_ERR_ARG for a region at or above
 * FW_CTRL.REGIONS or misaligned bounds, ELB_DDRC_ERR_LOCKED when the region (or the whole table)
 * is locked and kept its old values. A region written while its port traffic runs takes effect
 * at once, granule by granule; stop the traffic first for a clean switch. */
int elb_ddrc_fw_region_set(const elb_ddrc_io_t *io, uint32_t r, const elb_ddrc_fw_region_t *reg);

/* One logged violation (a denied granule). */
typedef struct {
  uint64_t addr;   /* system byte address of the granule's first beat */
  uint32_t port;
  uint32_t write;  /* 1 write, 0 read */
  uint32_t prot;   /* AxPROT; bit 1 = non-secure */
  uint32_t region; /* deciding region (0 when none) */
  uint32_t id;     /* AXI ID */
} elb_ddrc_fw_rec_t;

typedef struct {
  int valid;           /* a violation since the last clear: first and last hold records */
  uint32_t count;      /* violations since the last clear, saturating */
  uint32_t lock_count; /* writes refused by a lock since reset, saturating */
  elb_ddrc_fw_rec_t first, last;
} elb_ddrc_fw_log_t;

/* Reads the violation log; clear != 0 then clears it (FW_LOG_STATUS.VALID). The registers are
 * read one after the other: a violation between the reads may show in last and count but not
 * in a record read before it, and one between the last read and the clear is lost from the
 * count (it still raises the FIREWALL fault). */
void elb_ddrc_fw_log_read(const elb_ddrc_io_t *io, int clear, elb_ddrc_fw_log_t *log);

/* Sets the global firewall lock (FW_CTRL.LOCK, with the fault kind ue != 0: uncorrectable). */
void elb_ddrc_fw_lock_all(const elb_ddrc_io_t *io, int ue);

/* Activation counting against row hammer (doc/registers.rst, "Activation counting"). */
typedef struct {
  uint32_t enable;
  uint32_t extra_ref; /* mitigation: 0 victim refresh of the neighbouring rows, 1 extra REF */
  uint32_t blast;     /* blast radius: 1 (rows r +- 1) or 2 (also r +- 2) */
  uint32_t irq;       /* interrupt on RHM_STATUS.ALARM */
  uint32_t threshold; /* ACTs of a tracked row that trigger its mitigation, 1 to 65535 */
  uint32_t window;    /* table reset period in refresh intervals (8192: 64 ms at 7.8 us) */
} elb_ddrc_rhm_cfg_t;

/* Writes threshold and window, then RHM_CTRL (enable in the same write as mode and radius).
 * The fields are not shadowed and take effect at once. */
void elb_ddrc_rhm_config(const elb_ddrc_io_t *io, const elb_ddrc_rhm_cfg_t *cfg);

typedef struct {
  int alarm;              /* a row reached the threshold since the last clear */
  uint32_t pend;          /* per rank: a mitigation queued or running */
  uint32_t alarms;        /* triggers, merged ones included */
  uint32_t merged;        /* triggers merged into a request not yet started */
  uint32_t victim_pairs;  /* victim ACT/PRE pairs completed */
  uint32_t extra_ref[ELB_DDRC_RHM_XREF_CNT_COUNT]; /* extra REFs per rank */
  int last_valid;
  uint32_t last_rank, last_bg, last_ba, last_row; /* aggressor of the last trigger */
} elb_ddrc_rhm_sts_t;

/* Reads the status and counters; clear_alarm != 0 then clears RHM_STATUS.ALARM (a trigger
 * between the read and the clear sets it again only if it comes after the clear). */
void elb_ddrc_rhm_status_read(const elb_ddrc_io_t *io, int clear_alarm, elb_ddrc_rhm_sts_t *st);

/* ACTs of flat bank b ((rank * bank groups + bg) * 4 + ba) in the last completed window. */
uint32_t elb_ddrc_rhm_act_count(const elb_ddrc_io_t *io, uint32_t b);

#endif /* ELB_DDRC_DRV_H */
