/*
 * Fife-AHCI driver (see fa_ahci_drv.h and doc/sw.rst). Section numbers refer to Serial ATA
 * AHCI 1.3.1.
 */
#include "fa_ahci_drv.h"

/* ---------------------------------------------------------------------------------------- */
/* Register and memory access                                                                */
/* ---------------------------------------------------------------------------------------- */
static uint32_t preg(uint32_t p, uint32_t ofs) {
  return FA_PORT_BASE + p * FA_PORT_STRIDE + ofs;
}

static uint32_t rd(fa_ahci_t* d, uint32_t ofs) {
  return d->hif.reg_rd32(d->hif.ctx, ofs);
}

static void wr(fa_ahci_t* d, uint32_t ofs, uint32_t v) {
  d->hif.reg_wr32(d->hif.ctx, ofs, v);
}

static uint32_t prd32(fa_ahci_t* d, uint32_t p, uint32_t ofs) {
  return rd(d, preg(p, ofs));
}

static void pwr32(fa_ahci_t* d, uint32_t p, uint32_t ofs, uint32_t v) {
  wr(d, preg(p, ofs), v);
}

static void mwr(fa_ahci_t* d, uint64_t pa, uint32_t v) {
  d->hif.mem_wr32(d->hif.ctx, pa, v);
}

static uint32_t mrd(fa_ahci_t* d, uint64_t pa) {
  return d->hif.mem_rd32(d->hif.ctx, pa);
}

static void mzero(fa_ahci_t* d, uint64_t pa, uint32_t bytes) {
  uint32_t i;
  for (i = 0; i < bytes; i += 4u) mwr(d, pa + i, 0u);
}

static uint32_t lo32(uint64_t v) {
  return (uint32_t)(v & 0xFFFFFFFFu);
}

static uint32_t hi32(uint64_t v) {
  return (uint32_t)(v >> 32);
}

/* Number of reads of a bounded poll. */
static uint32_t polls(const fa_ahci_t* d, uint32_t timeout_us) {
  return timeout_us / d->tmo.poll_us + 1u;
}

/* Poll register ofs until (value & mask) == want. */
static int poll_reg(fa_ahci_t* d, uint32_t ofs, uint32_t mask, uint32_t want,
                    uint32_t timeout_us, uint32_t* last) {
  uint32_t n;
  uint32_t i;
  uint32_t v = 0u;
  n = polls(d, timeout_us);
  for (i = 0; i < n; i++) {
    v = rd(d, ofs);
    if ((v & mask) == want) {
      if (last) *last = v;
      return FA_OK;
    }
    d->hif.delay_us(d->hif.ctx, d->tmo.poll_us);
  }
  if (last) *last = v;
  return FA_ERR_TIMEOUT;
}

static int port_ok(const fa_ahci_t* d, uint32_t p) {
  return p < d->n_ports && p < FA_MAX_PORTS && ((d->pi >> p) & 1u) != 0u;
}

/* ---------------------------------------------------------------------------------------- */
/* Set-up                                                                                    */
/* ---------------------------------------------------------------------------------------- */
void fa_ahci_timeouts_default(fa_ahci_timeouts_t* t) {
  t->poll_us = 10u;
  t->hr_us = 1000000u;
  t->cr_us = 500000u;
  t->fr_us = 500000u;
  t->clo_us = 500000u;
  t->link_us = 10000u;
  t->bsy_us = 31000000u;
  t->cmd_us = 30000000u;
  t->comreset_us = 1000u;
}

int fa_ahci_init(fa_ahci_t* d, const fa_ahci_hif_t* hif, const fa_ahci_timeouts_t* t) {
  uint32_t p;
  uint32_t s;
  if (!d || !hif || !hif->reg_rd32 || !hif->reg_wr32 || !hif->mem_rd32 || !hif->mem_wr32 ||
      !hif->dma_alloc || !hif->delay_us) {
    return FA_ERR_ARG;
  }
  d->hif = *hif;
  if (t) {
    d->tmo = *t;
  } else {
    fa_ahci_timeouts_default(&d->tmo);
  }
  if (d->tmo.poll_us == 0u) d->tmo.poll_us = 1u;
  d->cap = 0u;
  d->cap2 = 0u;
  d->pi = 0u;
  d->vs = 0u;
  d->n_ports = 0u;
  d->n_slots = 0u;
  for (p = 0; p < FA_MAX_PORTS; p++) {
    d->port[p].allocated = 0;
    d->port[p].clb = 0u;
    d->port[p].fb = 0u;
    d->port[p].ct_prds = 0u;
    d->port[p].log_buf = 0u;
    d->port[p].queued = 0u;
    for (s = 0; s < FA_MAX_SLOTS; s++) d->port[p].ctba[s] = 0u;
  }
  return FA_OK;
}

int fa_ahci_hba_reset(fa_ahci_t* d) {
  int rc;
  uint32_t p;
  /* AE first (section 10.4.3 resets through AHCI mode), then HR; the HBA clears HR. */
  wr(d, FA_REG_GHC, FA_GHC_AE_MASK);
  wr(d, FA_REG_GHC, FA_GHC_AE_MASK | FA_GHC_HR_MASK);
  rc = poll_reg(d, FA_REG_GHC, FA_GHC_HR_MASK, 0u, d->tmo.hr_us, 0);
  if (rc != FA_OK) return rc;
  /* HR restored GHC.AE to its reset value: set it again (section 10.1.2, step 1). */
  wr(d, FA_REG_GHC, FA_GHC_AE_MASK);
  d->cap = rd(d, FA_REG_CAP);
  d->pi = rd(d, FA_REG_PI);
  d->cap2 = rd(d, FA_REG_CAP2);
  d->vs = rd(d, FA_REG_VS);
  d->n_ports = ((d->cap & FA_CAP_NP_MASK) >> FA_CAP_NP_LSB) + 1u;
  d->n_slots = ((d->cap & FA_CAP_NCS_MASK) >> FA_CAP_NCS_LSB) + 1u;
  for (p = 0; p < FA_MAX_PORTS; p++) d->port[p].queued = 0u;
  return FA_OK;
}

void fa_ahci_irq_global(fa_ahci_t* d, int on) {
  wr(d, FA_REG_GHC, FA_GHC_AE_MASK | (on ? FA_GHC_IE_MASK : 0u));
}

int fa_ahci_port_alloc(fa_ahci_t* d, uint32_t p, uint32_t max_prds) {
  fa_ahci_port_t* pt;
  uint32_t s;
  uint32_t ct_bytes;
  if (!port_ok(d, p) || max_prds == 0u || max_prds > FA_MAX_PRDS) return FA_ERR_ARG;
  pt = &d->port[p];
  ct_bytes = FA_CT_PRDT_OFS + max_prds * FA_PRD_BYTES;
  pt->clb = d->hif.dma_alloc(d->hif.ctx, FA_CLB_BYTES, FA_CLB_ALIGN);
  pt->fb = d->hif.dma_alloc(d->hif.ctx, FA_RFIS_BYTES, FA_RFIS_ALIGN);
  pt->log_buf = d->hif.dma_alloc(d->hif.ctx, FA_LOG_BYTES, FA_CT_ALIGN);
  if (pt->clb == 0u || pt->fb == 0u || pt->log_buf == 0u) return FA_ERR_NOMEM;
  if ((pt->clb & (FA_CLB_ALIGN - 1u)) != 0u || (pt->fb & (FA_RFIS_ALIGN - 1u)) != 0u) {
    return FA_ERR_ARG;
  }
  mzero(d, pt->clb, FA_CLB_BYTES);
  mzero(d, pt->fb, FA_RFIS_BYTES);
  for (s = 0; s < FA_MAX_SLOTS; s++) pt->ctba[s] = 0u;
  for (s = 0; s < d->n_slots && s < FA_MAX_SLOTS; s++) {
    pt->ctba[s] = d->hif.dma_alloc(d->hif.ctx, ct_bytes, FA_CT_ALIGN);
    if (pt->ctba[s] == 0u) return FA_ERR_NOMEM;
    if ((pt->ctba[s] & (FA_CT_ALIGN - 1u)) != 0u) return FA_ERR_ARG;
    mzero(d, pt->ctba[s], FA_CT_PRDT_OFS);
  }
  pt->ct_prds = max_prds;
  pt->queued = 0u;
  pt->allocated = 1;
  return FA_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Port start and stop (section 10.3)                                                        */
/* ---------------------------------------------------------------------------------------- */
int fa_ahci_port_stop(fa_ahci_t* d, uint32_t p, int fis_off) {
  uint32_t cmd;
  int rc;
  if (!port_ok(d, p)) return FA_ERR_ARG;
  cmd = prd32(d, p, FA_PREG_CMD);
  /* ST = 0; the HBA clears PxCI and PxSACT and then CR (within 500 ms). */
  if ((cmd & (FA_PXCMD_ST_MASK | FA_PXCMD_CR_MASK)) != 0u) {
    cmd &= ~(FA_PXCMD_ST_MASK | FA_PXCMD_CLO_MASK);
    pwr32(d, p, FA_PREG_CMD, cmd);
    rc = poll_reg(d, preg(p, FA_PREG_CMD), FA_PXCMD_CR_MASK, 0u, d->tmo.cr_us, &cmd);
    if (rc != FA_OK) return rc;
  }
  d->port[p].queued = 0u;
  if (!fis_off) return FA_OK;
  /* FRE = 0 only after CR reads 0; then FR clears (within 500 ms). */
  if ((cmd & (FA_PXCMD_FRE_MASK | FA_PXCMD_FR_MASK)) != 0u) {
    cmd &= ~(FA_PXCMD_FRE_MASK | FA_PXCMD_CLO_MASK | FA_PXCMD_ST_MASK);
    pwr32(d, p, FA_PREG_CMD, cmd);
    rc = poll_reg(d, preg(p, FA_PREG_CMD), FA_PXCMD_FR_MASK, 0u, d->tmo.fr_us, 0);
    if (rc != FA_OK) return rc;
  }
  return FA_OK;
}

int fa_ahci_port_init(fa_ahci_t* d, uint32_t p) {
  fa_ahci_port_t* pt;
  uint32_t cmd;
  int rc;
  if (!port_ok(d, p) || !d->port[p].allocated) return FA_ERR_ARG;
  pt = &d->port[p];
  /* The port must be idle before its structures change (section 10.1.2, step 3). */
  rc = fa_ahci_port_stop(d, p, 1);
  if (rc != FA_OK) return rc;
  pwr32(d, p, FA_PREG_CLB, lo32(pt->clb));
  pwr32(d, p, FA_PREG_CLBU, hi32(pt->clb));
  pwr32(d, p, FA_PREG_FB, lo32(pt->fb));
  pwr32(d, p, FA_PREG_FBU, hi32(pt->fb));
  pwr32(d, p, FA_PREG_SERR, 0xFFFFFFFFu);
  /* FIS receive on: the device's signature FIS lands in the region (section 10.1.2, 5). */
  cmd = prd32(d, p, FA_PREG_CMD);
  cmd &= ~(FA_PXCMD_ST_MASK | FA_PXCMD_CLO_MASK);
  pwr32(d, p, FA_PREG_CMD, cmd | FA_PXCMD_FRE_MASK);
  return FA_OK;
}

/* Wait for an established link and a device that is not busy (section 10.3.1). */
static int wait_device_ready(fa_ahci_t* d, uint32_t p) {
  int rc;
  rc = poll_reg(d, preg(p, FA_PREG_SSTS), FA_SSTS_DET_MASK,
                FA_DET_ESTABLISHED << FA_SSTS_DET_LSB, d->tmo.link_us, 0);
  if (rc != FA_OK) return rc;
  return poll_reg(d, preg(p, FA_PREG_TFD),
                  (1u << FA_ATA_STS_BSY) | (1u << FA_ATA_STS_DRQ), 0u, d->tmo.bsy_us, 0);
}

static void clear_port_status(fa_ahci_t* d, uint32_t p) {
  pwr32(d, p, FA_PREG_SERR, 0xFFFFFFFFu);
  pwr32(d, p, FA_PREG_IS, 0xFFFFFFFFu);
  wr(d, FA_REG_IS, 1u << p);
}

static void set_st(fa_ahci_t* d, uint32_t p) {
  uint32_t cmd;
  cmd = prd32(d, p, FA_PREG_CMD);
  cmd &= ~FA_PXCMD_CLO_MASK;
  pwr32(d, p, FA_PREG_CMD, cmd | FA_PXCMD_ST_MASK);
}

int fa_ahci_port_start(fa_ahci_t* d, uint32_t p, uint32_t pxie) {
  uint32_t cmd;
  int rc;
  if (!port_ok(d, p) || !d->port[p].allocated) return FA_ERR_ARG;
  /* ST may go to 1 only with FRE = 1 and CR = 0 (section 10.3.1). */
  cmd = prd32(d, p, FA_PREG_CMD);
  if ((cmd & FA_PXCMD_FRE_MASK) == 0u || (cmd & FA_PXCMD_CR_MASK) != 0u) return FA_ERR_STATE;
  rc = wait_device_ready(d, p);
  if (rc != FA_OK) return rc;
  clear_port_status(d, p);
  pwr32(d, p, FA_PREG_IE, pxie);
  d->port[p].queued = 0u;
  set_st(d, p);
  return FA_OK;
}

int fa_ahci_port_comreset(fa_ahci_t* d, uint32_t p) {
  uint32_t sctl;
  int rc;
  if (!port_ok(d, p)) return FA_ERR_ARG;
  if ((prd32(d, p, FA_PREG_CMD) & FA_PXCMD_ST_MASK) != 0u) return FA_ERR_STATE;
  sctl = prd32(d, p, FA_PREG_SCTL) & ~FA_SCTL_DET_MASK;
  pwr32(d, p, FA_PREG_SCTL, sctl | (FA_SCTL_DET_COMRESET << FA_SCTL_DET_LSB));
  d->hif.delay_us(d->hif.ctx, d->tmo.comreset_us);
  pwr32(d, p, FA_PREG_SCTL, sctl);
  rc = wait_device_ready(d, p);
  pwr32(d, p, FA_PREG_SERR, 0xFFFFFFFFu);
  return rc;
}

/* ---------------------------------------------------------------------------------------- */
/* Command building (sections 4.2.2 and 4.2.3)                                               */
/* ---------------------------------------------------------------------------------------- */
/* CFIS dword 0: FIS type, C = 1 (command), PMP 0, command, features 7:0. */
static uint32_t cfis_dw0(uint32_t command, uint32_t features_lo) {
  return FA_FIS_TYPE_H2D | (0x80u << 8) | (command << 16) | ((features_lo & 0xFFu) << 24);
}

static void cfis_lba(uint32_t cfis[FA_CFIS_DWORDS], uint64_t lba, uint32_t device,
                     uint32_t features_hi) {
  cfis[1] = lo32(lba & 0xFFFFFFu) | ((device & 0xFFu) << 24);
  cfis[2] = lo32((lba >> 24) & 0xFFFFFFu) | ((features_hi & 0xFFu) << 24);
}

void fa_ahci_cfis_dma_ext(uint32_t cfis[FA_CFIS_DWORDS], int write, uint64_t lba,
                          uint32_t count) {
  cfis[0] = cfis_dw0(write ? FA_ATA_WRITE_DMA_EXT : FA_ATA_READ_DMA_EXT, 0u);
  cfis_lba(cfis, lba, FA_ATA_DEV_LBA, 0u);
  cfis[3] = count & 0xFFFFu; /* 65536 sectors: count 0 */
  cfis[4] = 0u;
}

/* READ/WRITE FPDMA QUEUED: sector count in the features, tag in count bits 7:3, device bit 6
 * (LBA), FUA 0, priority 0. */
void fa_ahci_cfis_fpdma(uint32_t cfis[FA_CFIS_DWORDS], int write, uint32_t tag, uint64_t lba,
                        uint32_t count) {
  cfis[0] = cfis_dw0(write ? FA_ATA_WRITE_FPDMA_QUEUED : FA_ATA_READ_FPDMA_QUEUED, count);
  cfis_lba(cfis, lba, FA_ATA_DEV_LBA, count >> 8);
  cfis[3] = (tag & FA_NCQ_LOG_TAG_MASK) << 3;
  cfis[4] = 0u;
}

/* READ LOG EXT of one page of log address log (PIO data-in, 48-bit). */
static void cfis_read_log(uint32_t cfis[FA_CFIS_DWORDS], uint32_t log) {
  cfis[0] = cfis_dw0(FA_ATA_READ_LOG_EXT, 0u);
  cfis_lba(cfis, log & 0xFFu, 0u, 0u);
  cfis[3] = 1u;
  cfis[4] = 0u;
}

void fa_ahci_ata_rw(fa_ahci_ata_t* a, int write, int queued, uint64_t lba, uint32_t count) {
  if (queued) {
    a->command = (uint8_t)(write ? FA_ATA_WRITE_FPDMA_QUEUED : FA_ATA_READ_FPDMA_QUEUED);
  } else {
    a->command = (uint8_t)(write ? FA_ATA_WRITE_DMA_EXT : FA_ATA_READ_DMA_EXT);
  }
  a->lba = lba;
  a->count = count;
  a->write = write;
  a->queued = queued;
  a->features = 0u;
  a->xfer_bytes = count * FA_SECTOR_BYTES;
}

static void build_cfis(uint32_t cfis[FA_CFIS_DWORDS], const fa_ahci_ata_t* a, uint32_t slot) {
  if (a->command == FA_ATA_READ_FPDMA_QUEUED || a->command == FA_ATA_WRITE_FPDMA_QUEUED) {
    fa_ahci_cfis_fpdma(cfis, a->write, slot, a->lba, a->count);
  } else if (a->command == FA_ATA_READ_DMA_EXT || a->command == FA_ATA_WRITE_DMA_EXT) {
    fa_ahci_cfis_dma_ext(cfis, a->write, a->lba, a->count);
  } else if (a->command == FA_ATA_READ_LOG_EXT) {
    cfis_read_log(cfis, (uint32_t)(a->lba & 0xFFu));
  } else {
    cfis[0] = cfis_dw0(a->command, a->features);
    cfis_lba(cfis, a->lba, FA_ATA_DEV_LBA, 0u);
    cfis[3] = a->count & 0xFFFFu;
    cfis[4] = 0u;
  }
}

int fa_ahci_build(fa_ahci_t* d, uint32_t p, uint32_t slot, const fa_ahci_ata_t* a,
                  const fa_ahci_prd_t* prds, uint32_t n_prds) {
  fa_ahci_port_t* pt;
  uint32_t cfis[FA_CFIS_DWORDS];
  uint64_t hdr;
  uint64_t ct;
  uint64_t e;
  uint64_t sum;
  uint32_t i;
  if (!port_ok(d, p) || !d->port[p].allocated || slot >= d->n_slots || !a) return FA_ERR_ARG;
  pt = &d->port[p];
  if (n_prds > pt->ct_prds || (n_prds != 0u && !prds)) return FA_ERR_ARG;
  /* PRD entries: DBA bit 0 reserved (2-byte aligned), byte count even, 2 .. 4 MB. */
  sum = 0u;
  for (i = 0; i < n_prds; i++) {
    if ((prds[i].addr & 1u) != 0u || prds[i].bytes == 0u || (prds[i].bytes & 1u) != 0u ||
        prds[i].bytes > FA_PRD_MAX_DBC) {
      return FA_ERR_ARG;
    }
    sum += prds[i].bytes;
  }
  if (sum < a->xfer_bytes) return FA_ERR_ARG;
  ct = pt->ctba[slot];
  build_cfis(cfis, a, slot);
  for (i = 0; i < FA_CFIS_DWORDS; i++) mwr(d, ct + 4u * i, cfis[i]);
  for (i = 0; i < n_prds; i++) {
    e = ct + FA_CT_PRDT_OFS + (uint64_t)i * FA_PRD_BYTES;
    mwr(d, e + 0u, lo32(prds[i].addr));
    mwr(d, e + 4u, hi32(prds[i].addr));
    mwr(d, e + 8u, 0u);
    /* DBC is the byte count minus one (bit 0 reads as 1: even counts). */
    mwr(d, e + 12u, (prds[i].bytes - 1u) | (prds[i].irq ? (1u << FA_PRD_I) : 0u));
  }
  /* Command header: CFL = 5 dwords, W, PRDTL; A, P, R, B, C, PMP 0; PRDBC 0. */
  hdr = pt->clb + (uint64_t)slot * FA_CMD_HDR_BYTES;
  mwr(d, hdr + 0u, (FA_CFIS_DWORDS << FA_HDR_CFL_LSB) | (a->write ? (1u << FA_HDR_W) : 0u) |
                       (n_prds << FA_HDR_PRDTL_LSB));
  mwr(d, hdr + 4u, 0u);
  mwr(d, hdr + 8u, lo32(ct));
  mwr(d, hdr + 12u, hi32(ct));
  for (i = 16u; i < FA_CMD_HDR_BYTES; i += 4u) mwr(d, hdr + i, 0u);
  return FA_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Issue and completion                                                                      */
/* ---------------------------------------------------------------------------------------- */
static uint32_t slot_mask(const fa_ahci_t* d) {
  return (d->n_slots >= 32u) ? 0xFFFFFFFFu : ((1u << d->n_slots) - 1u);
}

int fa_ahci_issue(fa_ahci_t* d, uint32_t p, uint32_t mask) {
  if (!port_ok(d, p) || mask == 0u || (mask & ~slot_mask(d)) != 0u) return FA_ERR_ARG;
  if ((prd32(d, p, FA_PREG_CMD) & FA_PXCMD_ST_MASK) == 0u) return FA_ERR_STATE;
  pwr32(d, p, FA_PREG_CI, mask);
  return FA_OK;
}

/* Section 5.3.2 (and 3.3.13): a queued slot's PxSACT bit is set before its PxCI bit. */
int fa_ahci_issue_ncq(fa_ahci_t* d, uint32_t p, uint32_t mask) {
  if (!port_ok(d, p) || mask == 0u || (mask & ~slot_mask(d)) != 0u) return FA_ERR_ARG;
  if ((d->cap & FA_CAP_SNCQ_MASK) == 0u) return FA_ERR_STATE;
  if ((prd32(d, p, FA_PREG_CMD) & FA_PXCMD_ST_MASK) == 0u) return FA_ERR_STATE;
  d->port[p].queued |= mask;
  pwr32(d, p, FA_PREG_SACT, mask);
  pwr32(d, p, FA_PREG_CI, mask);
  return FA_OK;
}

static void fill_status(fa_ahci_t* d, uint32_t p, fa_ahci_status_t* st) {
  st->tfd = prd32(d, p, FA_PREG_TFD);
  st->serr = prd32(d, p, FA_PREG_SERR);
  st->cmd = prd32(d, p, FA_PREG_CMD);
}

int fa_ahci_wait(fa_ahci_t* d, uint32_t p, uint32_t mask, uint32_t timeout_us,
                 fa_ahci_status_t* st) {
  fa_ahci_status_t local;
  uint32_t n;
  uint32_t i;
  uint32_t is;
  uint32_t ci;
  uint32_t sact;
  if (!st) st = &local;
  st->is = 0u;
  st->tfd = 0u;
  st->ci = 0u;
  st->sact = 0u;
  st->serr = 0u;
  st->cmd = 0u;
  st->clo_used = 0;
  st->comreset_used = 0;
  st->failed_tag = -1;
  st->log_status = 0u;
  st->log_error = 0u;
  if (!port_ok(d, p)) return FA_ERR_ARG;
  n = polls(d, timeout_us);
  for (i = 0; i < n; i++) {
    /* PxCI and PxSACT first: the HBA clears them no later than it sets the PxIS bit that
     * reports the completion, so PxIS read after them holds that bit (or it follows later
     * and is found by the next wait). */
    ci = prd32(d, p, FA_PREG_CI);
    sact = (d->port[p].queued & mask) != 0u ? prd32(d, p, FA_PREG_SACT) : 0u;
    is = prd32(d, p, FA_PREG_IS);
    st->ci = ci;
    st->sact = sact;
    st->is = is;
    if ((is & FA_PXIS_ERR_MASK) != 0u) {
      fill_status(d, p, st);
      return (is & FA_PXIS_TFES_MASK) != 0u ? FA_ERR_DEVICE : FA_ERR_HOST;
    }
    if (((ci | sact) & mask) == 0u) {
      d->port[p].queued &= ~mask;
      if (is != 0u) pwr32(d, p, FA_PREG_IS, is);
      wr(d, FA_REG_IS, 1u << p);
      st->tfd = prd32(d, p, FA_PREG_TFD);
      return FA_OK;
    }
    d->hif.delay_us(d->hif.ctx, d->tmo.poll_us);
  }
  fill_status(d, p, st);
  return FA_ERR_TIMEOUT;
}

/* ---------------------------------------------------------------------------------------- */
/* Error recovery (section 6.2.2)                                                            */
/* ---------------------------------------------------------------------------------------- */
/* READ LOG EXT page 10h (the NCQ command error log) in slot log_slot, as a non-queued
 * command after the restart (section 6.2.2.2). */
static int read_ncq_log(fa_ahci_t* d, uint32_t p, uint32_t log_slot, fa_ahci_status_t* st) {
  fa_ahci_ata_t a;
  fa_ahci_prd_t prd;
  fa_ahci_status_t ls;
  uint32_t w0;
  int rc;
  a.command = FA_ATA_READ_LOG_EXT;
  a.lba = FA_ATA_LOG_NCQ_ERROR;
  a.count = 1u;
  a.write = 0;
  a.queued = 0;
  a.features = 0u;
  a.xfer_bytes = FA_LOG_BYTES;
  prd.addr = d->port[p].log_buf;
  prd.bytes = FA_LOG_BYTES;
  prd.irq = 0;
  mzero(d, prd.addr, FA_LOG_BYTES);
  rc = fa_ahci_build(d, p, log_slot, &a, &prd, 1u);
  if (rc != FA_OK) return rc;
  rc = fa_ahci_issue(d, p, 1u << log_slot);
  if (rc != FA_OK) return rc;
  rc = fa_ahci_wait(d, p, 1u << log_slot, d->tmo.cmd_us, &ls);
  if (rc != FA_OK) return FA_ERR_LOG;
  /* Byte 0: tag (4:0), NQ (7); byte 2: status; byte 3: error. */
  w0 = mrd(d, prd.addr);
  if (((w0 >> FA_NCQ_LOG_NQ) & 1u) != 0u) return FA_ERR_LOG;
  st->failed_tag = (int)(w0 & FA_NCQ_LOG_TAG_MASK);
  st->log_status = (uint8_t)((w0 >> 16) & 0xFFu);
  st->log_error = (uint8_t)((w0 >> 24) & 0xFFu);
  return FA_OK;
}

int fa_ahci_recover(fa_ahci_t* d, uint32_t p, uint32_t log_slot, fa_ahci_status_t* st) {
  fa_ahci_status_t local;
  uint32_t queued;
  uint32_t tfd;
  uint32_t busy;
  int rc;
  if (!st) st = &local;
  if (!port_ok(d, p) || log_slot >= d->n_slots) return FA_ERR_ARG;
  st->clo_used = 0;
  st->comreset_used = 0;
  st->failed_tag = -1;
  st->log_status = 0u;
  st->log_error = 0u;
  /* What was outstanding, and the failing non-queued slot (PxCMD.CCS). */
  st->ci = prd32(d, p, FA_PREG_CI);
  st->sact = prd32(d, p, FA_PREG_SACT);
  st->is = prd32(d, p, FA_PREG_IS);
  st->cmd = prd32(d, p, FA_PREG_CMD);
  st->serr = prd32(d, p, FA_PREG_SERR);
  queued = d->port[p].queued | st->sact;
  /* 1. ST = 0, wait CR = 0: the HBA clears PxCI and PxSACT. FRE stays 1. */
  rc = fa_ahci_port_stop(d, p, 0);
  if (rc != FA_OK) return rc;
  /* 2. PxSERR, then PxIS and IS bit p. */
  clear_port_status(d, p);
  /* 3. A device still busy: CLO when the HBA supports it, else COMRESET. */
  tfd = prd32(d, p, FA_PREG_TFD);
  st->tfd = tfd;
  busy = tfd & ((1u << FA_ATA_STS_BSY) | (1u << FA_ATA_STS_DRQ));
  if (busy != 0u) {
    if ((d->cap & FA_CAP_SCLO_MASK) != 0u) {
      st->clo_used = 1;
      pwr32(d, p, FA_PREG_CMD, prd32(d, p, FA_PREG_CMD) | FA_PXCMD_CLO_MASK);
      rc = poll_reg(d, preg(p, FA_PREG_CMD), FA_PXCMD_CLO_MASK, 0u, d->tmo.clo_us, 0);
      if (rc != FA_OK) return rc;
      rc = poll_reg(d, preg(p, FA_PREG_TFD), (1u << FA_ATA_STS_BSY) | (1u << FA_ATA_STS_DRQ),
                    0u, d->tmo.clo_us, 0);
      if (rc != FA_OK) return rc;
    } else {
      st->comreset_used = 1;
      rc = fa_ahci_port_comreset(d, p);
      if (rc != FA_OK) return rc;
      pwr32(d, p, FA_PREG_IS, 0xFFFFFFFFu);
      wr(d, FA_REG_IS, 1u << p);
    }
  }
  /* 4. ST = 1. */
  set_st(d, p);
  /* 5. Queued commands were outstanding: the NCQ error log names the failed tag and ends the
   * device's error state; the rest are the caller's to reissue. */
  if (queued != 0u) return read_ncq_log(d, p, log_slot, st);
  return FA_OK;
}
