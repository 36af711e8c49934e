/*
 * DPI-C side of the sw_drv test: runs the C driver (sw/fa_ahci_drv.c) inside the top-level
 * testbench, one driver call ("operation") at a time, with its host interface served by the
 * SystemVerilog test (dv/tests/fa_test_sw_drv.svh).
 *
 * Verilator 5.052 does not allow timing controls in DPI-exported tasks, so a C function cannot
 * call an SV task that waits for the AXI4-Lite driver. The driver therefore runs as a
 * coroutine (ucontext) on its own stack: a register access or a delay stores the request and
 * switches back to the SV caller of fa_sw_drv_resume, which performs it through the AXI4-Lite
 * driver u_axil (taking simulated time) and resumes the coroutine with the read data. Memory
 * accesses take no simulated time: they call exported SV functions that use the memory
 * model's backdoor, as the SV software layer does. DMA memory comes from a bump allocator over
 * a window that the test gives. The driver code itself is the same as on a SoC.
 */
#ifndef __cplusplus
#define _XOPEN_SOURCE 700 /* ucontext under -std=c99 */
#endif
#include <stdint.h>
#include <ucontext.h>

#include "../../../sw/fa_ahci_drv.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Exported by the SV test: memory model backdoor. */
extern int fa_sw_drv_mem_rd32(long long addr);
extern void fa_sw_drv_mem_wr32(long long addr, int value);

/* Requests to the SV side. */
#define SWDRV_REQ_RD    1
#define SWDRV_REQ_WR    2
#define SWDRV_REQ_DELAY 3

/* Operations (the SV test names the same numbers). */
#define SWDRV_OP_HBA_RESET  0
#define SWDRV_OP_PORT_ALLOC 1
#define SWDRV_OP_PORT_INIT  2
#define SWDRV_OP_PORT_START 3
#define SWDRV_OP_PORT_STOP  4
#define SWDRV_OP_IRQ_GLOBAL 5
#define SWDRV_OP_BUILD      6
#define SWDRV_OP_ISSUE      7
#define SWDRV_OP_WAIT       8
#define SWDRV_OP_RECOVER    9
#define SWDRV_OP_ISSUE_NCQ  10

#define SWDRV_STACK_BYTES (256 * 1024)
#define SWDRV_MAX_PRDS    256

static fa_ahci_t drv;
static fa_ahci_hif_t hif;
static fa_ahci_timeouts_t tmo;
static fa_ahci_prd_t prd_list[SWDRV_MAX_PRDS];
static uint32_t prd_count;
static uint64_t dma_next;
static uint64_t dma_end;
static fa_ahci_status_t status;

static ucontext_t sv_ctx;
static ucontext_t drv_ctx;
static long long drv_stack[SWDRV_STACK_BYTES / sizeof(long long)];
static int op_running;
static int op_code;
static int op_args[5];
static uint64_t op_lba;
static int op_rc;
static int req_kind;
static uint32_t req_addr;
static uint32_t req_data;
static uint32_t rsp_data;
static uint32_t n_rd;
static uint32_t n_wr;
static uint32_t n_delay;

/* ---------------------------------------------------------------------------------------- */
/* Host interface of the testbench                                                           */
/* ---------------------------------------------------------------------------------------- */
static uint32_t request(int kind, uint32_t addr, uint32_t data) {
  req_kind = kind;
  req_addr = addr;
  req_data = data;
  swapcontext(&drv_ctx, &sv_ctx);
  return rsp_data;
}

static uint32_t tb_reg_rd32(void* ctx, uint32_t ofs) {
  (void)ctx;
  n_rd++;
  return request(SWDRV_REQ_RD, ofs, 0u);
}

static void tb_reg_wr32(void* ctx, uint32_t ofs, uint32_t value) {
  (void)ctx;
  n_wr++;
  (void)request(SWDRV_REQ_WR, ofs, value);
}

static uint32_t tb_mem_rd32(void* ctx, uint64_t pa) {
  (void)ctx;
  return (uint32_t)fa_sw_drv_mem_rd32((long long)pa);
}

static void tb_mem_wr32(void* ctx, uint64_t pa, uint32_t value) {
  (void)ctx;
  fa_sw_drv_mem_wr32((long long)pa, (int)value);
}

static uint64_t tb_dma_alloc(void* ctx, uint32_t bytes, uint32_t align) {
  uint64_t a;
  (void)ctx;
  a = (dma_next + align - 1u) & ~((uint64_t)align - 1u);
  if (a + bytes > dma_end) return 0u;
  dma_next = a + bytes;
  return a;
}

static void tb_delay_us(void* ctx, uint32_t us) {
  (void)ctx;
  n_delay++;
  (void)request(SWDRV_REQ_DELAY, 0u, us);
}

/* ---------------------------------------------------------------------------------------- */
/* Operations                                                                                */
/* ---------------------------------------------------------------------------------------- */
static void run_op(void) {
  fa_ahci_ata_t a;
  uint32_t p = (uint32_t)op_args[0];
  switch (op_code) {
    case SWDRV_OP_HBA_RESET: op_rc = fa_ahci_hba_reset(&drv); break;
    case SWDRV_OP_PORT_ALLOC: op_rc = fa_ahci_port_alloc(&drv, p, (uint32_t)op_args[1]); break;
    case SWDRV_OP_PORT_INIT: op_rc = fa_ahci_port_init(&drv, p); break;
    case SWDRV_OP_PORT_START:
      op_rc = fa_ahci_port_start(&drv, p, (uint32_t)op_args[1]);
      break;
    case SWDRV_OP_PORT_STOP: op_rc = fa_ahci_port_stop(&drv, p, op_args[1]); break;
    case SWDRV_OP_IRQ_GLOBAL:
      fa_ahci_irq_global(&drv, op_args[0]);
      op_rc = FA_OK;
      break;
    case SWDRV_OP_BUILD:
      /* args: port, slot, write, queued, count; lba */
      fa_ahci_ata_rw(&a, op_args[2], op_args[3], op_lba, (uint32_t)op_args[4]);
      op_rc = fa_ahci_build(&drv, p, (uint32_t)op_args[1], &a, prd_list, prd_count);
      break;
    case SWDRV_OP_ISSUE: op_rc = fa_ahci_issue(&drv, p, (uint32_t)op_args[1]); break;
    case SWDRV_OP_ISSUE_NCQ: op_rc = fa_ahci_issue_ncq(&drv, p, (uint32_t)op_args[1]); break;
    case SWDRV_OP_WAIT:
      op_rc = fa_ahci_wait(&drv, p, (uint32_t)op_args[1], (uint32_t)op_args[2], &status);
      break;
    case SWDRV_OP_RECOVER:
      op_rc = fa_ahci_recover(&drv, p, (uint32_t)op_args[1], &status);
      break;
    default: op_rc = FA_ERR_ARG; break;
  }
  op_running = 0;
}

/* ---------------------------------------------------------------------------------------- */
/* DPI-C imports                                                                             */
/* ---------------------------------------------------------------------------------------- */
/* Host interface and timeouts; DMA memory from [dma_base, dma_base + dma_bytes). */
int fa_sw_drv_setup(long long dma_base, int dma_bytes, int poll_us, int timeout_us) {
  hif.ctx = 0;
  hif.reg_rd32 = tb_reg_rd32;
  hif.reg_wr32 = tb_reg_wr32;
  hif.mem_rd32 = tb_mem_rd32;
  hif.mem_wr32 = tb_mem_wr32;
  hif.dma_alloc = tb_dma_alloc;
  hif.delay_us = tb_delay_us;
  fa_ahci_timeouts_default(&tmo);
  tmo.poll_us = (uint32_t)poll_us;
  tmo.hr_us = (uint32_t)timeout_us;
  tmo.cr_us = (uint32_t)timeout_us;
  tmo.fr_us = (uint32_t)timeout_us;
  tmo.clo_us = (uint32_t)timeout_us;
  tmo.link_us = (uint32_t)timeout_us;
  tmo.bsy_us = (uint32_t)timeout_us;
  tmo.cmd_us = (uint32_t)timeout_us;
  tmo.comreset_us = 1u;
  dma_next = (uint64_t)dma_base;
  dma_end = (uint64_t)dma_base + (uint32_t)dma_bytes;
  prd_count = 0u;
  op_running = 0;
  n_rd = 0u;
  n_wr = 0u;
  n_delay = 0u;
  return fa_ahci_init(&drv, &hif, &tmo);
}

void fa_sw_drv_prd_clear(void) {
  prd_count = 0u;
}

int fa_sw_drv_prd_add(long long addr, int bytes, int irq) {
  if (prd_count >= SWDRV_MAX_PRDS) return -1;
  prd_list[prd_count].addr = (uint64_t)addr;
  prd_list[prd_count].bytes = (uint32_t)bytes;
  prd_list[prd_count].irq = irq;
  prd_count++;
  return 0;
}

/* Start an operation; fa_sw_drv_resume runs it. Returns -1 when one is still running. */
int fa_sw_drv_start(int op, int a0, int a1, int a2, int a3, int a4, long long lba) {
  if (op_running) return -1;
  op_code = op;
  op_args[0] = a0;
  op_args[1] = a1;
  op_args[2] = a2;
  op_args[3] = a3;
  op_args[4] = a4;
  op_lba = (uint64_t)lba;
  op_rc = 0;
  getcontext(&drv_ctx);
  drv_ctx.uc_stack.ss_sp = drv_stack;
  drv_ctx.uc_stack.ss_size = sizeof(drv_stack);
  drv_ctx.uc_link = &sv_ctx;
  makecontext(&drv_ctx, run_op, 0);
  op_running = 1;
  req_kind = 0;
  return 0;
}

/* Run the operation until its next register access or delay (returns 1 with the request in
 * kind/addr/data) or its end (returns 0). rsp: read data of the previous request. */
int fa_sw_drv_resume(int rsp, int* kind, int* addr, int* data) {
  if (!op_running) {
    *kind = 0;
    *addr = 0;
    *data = 0;
    return 0;
  }
  rsp_data = (uint32_t)rsp;
  swapcontext(&sv_ctx, &drv_ctx);
  if (!op_running) {
    *kind = 0;
    *addr = 0;
    *data = 0;
    return 0;
  }
  *kind = req_kind;
  *addr = (int)req_addr;
  *data = (int)req_data;
  return 1;
}

int fa_sw_drv_rc(void) {
  return op_rc;
}

/* Status of the last wait or recover: 0 PxIS, 1 PxTFD, 2 PxCI, 3 PxSACT, 4 PxSERR, 5 PxCMD,
 * 6 CLO used, 7 COMRESET used, 8 failed tag; HBA: 16 CAP, 17 PI, 18 CAP2, 19 VS, 20 ports,
 * 21 slots; counts: 24 register reads, 25 writes, 26 delays. */
int fa_sw_drv_out(int i) {
  switch (i) {
    case 0: return (int)status.is;
    case 1: return (int)status.tfd;
    case 2: return (int)status.ci;
    case 3: return (int)status.sact;
    case 4: return (int)status.serr;
    case 5: return (int)status.cmd;
    case 6: return status.clo_used;
    case 7: return status.comreset_used;
    case 8: return status.failed_tag;
    case 16: return (int)drv.cap;
    case 17: return (int)drv.pi;
    case 18: return (int)drv.cap2;
    case 19: return (int)drv.vs;
    case 20: return (int)drv.n_ports;
    case 21: return (int)drv.n_slots;
    case 24: return (int)n_rd;
    case 25: return (int)n_wr;
    case 26: return (int)n_delay;
    default: return 0;
  }
}

/* Addresses the driver allocated for port p: 0 command list, 1 received-FIS region, 2
 * command table of slot, 3 log buffer. */
long long fa_sw_drv_addr(int p, int what, int slot) {
  const fa_ahci_port_t* pt;
  if (p < 0 || p >= (int)FA_MAX_PORTS) return 0;
  pt = &drv.port[p];
  switch (what) {
    case 0: return (long long)pt->clb;
    case 1: return (long long)pt->fb;
    case 2: return (slot >= 0 && slot < (int)FA_MAX_SLOTS) ? (long long)pt->ctba[slot] : 0;
    case 3: return (long long)pt->log_buf;
    default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
