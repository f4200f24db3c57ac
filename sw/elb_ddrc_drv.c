/*
 * elb_ddrc_drv.c: bring-up driver of the Elbe-DDRC memory controller (see elb_ddrc_drv.h).
 * Register offsets and fields come from elb_ddrc_regs.h, generated from the register table.
 */
#include "elb_ddrc_drv.h"

#define FLD(v, name) ((uint32_t)ELB_DDRC_FIELD((v), name##_SHIFT, name##_MASK))
/* Fault classes that end the bring-up: initialization or training failed (INIT), ECC boot
 * self-test failed (BIST), a DFI handshake late (DFI_TIMEOUT: the one detector of a late
 * dfi_init_complete is the INIT watchdog, DFI_TMO_INIT). */
#define INIT_FAULTS                                                      \
  (ELB_DDRC_FAULT_STATUS_INIT_MASK | ELB_DDRC_FAULT_STATUS_BIST_MASK | \
   ELB_DDRC_FAULT_STATUS_DFI_TIMEOUT_MASK)

static void wr(const elb_ddrc_io_t *io, uint32_t off, uint32_t val)
{
  io->write32(io->ctx, off, val);
}

static uint32_t rd(const elb_ddrc_io_t *io, uint32_t off)
{
  return io->read32(io->ctx, off);
}

void elb_ddrc_write_timing(const elb_ddrc_io_t *io, const elb_ddrc_timing_t *tm,
                           const elb_ddrc_dfi_t *dfi)
{
  wr(io, ELB_DDRC_T_RCD_OFFSET, tm->rcd);
  wr(io, ELB_DDRC_T_RP_OFFSET, tm->rp);
  wr(io, ELB_DDRC_T_RAS_OFFSET, tm->ras);
  wr(io, ELB_DDRC_T_RC_OFFSET, tm->rc);
  wr(io, ELB_DDRC_T_RRD_S_OFFSET, tm->rrd_s);
  wr(io, ELB_DDRC_T_RRD_L_OFFSET, tm->rrd_l);
  wr(io, ELB_DDRC_T_FAW_OFFSET, tm->faw);
  wr(io, ELB_DDRC_T_CCD_S_OFFSET, tm->ccd_s);
  wr(io, ELB_DDRC_T_CCD_L_OFFSET, tm->ccd_l);
  wr(io, ELB_DDRC_T_WTR_S_OFFSET, tm->wtr_s);
  wr(io, ELB_DDRC_T_WTR_L_OFFSET, tm->wtr_l);
  wr(io, ELB_DDRC_T_WR_OFFSET, tm->wr);
  wr(io, ELB_DDRC_T_RTP_OFFSET, tm->rtp);
  wr(io, ELB_DDRC_T_RTRS_OFFSET, tm->rtrs);
  wr(io, ELB_DDRC_T_RTW_GAP_OFFSET, tm->rtw_gap);
  wr(io, ELB_DDRC_T_MRD_OFFSET, tm->mrd);
  wr(io, ELB_DDRC_T_MOD_OFFSET, tm->mod);
  wr(io, ELB_DDRC_T_XP_OFFSET, tm->xp);
  wr(io, ELB_DDRC_T_CKE_OFFSET, tm->cke);
  wr(io, ELB_DDRC_T_ZQCS_OFFSET, tm->zqcs);
  wr(io, ELB_DDRC_T_RFC_OFFSET, tm->rfc);
  wr(io, ELB_DDRC_T_REFI_OFFSET, tm->refi);
  wr(io, ELB_DDRC_T_XPR_OFFSET, tm->xpr);
  wr(io, ELB_DDRC_T_XS_OFFSET, tm->xs);
  wr(io, ELB_DDRC_T_XSDLL_OFFSET, tm->xsdll);
  wr(io, ELB_DDRC_T_ZQINIT_OFFSET, tm->zqinit);
  wr(io, ELB_DDRC_T_ZQOPER_OFFSET, tm->zqoper);
  wr(io, ELB_DDRC_T_CL_OFFSET, tm->cl);
  wr(io, ELB_DDRC_T_CWL_OFFSET, tm->cwl);
  wr(io, ELB_DDRC_T_AL_OFFSET, tm->al);
  wr(io, ELB_DDRC_T_PL_OFFSET, tm->pl);
  wr(io, ELB_DDRC_DFI_WRLAT_OFFSET, dfi->wrlat);
  wr(io, ELB_DDRC_DFI_WRDATA_OFFSET, dfi->wrdata);
  wr(io, ELB_DDRC_DFI_RDDATA_EN_OFFSET, dfi->rddata_en);
  wr(io, ELB_DDRC_DFI_RDLAT_MAX_OFFSET, dfi->rdlat_max);
  wr(io, ELB_DDRC_DFI_CTRL_OFFSET,
     FLD(dfi->parity_en, ELB_DDRC_DFI_CTRL_PARITY_EN) |
         FLD(dfi->wr_crc_en, ELB_DDRC_DFI_CTRL_WR_CRC_EN) |
         FLD(dfi->odt_wr_map, ELB_DDRC_DFI_CTRL_ODT_WR_MAP) |
         FLD(dfi->odt_rd_map, ELB_DDRC_DFI_CTRL_ODT_RD_MAP) |
         FLD(dfi->odt_wr_delay, ELB_DDRC_DFI_CTRL_ODT_WR_DELAY) |
         FLD(dfi->odt_wr_len, ELB_DDRC_DFI_CTRL_ODT_WR_LEN) |
         FLD(dfi->odt_rd_delay, ELB_DDRC_DFI_CTRL_ODT_RD_DELAY) |
         FLD(dfi->odt_rd_len, ELB_DDRC_DFI_CTRL_ODT_RD_LEN));
}

void elb_ddrc_stat_read(const elb_ddrc_io_t *io, int clear_live, uint32_t nports,
                        elb_ddrc_stat_t *st)
{
  uint32_t p, r, b;
  if (nports > ELB_DDRC_STAT_RD_GRAN_COUNT) nports = ELB_DDRC_STAT_RD_GRAN_COUNT;
  /* One write copies every counter at once; the snapshot holds until the next one. */
  wr(io, ELB_DDRC_STAT_CTRL_OFFSET,
     FLD(1u, ELB_DDRC_STAT_CTRL_SNAP) | FLD(clear_live ? 1u : 0u, ELB_DDRC_STAT_CTRL_CLEAR_ON_SNAP));
  st->sat = rd(io, ELB_DDRC_STAT_SAT_OFFSET);
  st->grp_cap = rd(io, ELB_DDRC_STAT_GRP_CAP_OFFSET);
  for (r = 0; r < ELB_DDRC_STAT_RANK_HIT_COUNT; r++) {
    st->rank[r][0] = rd(io, ELB_DDRC_STAT_RANK_HIT_OFFSET(r));
    st->rank[r][1] = rd(io, ELB_DDRC_STAT_RANK_MISS_OFFSET(r));
    st->rank[r][2] = rd(io, ELB_DDRC_STAT_RANK_CONFLICT_OFFSET(r));
  }
  for (p = 0; p < nports; p++) {
    st->rd_gran[p] = rd(io, ELB_DDRC_STAT_RD_GRAN_OFFSET(p));
    st->rd_bytes[p] = rd(io, ELB_DDRC_STAT_RD_BYTES_OFFSET(p));
    st->wr_gran[p] = rd(io, ELB_DDRC_STAT_WR_GRAN_OFFSET(p));
    st->wr_bytes[p] = rd(io, ELB_DDRC_STAT_WR_BYTES_OFFSET(p));
    st->row[p][0] = rd(io, ELB_DDRC_STAT_ROW_HIT_OFFSET(p));
    st->row[p][1] = rd(io, ELB_DDRC_STAT_ROW_MISS_OFFSET(p));
    st->row[p][2] = rd(io, ELB_DDRC_STAT_ROW_CONFLICT_OFFSET(p));
    for (b = 0; b < ELB_DDRC_STAT_LAT_BIN_COUNT1; b++) {
      st->lat[p][b] = rd(io, ELB_DDRC_STAT_LAT_BIN_OFFSET(p, b));
    }
  }
}

static void write_map(const elb_ddrc_io_t *io, const elb_ddrc_map_t *m)
{
  uint32_t i;

  wr(io, ELB_DDRC_MAP_RANK_OFFSET, FLD(m->rank_sel, ELB_DDRC_MAP_RANK_SEL));
  wr(io, ELB_DDRC_MAP_BANK_OFFSET,
     FLD(m->bg_sel[0], ELB_DDRC_MAP_BANK_BG0) | FLD(m->bg_sel[1], ELB_DDRC_MAP_BANK_BG1) |
         FLD(m->ba_sel[0], ELB_DDRC_MAP_BANK_BA0) | FLD(m->ba_sel[1], ELB_DDRC_MAP_BANK_BA1));
  wr(io, ELB_DDRC_MAP_XOR_OFFSET,
     FLD(m->bg_xor_row[0], ELB_DDRC_MAP_XOR_BG0_ROW) |
         FLD(m->bg_xor_en[0], ELB_DDRC_MAP_XOR_BG0_EN) |
         FLD(m->bg_xor_row[1], ELB_DDRC_MAP_XOR_BG1_ROW) |
         FLD(m->bg_xor_en[1], ELB_DDRC_MAP_XOR_BG1_EN) |
         FLD(m->ba_xor_row[0], ELB_DDRC_MAP_XOR_BA0_ROW) |
         FLD(m->ba_xor_en[0], ELB_DDRC_MAP_XOR_BA0_EN) |
         FLD(m->ba_xor_row[1], ELB_DDRC_MAP_XOR_BA1_ROW) |
         FLD(m->ba_xor_en[1], ELB_DDRC_MAP_XOR_BA1_EN));
  wr(io, ELB_DDRC_MAP_CAPACITY_OFFSET, FLD(m->capacity_mib, ELB_DDRC_MAP_CAPACITY_MIB));
  for (i = 0; i < ELB_DDRC_MAP_ROW_COUNT; i++) {
    wr(io, ELB_DDRC_MAP_ROW_OFFSET(i),
       FLD(m->row_sel[3 * i], ELB_DDRC_MAP_ROW_SEL0) |
           FLD(m->row_sel[3 * i + 1], ELB_DDRC_MAP_ROW_SEL1) |
           FLD(m->row_sel[3 * i + 2], ELB_DDRC_MAP_ROW_SEL2));
  }
  for (i = 0; i < ELB_DDRC_MAP_COL_COUNT; i++) {
    wr(io, ELB_DDRC_MAP_COL_OFFSET(i),
       FLD(m->col_sel[4 * i], ELB_DDRC_MAP_COL_SEL0) |
           FLD(m->col_sel[4 * i + 1], ELB_DDRC_MAP_COL_SEL1) |
           FLD(m->col_sel[4 * i + 2], ELB_DDRC_MAP_COL_SEL2) |
           FLD(m->col_sel[4 * i + 3], ELB_DDRC_MAP_COL_SEL3));
  }
}

/* Waits until (IRQ_STATUS & mask) != 0, by the interrupt callback or by polling. */
static int wait_irq_status(const elb_ddrc_io_t *io, uint32_t mask, uint32_t limit)
{
  uint32_t n;

  if (io->wait_irq != 0) {
    if (io->wait_irq(io->ctx, limit) != 0) {
      return ELB_DDRC_ERR_TIMEOUT;
    }
    return (rd(io, ELB_DDRC_IRQ_STATUS_OFFSET) & mask) ? ELB_DDRC_OK : ELB_DDRC_ERR_INIT;
  }
  for (n = 0; n < limit; n++) {
    if (rd(io, ELB_DDRC_IRQ_STATUS_OFFSET) & mask) {
      return ELB_DDRC_OK;
    }
    if (rd(io, ELB_DDRC_FAULT_STATUS_OFFSET) & INIT_FAULTS) {
      return ELB_DDRC_ERR_INIT;
    }
  }
  return ELB_DDRC_ERR_TIMEOUT;
}

int elb_ddrc_bringup(const elb_ddrc_io_t *io, const elb_ddrc_cfg_t *cfg, uint32_t limit)
{
  uint32_t r;
  uint32_t n;
  int rc;

  if ((rd(io, ELB_DDRC_ID_OFFSET) & ELB_DDRC_ID_DEVICE_MASK) !=
      (ELB_DDRC_ID_RESET & ELB_DDRC_ID_DEVICE_MASK)) {
    return ELB_DDRC_ERR_ID;
  }

  /* 1. Timing set, mode registers, waits, ranks, map, interrupt enable (ports stay off). */
  wr(io, ELB_DDRC_PORT_EN_OFFSET, 0u);
  elb_ddrc_write_timing(io, &cfg->tm, &cfg->dfi);
  for (r = 0; r < ELB_DDRC_MR_COUNT0; r++) {
    if (!(cfg->rank_en & (1u << r))) {
      continue;
    }
    for (n = 0; n < ELB_DDRC_MR_COUNT1; n++) {
      wr(io, ELB_DDRC_MR_OFFSET(r, n), FLD(cfg->mr[r][n], ELB_DDRC_MR_VALUE));
    }
  }
  wr(io, ELB_DDRC_INIT_RESET_CYCLES_OFFSET,
     FLD(cfg->reset_cycles, ELB_DDRC_INIT_RESET_CYCLES_VALUE));
  wr(io, ELB_DDRC_INIT_CKE_CYCLES_OFFSET, FLD(cfg->cke_cycles, ELB_DDRC_INIT_CKE_CYCLES_VALUE));
  wr(io, ELB_DDRC_INIT_CFG_OFFSET,
     FLD(cfg->rank_en, ELB_DDRC_INIT_CFG_RANK_EN) | FLD(cfg->ecc_en, ELB_DDRC_INIT_CFG_ECC_EN));
  if (cfg->map != 0) {
    write_map(io, cfg->map);
  }
  if (cfg->alert_window != 0u) {
    wr(io, ELB_DDRC_ALERT_WINDOW_OFFSET, FLD(cfg->alert_window, ELB_DDRC_ALERT_WINDOW_VALUE));
  }
  if (cfg->crc_window != 0u) {
    wr(io, ELB_DDRC_CRC_WINDOW_OFFSET, FLD(cfg->crc_window, ELB_DDRC_CRC_WINDOW_VALUE));
  }
  if (cfg->crc_retry != 0u) {
    wr(io, ELB_DDRC_CRC_CTRL_OFFSET,
       ELB_DDRC_CRC_CTRL_RETRY_EN_MASK | FLD(3u, ELB_DDRC_CRC_CTRL_RETRY_MAX));
  }
  wr(io, ELB_DDRC_IRQ_STATUS_OFFSET,
     ELB_DDRC_IRQ_STATUS_INIT_DONE_MASK | ELB_DDRC_IRQ_STATUS_TRAIN_DONE_MASK |
         ELB_DDRC_IRQ_STATUS_APPLY_DONE_MASK);
  /* Training done, and the INIT and BIST fault classes (same bit positions as in FAULT_STATUS):
   * a failed ECC boot self-test holds init done low. */
  wr(io, ELB_DDRC_IRQ_ENABLE_OFFSET,
     ELB_DDRC_IRQ_ENABLE_TRAIN_DONE_MASK | FLD(INIT_FAULTS, ELB_DDRC_IRQ_ENABLE_FAULT));

  /* 2. Start: the hardware applies the timing set, then runs the power-up sequence. */
  wr(io, ELB_DDRC_INIT_CTRL_OFFSET, ELB_DDRC_INIT_CTRL_START_MASK);

  /* 3. Training-done interrupt. */
  rc = wait_irq_status(io, ELB_DDRC_IRQ_STATUS_TRAIN_DONE_MASK, limit);
  if (rd(io, ELB_DDRC_FAULT_STATUS_OFFSET) & INIT_FAULTS) {
    return ELB_DDRC_ERR_INIT;
  }
  if (rc != ELB_DDRC_OK) {
    return rc;
  }
  wr(io, ELB_DDRC_IRQ_STATUS_OFFSET,
     ELB_DDRC_IRQ_STATUS_INIT_DONE_MASK | ELB_DDRC_IRQ_STATUS_TRAIN_DONE_MASK |
         ELB_DDRC_IRQ_STATUS_APPLY_DONE_MASK);

  /* 4. Ports. */
  wr(io, ELB_DDRC_PORT_EN_OFFSET, FLD(cfg->port_en, ELB_DDRC_PORT_EN_EN));
  return ELB_DDRC_OK;
}

int elb_ddrc_train_read(const elb_ddrc_io_t *io, uint32_t rank, uint32_t lanes,
                        elb_ddrc_train_lane_t *res)
{
  uint32_t l;
  uint32_t v;

  if (rank >= ELB_DDRC_TRAIN_TAP_COUNT1 || lanes > ELB_DDRC_TRAIN_TAP_COUNT0 || res == 0) {
    return ELB_DDRC_ERR_ARG;
  }
  for (l = 0; l < lanes; l++) {
    v = rd(io, ELB_DDRC_TRAIN_TAP_OFFSET(l, rank));
    res[l].wrlvl = (uint8_t)((v & ELB_DDRC_TRAIN_TAP_WRLVL_MASK) >> ELB_DDRC_TRAIN_TAP_WRLVL_SHIFT);
    res[l].rdgate =
        (uint8_t)((v & ELB_DDRC_TRAIN_TAP_RDGATE_MASK) >> ELB_DDRC_TRAIN_TAP_RDGATE_SHIFT);
    res[l].rdeye = (uint8_t)((v & ELB_DDRC_TRAIN_TAP_RDEYE_MASK) >> ELB_DDRC_TRAIN_TAP_RDEYE_SHIFT);
    v = rd(io, ELB_DDRC_TRAIN_EYE_OFFSET(l, rank));
    res[l].eye_first =
        (uint8_t)((v & ELB_DDRC_TRAIN_EYE_FIRST_MASK) >> ELB_DDRC_TRAIN_EYE_FIRST_SHIFT);
    res[l].eye_last =
        (uint8_t)((v & ELB_DDRC_TRAIN_EYE_LAST_MASK) >> ELB_DDRC_TRAIN_EYE_LAST_SHIFT);
  }
  return ELB_DDRC_OK;
}

int elb_ddrc_retime(const elb_ddrc_io_t *io, const elb_ddrc_timing_t *tm,
                    const elb_ddrc_dfi_t *dfi, uint32_t limit)
{
  uint32_t ports = rd(io, ELB_DDRC_PORT_EN_OFFSET);
  uint32_t n;
  int rc = ELB_DDRC_ERR_TIMEOUT;

  /* The pending apply makes the bank machines close idle banks; it commits once the channel is
   * quiesced. */
  wr(io, ELB_DDRC_PORT_EN_OFFSET, 0u);
  elb_ddrc_write_timing(io, tm, dfi);
  wr(io, ELB_DDRC_TIMING_APPLY_OFFSET, ELB_DDRC_TIMING_APPLY_REQ_MASK);
  for (n = 0; n < limit; n++) {
    if (!(rd(io, ELB_DDRC_TIMING_APPLY_OFFSET) & ELB_DDRC_TIMING_APPLY_PENDING_MASK)) {
      rc = ELB_DDRC_OK;
      break;
    }
  }
  wr(io, ELB_DDRC_PORT_EN_OFFSET, ports);
  return rc;
}

void elb_ddrc_scrub_start(const elb_ddrc_io_t *io, uint32_t first, uint32_t last,
                          uint32_t interval, uint32_t age_limit)
{
  /* Off first: turned on again, the walk starts at SCRUB_START. */
  wr(io, ELB_DDRC_SCRUB_INTERVAL_OFFSET, 0u);
  wr(io, ELB_DDRC_SCRUB_START_OFFSET, first);
  wr(io, ELB_DDRC_SCRUB_END_OFFSET, last);
  wr(io, ELB_DDRC_SCRUB_AGE_LIMIT_OFFSET, FLD(age_limit, ELB_DDRC_SCRUB_AGE_LIMIT_VALUE));
  wr(io, ELB_DDRC_SCRUB_INTERVAL_OFFSET, FLD(interval, ELB_DDRC_SCRUB_INTERVAL_VALUE));
}

void elb_ddrc_wb_config(const elb_ddrc_io_t *io, int enable, uint32_t quota)
{
  wr(io, ELB_DDRC_RMW_CTRL_OFFSET,
     FLD(enable ? 1u : 0u, ELB_DDRC_RMW_CTRL_WB_EN) | FLD(quota, ELB_DDRC_RMW_CTRL_WB_QUOTA));
}

/* Address firewall ------------------------------------------------------------------------- */

#define FW_PAGE_LOG 12u
#define FW_PAGE_MASK ((1ull << FW_PAGE_LOG) - 1u)

int elb_ddrc_fw_region_set(const elb_ddrc_io_t *io, uint32_t r, const elb_ddrc_fw_region_t *reg)
{
  uint32_t regions = (rd(io, ELB_DDRC_FW_CTRL_OFFSET) & ELB_DDRC_FW_CTRL_REGIONS_MASK) >>
                     ELB_DDRC_FW_CTRL_REGIONS_SHIFT;
  uint32_t attr;

  if (r >= regions || r >= ELB_DDRC_FW_ATTR_COUNT) {
    return ELB_DDRC_ERR_ARG;
  }
  if (r != 0u && (((reg->base & FW_PAGE_MASK) != 0u) ||
                  ((reg->limit & FW_PAGE_MASK) != FW_PAGE_MASK) || (reg->limit < reg->base))) {
    return ELB_DDRC_ERR_ARG;
  }
  attr = FLD(reg->enable ? 1u : 0u, ELB_DDRC_FW_ATTR_EN) |
         FLD(reg->secure_only ? 1u : 0u, ELB_DDRC_FW_ATTR_SEC) |
         FLD(reg->lock ? 1u : 0u, ELB_DDRC_FW_ATTR_LOCK) |
         FLD(reg->rd_ports, ELB_DDRC_FW_ATTR_RD) | FLD(reg->wr_ports, ELB_DDRC_FW_ATTR_WR);
  if (r != 0u) {
    /* Disable first, so that the region never decides with half-written bounds. */
    wr(io, ELB_DDRC_FW_ATTR_OFFSET(r), 0u);
    wr(io, ELB_DDRC_FW_BASE_OFFSET(r), FLD((uint32_t)(reg->base >> FW_PAGE_LOG),
                                           ELB_DDRC_FW_BASE_PAGE));
    wr(io, ELB_DDRC_FW_LIMIT_OFFSET(r), FLD((uint32_t)(reg->limit >> FW_PAGE_LOG),
                                            ELB_DDRC_FW_LIMIT_PAGE));
  }
  wr(io, ELB_DDRC_FW_ATTR_OFFSET(r), attr);
  return (rd(io, ELB_DDRC_FW_ATTR_OFFSET(r)) == attr) ? ELB_DDRC_OK : ELB_DDRC_ERR_LOCKED;
}

static void fw_rec_read(const elb_ddrc_io_t *io, uint32_t lo, uint32_t hi, uint32_t info,
                        elb_ddrc_fw_rec_t *rec)
{
  uint32_t w = rd(io, info);

  rec->addr = ((uint64_t)rd(io, hi) << 32) | rd(io, lo);
  rec->port = (w & ELB_DDRC_FW_FIRST_INFO_PORT_MASK) >> ELB_DDRC_FW_FIRST_INFO_PORT_SHIFT;
  rec->write = (w & ELB_DDRC_FW_FIRST_INFO_WRITE_MASK) >> ELB_DDRC_FW_FIRST_INFO_WRITE_SHIFT;
  rec->prot = (w & ELB_DDRC_FW_FIRST_INFO_PROT_MASK) >> ELB_DDRC_FW_FIRST_INFO_PROT_SHIFT;
  rec->region = (w & ELB_DDRC_FW_FIRST_INFO_REGION_MASK) >> ELB_DDRC_FW_FIRST_INFO_REGION_SHIFT;
  rec->id = (w & ELB_DDRC_FW_FIRST_INFO_ID_MASK) >> ELB_DDRC_FW_FIRST_INFO_ID_SHIFT;
}

void elb_ddrc_fw_log_read(const elb_ddrc_io_t *io, int clear, elb_ddrc_fw_log_t *log)
{
  log->valid = (rd(io, ELB_DDRC_FW_LOG_STATUS_OFFSET) & ELB_DDRC_FW_LOG_STATUS_VALID_MASK) != 0u;
  fw_rec_read(io, ELB_DDRC_FW_FIRST_ADDR_LO_OFFSET, ELB_DDRC_FW_FIRST_ADDR_HI_OFFSET,
              ELB_DDRC_FW_FIRST_INFO_OFFSET, &log->first);
  fw_rec_read(io, ELB_DDRC_FW_LAST_ADDR_LO_OFFSET, ELB_DDRC_FW_LAST_ADDR_HI_OFFSET,
              ELB_DDRC_FW_LAST_INFO_OFFSET, &log->last);
  log->count = rd(io, ELB_DDRC_FW_CNT_OFFSET);
  log->lock_count = rd(io, ELB_DDRC_FW_LOCK_CNT_OFFSET);
  if (clear) {
    wr(io, ELB_DDRC_FW_LOG_STATUS_OFFSET, ELB_DDRC_FW_LOG_STATUS_VALID_MASK);
  }
}

void elb_ddrc_fw_lock_all(const elb_ddrc_io_t *io, int ue)
{
  wr(io, ELB_DDRC_FW_CTRL_OFFSET,
     ELB_DDRC_FW_CTRL_LOCK_MASK | FLD(ue ? 1u : 0u, ELB_DDRC_FW_CTRL_FAULT_UE));
}

/* Activation counting --------------------------------------------------------------------- */

void elb_ddrc_rhm_config(const elb_ddrc_io_t *io, const elb_ddrc_rhm_cfg_t *cfg)
{
  wr(io, ELB_DDRC_RHM_THRESHOLD_OFFSET, FLD(cfg->threshold, ELB_DDRC_RHM_THRESHOLD_VALUE));
  wr(io, ELB_DDRC_RHM_WINDOW_OFFSET, FLD(cfg->window, ELB_DDRC_RHM_WINDOW_REFI));
  wr(io, ELB_DDRC_RHM_CTRL_OFFSET,
     FLD(cfg->enable ? 1u : 0u, ELB_DDRC_RHM_CTRL_EN) |
         FLD(cfg->extra_ref ? 1u : 0u, ELB_DDRC_RHM_CTRL_MODE) |
         FLD(cfg->blast, ELB_DDRC_RHM_CTRL_BLAST) |
         FLD(cfg->irq ? 1u : 0u, ELB_DDRC_RHM_CTRL_IRQ_EN));
}

void elb_ddrc_rhm_status_read(const elb_ddrc_io_t *io, int clear_alarm, elb_ddrc_rhm_sts_t *st)
{
  uint32_t v = rd(io, ELB_DDRC_RHM_STATUS_OFFSET);
  uint32_t r;

  st->alarm = (v & ELB_DDRC_RHM_STATUS_ALARM_MASK) != 0u;
  st->pend = (v & ELB_DDRC_RHM_STATUS_PEND_MASK) >> ELB_DDRC_RHM_STATUS_PEND_SHIFT;
  st->alarms = rd(io, ELB_DDRC_RHM_ALARM_CNT_OFFSET);
  st->merged = rd(io, ELB_DDRC_RHM_MERGE_CNT_OFFSET);
  st->victim_pairs = rd(io, ELB_DDRC_RHM_VIC_CNT_OFFSET);
  for (r = 0u; r < ELB_DDRC_RHM_XREF_CNT_COUNT; r++) {
    st->extra_ref[r] = rd(io, ELB_DDRC_RHM_XREF_CNT_OFFSET(r));
  }
  st->last_row = (rd(io, ELB_DDRC_RHM_LAST_ROW_OFFSET) & ELB_DDRC_RHM_LAST_ROW_ROW_MASK) >>
                 ELB_DDRC_RHM_LAST_ROW_ROW_SHIFT;
  v = rd(io, ELB_DDRC_RHM_LAST_BANK_OFFSET);
  st->last_valid = (v & ELB_DDRC_RHM_LAST_BANK_VALID_MASK) != 0u;
  st->last_rank = (v & ELB_DDRC_RHM_LAST_BANK_RANK_MASK) >> ELB_DDRC_RHM_LAST_BANK_RANK_SHIFT;
  st->last_bg = (v & ELB_DDRC_RHM_LAST_BANK_BG_MASK) >> ELB_DDRC_RHM_LAST_BANK_BG_SHIFT;
  st->last_ba = (v & ELB_DDRC_RHM_LAST_BANK_BA_MASK) >> ELB_DDRC_RHM_LAST_BANK_BA_SHIFT;
  if (clear_alarm) {
    wr(io, ELB_DDRC_RHM_STATUS_OFFSET, ELB_DDRC_RHM_STATUS_ALARM_MASK);
  }
}

uint32_t elb_ddrc_rhm_act_count(const elb_ddrc_io_t *io, uint32_t b)
{
  if (b >= ELB_DDRC_RHM_ACT_CNT_COUNT) {
    return 0u;
  }
  return (rd(io, ELB_DDRC_RHM_ACT_CNT_OFFSET(b)) & ELB_DDRC_RHM_ACT_CNT_COUNT_MASK) >>
         ELB_DDRC_RHM_ACT_CNT_COUNT_SHIFT;
}
