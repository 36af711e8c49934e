/*
 * Fife-AHCI driver: HBA reset and capabilities, port start and stop, command list and command
 * table building, DMA and NCQ command issue and completion by polling, and the AHCI error
 * recovery sequence (Serial ATA AHCI 1.3.1, sections 4, 5, 6.2.2 and 10; doc/sw.rst).
 *
 * Portable C99 (and the common subset of C++, for simulators that compile C as C++), no OS
 * dependencies, no interrupts: every register access, memory access, DMA allocation and delay
 * goes through the host interface fa_ahci_hif_t that the caller fills in. One fa_ahci_t per
 * HBA; the functions are not reentrant for the same port.
 */
#ifndef FA_AHCI_DRV_H
#define FA_AHCI_DRV_H

#include <stdint.h>

#include "fa_ahci_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------------------- */
/* Host interface                                                                            */
/* ---------------------------------------------------------------------------------------- */
/*
 * reg_rd32/reg_wr32: one 32-bit access to the HBA register space at byte offset ofs.
 * mem_rd32/mem_wr32: one 32-bit access at physical address pa (4-byte aligned) in memory the
 *   HBA reaches through its AXI4 manager. A write must be visible to the HBA before the next
 *   reg_wr32 (uncached memory, or cache maintenance and a barrier inside the callback).
 * dma_alloc: bytes of memory at a physical address aligned to align (a power of two); returns
 *   0 when none is left. The driver never frees.
 * delay_us: wait at least us microseconds.
 */
typedef struct fa_ahci_hif {
  void* ctx;
  uint32_t (*reg_rd32)(void* ctx, uint32_t ofs);
  void (*reg_wr32)(void* ctx, uint32_t ofs, uint32_t value);
  uint32_t (*mem_rd32)(void* ctx, uint64_t pa);
  void (*mem_wr32)(void* ctx, uint64_t pa, uint32_t value);
  uint64_t (*dma_alloc)(void* ctx, uint32_t bytes, uint32_t align);
  void (*delay_us)(void* ctx, uint32_t us);
} fa_ahci_hif_t;

/* ---------------------------------------------------------------------------------------- */
/* Timeouts (microseconds) and poll interval                                                 */
/* ---------------------------------------------------------------------------------------- */
/*
 * Every wait is a bounded poll: at most timeout / poll_us + 1 reads, with delay_us(poll_us)
 * between them (the time of the reads themselves comes on top).
 */
typedef struct fa_ahci_timeouts {
  uint32_t poll_us;  /* delay between two reads of a poll */
  uint32_t hr_us;    /* GHC.HR clears (section 10.4.3: 1 s) */
  uint32_t cr_us;    /* PxCMD.CR clears after ST = 0 (section 10.3.2: 500 ms) */
  uint32_t fr_us;    /* PxCMD.FR clears after FRE = 0 (section 10.3.2: 500 ms) */
  uint32_t clo_us;   /* PxCMD.CLO clears (driver's choice) */
  uint32_t link_us;  /* PxSSTS.DET = 3 (driver's choice) */
  uint32_t bsy_us;   /* PxTFD.STS BSY = DRQ = 0 after link up (driver's choice) */
  uint32_t cmd_us;   /* a command completes (driver's choice; per call in fa_ahci_wait) */
  uint32_t comreset_us; /* PxSCTL.DET = 1 held (section 10.4.2: at least 1 ms) */
} fa_ahci_timeouts_t;

/* ---------------------------------------------------------------------------------------- */
/* Return codes                                                                              */
/* ---------------------------------------------------------------------------------------- */
#define FA_OK            0
#define FA_ERR_ARG       (-1) /* bad argument (port, slot, alignment, byte count) */
#define FA_ERR_NOMEM     (-2) /* dma_alloc returned 0 */
#define FA_ERR_TIMEOUT   (-3) /* a bounded poll ran out */
#define FA_ERR_STATE     (-4) /* the port is not in the state the call needs */
#define FA_ERR_DEVICE    (-5) /* the device reported an error: PxIS.TFES (PxTFD.STS.ERR) */
#define FA_ERR_HOST      (-6) /* the HBA reported a fatal error: HBFS, HBDS, IFS, OFS, PRCS */
#define FA_ERR_LOG       (-7) /* READ LOG EXT page 10h failed or named no queued command */

/* ---------------------------------------------------------------------------------------- */
/* In-memory structures (section 4.2)                                                        */
/* ---------------------------------------------------------------------------------------- */
#define FA_CLB_BYTES         1024u /* 32 command headers of 32 bytes, 1 KB aligned */
#define FA_CLB_ALIGN         1024u
#define FA_RFIS_BYTES        256u  /* received-FIS region without FBS, 256-byte aligned */
#define FA_RFIS_ALIGN        256u
#define FA_CMD_HDR_BYTES     32u
#define FA_CT_ALIGN          128u  /* command table base, 128-byte aligned */
#define FA_CT_PRDT_OFS       0x80u /* PRD table inside the command table */
#define FA_PRD_BYTES         16u
#define FA_PRD_MAX_DBC       (4u * 1024u * 1024u) /* 22-bit DBC: 4 MB per entry */
#define FA_MAX_PRDS          65535u /* PRDTL is 16 bits */
#define FA_SECTOR_BYTES      512u
#define FA_LOG_BYTES         512u  /* one log page */

/* Command header DW0 fields */
#define FA_HDR_CFL_LSB       0u
#define FA_HDR_A             5u
#define FA_HDR_W             6u
#define FA_HDR_P             7u
#define FA_HDR_R             8u
#define FA_HDR_B             9u
#define FA_HDR_C             10u
#define FA_HDR_PMP_LSB       12u
#define FA_HDR_PRDTL_LSB     16u
/* PRD DW3 */
#define FA_PRD_I             31u

/* Received-FIS region offsets (section 4.2.1) */
#define FA_RFIS_DSFIS_OFS    0x00u
#define FA_RFIS_PSFIS_OFS    0x20u
#define FA_RFIS_RFIS_OFS     0x40u
#define FA_RFIS_SDBFIS_OFS   0x58u
#define FA_RFIS_UFIS_OFS     0x60u

/* FIS and ATA command codes (Serial ATA specification; ATA/ATAPI Command Set) */
#define FA_FIS_TYPE_H2D      0x27u
#define FA_CFIS_DWORDS       5u
#define FA_ATA_READ_DMA_EXT        0x25u
#define FA_ATA_WRITE_DMA_EXT       0x35u
#define FA_ATA_READ_FPDMA_QUEUED   0x60u
#define FA_ATA_WRITE_FPDMA_QUEUED  0x61u
#define FA_ATA_READ_LOG_EXT        0x2Fu
#define FA_ATA_LOG_NCQ_ERROR       0x10u
#define FA_ATA_DEV_LBA             0x40u /* device register: LBA mode */
#define FA_NCQ_LOG_NQ              7u    /* byte 0 of the NCQ error log: no queued error */
#define FA_NCQ_LOG_TAG_MASK        0x1Fu

/* PxIS bits that end a command with an error */
#define FA_PXIS_ERR_MASK  (FA_PXIS_TFES_MASK | FA_PXIS_HBFS_MASK | FA_PXIS_HBDS_MASK | \
                           FA_PXIS_IFS_MASK | FA_PXIS_OFS_MASK | FA_PXIS_PRCS_MASK)

/* One data buffer of a command: physical address (bit 0 zero), even byte count up to 4 MB,
 * irq: the PRD's I bit (PxIS.DPS once the entry has been transferred). */
typedef struct fa_ahci_prd {
  uint64_t addr;
  uint32_t bytes;
  int irq;
} fa_ahci_prd_t;

/* An ATA command as the driver builds it. */
typedef struct fa_ahci_ata {
  uint8_t command;  /* FA_ATA_* */
  uint64_t lba;     /* 48 bits */
  uint32_t count;   /* sectors, 1 .. 65536 (65536 is sent as 0) */
  int write;        /* data from memory to the device (command header W) */
  int queued;       /* FPDMA QUEUED: the tag is the slot, count in the features */
  uint8_t features; /* non-queued commands: features 7:0 */
  uint32_t xfer_bytes; /* bytes the command moves (the PRD sum must cover it) */
} fa_ahci_ata_t;

typedef struct fa_ahci_port {
  int allocated;
  uint64_t clb;                   /* command list */
  uint64_t fb;                    /* received-FIS region */
  uint64_t ctba[FA_MAX_SLOTS];    /* command table of each slot */
  uint32_t ct_prds;               /* PRD entries per command table */
  uint64_t log_buf;               /* READ LOG EXT page buffer */
  uint32_t queued;                /* slots issued as queued commands, not yet seen complete */
} fa_ahci_port_t;

typedef struct fa_ahci {
  fa_ahci_hif_t hif;
  fa_ahci_timeouts_t tmo;
  uint32_t cap;
  uint32_t cap2;
  uint32_t pi;
  uint32_t vs;
  uint32_t n_ports;  /* CAP.NP + 1 */
  uint32_t n_slots;  /* CAP.NCS + 1 */
  fa_ahci_port_t port[FA_MAX_PORTS];
} fa_ahci_t;

/* What fa_ahci_wait and fa_ahci_recover saw. */
typedef struct fa_ahci_status {
  uint32_t is;      /* PxIS as read (wait: the bits it cleared; error: left set) */
  uint32_t tfd;     /* PxTFD */
  uint32_t ci;      /* PxCI */
  uint32_t sact;    /* PxSACT */
  uint32_t serr;    /* PxSERR */
  uint32_t cmd;     /* PxCMD (recover: before ST was cleared; CCS = the failing slot) */
  int clo_used;     /* recover: PxCMD.CLO was needed (BSY or DRQ set) */
  int comreset_used; /* recover: a COMRESET was needed (BSY or DRQ set, CAP.SCLO = 0) */
  int failed_tag;   /* recover, NCQ: the tag from the NCQ error log, else -1 */
  uint8_t log_status; /* recover, NCQ: status and error of the failed queued command */
  uint8_t log_error;
} fa_ahci_status_t;

/* ---------------------------------------------------------------------------------------- */
/* API                                                                                       */
/* ---------------------------------------------------------------------------------------- */
/* The timeouts of the specification (and the driver's choices, see fa_ahci_timeouts_t). */
void fa_ahci_timeouts_default(fa_ahci_timeouts_t* t);

/* Store the host interface and the timeouts; no register access. */
int fa_ahci_init(fa_ahci_t* d, const fa_ahci_hif_t* hif, const fa_ahci_timeouts_t* t);

/* HBA reset (section 10.4.3): GHC.HR = 1, wait until HR reads 0, GHC.AE = 1; then read CAP,
 * PI, CAP2 and VS into d. Interrupts stay off (GHC.IE = 0). */
int fa_ahci_hba_reset(fa_ahci_t* d);

/* GHC.IE on or off (GHC.AE stays 1). */
void fa_ahci_irq_global(fa_ahci_t* d, int on);

/* Allocate and clear the port's command list, received-FIS region, one command table per slot
 * with room for max_prds PRD entries, and a log buffer; no register access. */
int fa_ahci_port_alloc(fa_ahci_t* d, uint32_t p, uint32_t max_prds);

/* Port initialization (section 10.1.2): stop the port if it runs (ST, then FRE), program
 * PxCLB/PxCLBU/PxFB/PxFBU, clear PxSERR, set PxCMD.FRE. */
int fa_ahci_port_init(fa_ahci_t* d, uint32_t p);

/* Port start (section 10.3.1): FRE must be 1 and CR 0; wait for PxSSTS.DET = 3 and PxTFD.STS
 * BSY = DRQ = 0; clear PxSERR, PxIS and IS bit p; PxIE = pxie; PxCMD.ST = 1. */
int fa_ahci_port_start(fa_ahci_t* d, uint32_t p, uint32_t pxie);

/* Port stop (section 10.3.2): PxCMD.ST = 0, wait CR = 0; with fis_off also FRE = 0, wait
 * FR = 0. The HBA clears PxCI and PxSACT. */
int fa_ahci_port_stop(fa_ahci_t* d, uint32_t p, int fis_off);

/* COMRESET (section 10.4.2): PxSCTL.DET = 1 for comreset_us, DET = 0, wait DET = 3, clear
 * PxSERR. The port must be stopped (ST = 0). */
int fa_ahci_port_comreset(fa_ahci_t* d, uint32_t p);

/* The five CFIS dwords of READ/WRITE DMA EXT and READ/WRITE FPDMA QUEUED (tag). */
void fa_ahci_cfis_dma_ext(uint32_t cfis[FA_CFIS_DWORDS], int write, uint64_t lba,
                          uint32_t count);
void fa_ahci_cfis_fpdma(uint32_t cfis[FA_CFIS_DWORDS], int write, uint32_t tag, uint64_t lba,
                        uint32_t count);
/* Fill a for a DMA EXT or FPDMA command of count sectors. */
void fa_ahci_ata_rw(fa_ahci_ata_t* a, int write, int queued, uint64_t lba, uint32_t count);

/* Build slot's command header, CFIS and PRD table; PRDBC = 0. Checks alignment, byte counts
 * and that the PRDs cover a->xfer_bytes. No register access. */
int fa_ahci_build(fa_ahci_t* d, uint32_t p, uint32_t slot, const fa_ahci_ata_t* a,
                  const fa_ahci_prd_t* prds, uint32_t n_prds);

/* Issue built slots: non-queued by PxCI; queued by PxSACT, then PxCI. */
int fa_ahci_issue(fa_ahci_t* d, uint32_t p, uint32_t mask);
int fa_ahci_issue_ncq(fa_ahci_t* d, uint32_t p, uint32_t mask);

/* Poll until every slot of mask reads 0 in PxCI and PxSACT, or an error bit sets in PxIS.
 * Done: the PxIS bits seen are cleared (and IS bit p), FA_OK. Error: nothing is cleared,
 * FA_ERR_DEVICE or FA_ERR_HOST; FA_ERR_TIMEOUT after timeout_us. st may be 0. */
int fa_ahci_wait(fa_ahci_t* d, uint32_t p, uint32_t mask, uint32_t timeout_us,
                 fa_ahci_status_t* st);

/* Error recovery (section 6.2.2): PxCMD.ST = 0, wait CR = 0, clear PxSERR, PxIS and IS bit p;
 * if PxTFD.STS BSY or DRQ: PxCMD.CLO (CAP.SCLO = 1) or COMRESET; PxCMD.ST = 1. When queued
 * commands were outstanding, READ LOG EXT page 10h through slot log_slot names the failed tag
 * (st->failed_tag) and ends the device's error state. PxCI and PxSACT read 0 afterwards: the
 * caller reissues what it still wants (st->ci, st->sact: outstanding at the error). */
int fa_ahci_recover(fa_ahci_t* d, uint32_t p, uint32_t log_slot, fa_ahci_status_t* st);

#ifdef __cplusplus
}
#endif

#endif /* FA_AHCI_DRV_H */
