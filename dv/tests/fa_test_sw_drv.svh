// Test sw_drv: the C driver sw/fa_ahci_drv.c runs against the real register path (AXI4-Lite
// driver u_axil) and the AXI4 memory model, through DPI-C (dv/tests/sw_drv/fa_sw_drv_dpi.c:
// the driver runs as a coroutine; each register access or delay it makes is served here, each
// memory access goes to the memory model's backdoor). Expected values come from the bench: the
// configuration, the reference model, the bench's own encoding of command headers, CFISes and
// PRD entries (fa_tb_cmd), and the drive's media. On the last port:
// 1. HBA reset and capabilities: the driver's return code, its CAP/PI/VS against the
//    configuration (ports, slots, S64A, SCLO) and Serial ATA AHCI 1.3.1 (VS 1.3.1); GHC.AE = 1,
//    HR = 0, IE = 0.
// 2. Port bring-up (sections 10.1.2, 10.3.1): structures the driver allocated (alignment, in
//    its window) registered with the model and the stray-write checker; PxCLB/PxFB hold them;
//    after the start PxCMD ST/CR/FRE/FR = 1, PxSSTS, PxSIG, PxTFD, PxSERR = 0, PxIS = 0, FIS
//    region (signature) against the model.
// 3. WRITE DMA EXT then READ DMA EXT of the same sectors, several PRDs of uneven sizes (one
//    across 4 KB, some with I), through the driver: the command header, CFIS and PRD table it
//    built against the bench's encoding; after its wait: every check of a completed command
//    (sw_check_cmd: buffers and guards, media, PRDBC, FIS region, completion order), the PxIS
//    bits it saw and cleared against the model, PxCI, PxSERR, PxTFD, interrupt line low; the
//    read-back equal to the written bytes.
// 4. Device error and the driver's recovery (section 6.2.2.1), twice: a WRITE DMA EXT that
//    the drive aborts (status 0x51, ABRT), and a READ DMA EXT that fails after 1 KB with BSY
//    still set in the status (0xD1, UNC), so that the driver must use PxCMD.CLO. The driver's
//    wait returns the device error with PxIS, PxTFD and PxCI as the model predicts; media and
//    buffers as predicted; the recovery's CR fall with no AXI transaction open; after it ST
//    and CR 1, CLO 0, PxCI, PxIS, PxSERR 0, BSY and DRQ 0, and whether CLO was used; then a
//    WRITE/READ pair completes.
// 5. Port stop with FIS receive off: ST, CR, FRE, FR read 0.
// The bench's end-of-test checks (final memory and media compare, AXI idle, model errors)
// follow. NCQ (FPDMA QUEUED issue and completion, READ LOG EXT page 10h) is not run here.
// Configuration: both; seed: any.

// DPI-C (dv/tests/sw_drv/fa_sw_drv_dpi.c).
import "DPI-C" function int fa_sw_drv_setup(
  input longint dma_base,
  input int     dma_bytes,
  input int     poll_us,
  input int     timeout_us
);
import "DPI-C" function void fa_sw_drv_prd_clear();
import "DPI-C" function int fa_sw_drv_prd_add(
  input longint addr,
  input int     bytes,
  input int     irq
);
import "DPI-C" function int fa_sw_drv_start(
  input int     op,
  input int     a0,
  input int     a1,
  input int     a2,
  input int     a3,
  input int     a4,
  input longint lba
);
import "DPI-C" context function int fa_sw_drv_resume(
  input  int rsp,
  output int kind,
  output int addr,
  output int data
);
import "DPI-C" function int fa_sw_drv_rc();
import "DPI-C" function int fa_sw_drv_out(input int i);
import "DPI-C" function longint fa_sw_drv_addr(
  input int p,
  input int what,
  input int slot
);
export "DPI-C" function fa_sw_drv_mem_rd32;
export "DPI-C" function fa_sw_drv_mem_wr32;

// Requests and operations, as numbered in the DPI-C file.
localparam int SWDRV_REQ_RD = 1;
localparam int SWDRV_REQ_WR = 2;
localparam int SWDRV_REQ_DELAY = 3;
localparam int SWDRV_OP_HBA_RESET = 0;
localparam int SWDRV_OP_PORT_ALLOC = 1;
localparam int SWDRV_OP_PORT_INIT = 2;
localparam int SWDRV_OP_PORT_START = 3;
localparam int SWDRV_OP_PORT_STOP = 4;
localparam int SWDRV_OP_IRQ_GLOBAL = 5;
localparam int SWDRV_OP_BUILD = 6;
localparam int SWDRV_OP_ISSUE = 7;
localparam int SWDRV_OP_WAIT = 8;
localparam int SWDRV_OP_RECOVER = 9;
localparam int SWDRV_OUT_IS = 0;
localparam int SWDRV_OUT_TFD = 1;
localparam int SWDRV_OUT_CI = 2;
localparam int SWDRV_OUT_CLO = 6;
localparam int SWDRV_OUT_COMRESET = 7;
localparam int SWDRV_OUT_TAG = 8;
localparam int SWDRV_OUT_CAP = 16;
localparam int SWDRV_OUT_PI = 17;
localparam int SWDRV_OUT_VS = 19;
localparam int SWDRV_OUT_NPORTS = 20;
localparam int SWDRV_OUT_NSLOTS = 21;
localparam int SWDRV_OUT_NRD = 24;
localparam int SWDRV_OUT_NWR = 25;
localparam int SWDRV_OUT_NDELAY = 26;
localparam int SWDRV_ADDR_CLB = 0;
localparam int SWDRV_ADDR_FB = 1;
localparam int SWDRV_ADDR_CTBA = 2;
// Driver return codes (sw/fa_ahci_drv.h).
localparam int SWDRV_FA_OK = 0;
localparam int SWDRV_FA_ERR_DEVICE = -5;
// The driver's delays in core cycles per microsecond (500 MHz core clock).
localparam int unsigned SWDRV_CYC_PER_US = 500;
// DMA window of the driver: the first 256 KB of the port's area (the bench's data buffers
// start at SW_DATA_OFS above it); PRD entries per command table; poll interval and timeouts.
localparam int unsigned SWDRV_DMA_BYTES = 32'(SW_DATA_OFS);
localparam int unsigned SWDRV_MAX_PRDS = 16;
localparam int unsigned SWDRV_POLL_US = 1;
localparam int unsigned SWDRV_TIMEOUT_US = 400;
// Serial ATA AHCI 1.3.1: VS = 1.3.1, CAP.S64A bit 31, CAP.SCLO bit 24, GHC.HR bit 0, PxCMD.CLO
// bit 3; ATA status BSY with DRDY, DSC and ERR (0xD1).
localparam bit [31:0] SWDRV_VS_1_3_1 = 32'h0001_0301;
localparam int unsigned SWDRV_CAP_S64A = 31;
localparam int unsigned SWDRV_CAP_SCLO = 24;
localparam int unsigned SWDRV_GHC_HR = 0;
localparam int unsigned SWDRV_PXCMD_CLO = 3;
localparam bit [7:0] SWDRV_STS_BSY_ERR = 8'hD1;

function automatic int fa_sw_drv_mem_rd32(input longint addr);
  return int'(fa_tb_top.u_mem.bd_read32(addr));
endfunction

function automatic void fa_sw_drv_mem_wr32(input longint addr, input int value);
  fa_tb_top.u_mem.bd_write32(addr, value);
endfunction

// One driver operation: start it, then serve its register accesses (through the software
// layer's AXI4-Lite path) and delays until it returns; rc is its return code.
task automatic swdrv_op(output int rc, input int op, input int a0, input int a1, input int a2,
                        input int a3, input int a4, input longint lba);
  int kind;
  int addr;
  int data;
  int rsp;
  bit [31:0] d;
  rc = -100;
  if (fa_sw_drv_start(op, a0, a1, a2, a3, a4, lba) != 0) begin
    fail($sformatf("driver operation %0d started while another one runs", op));
    return;
  end
  rsp = 0;
  while (fa_sw_drv_resume(
      rsp, kind, addr, data
  ) != 0) begin
    rsp = 0;
    case (kind)
      SWDRV_REQ_RD: begin
        reg_rd(addr, d);
        rsp = int'(d);
      end
      SWDRV_REQ_WR: reg_wr(addr, data);
      SWDRV_REQ_DELAY: wait_cycles(data * SWDRV_CYC_PER_US);
      default: begin
        fail($sformatf("driver operation %0d: unknown request %0d", op, kind));
        return;
      end
    endcase
  end
  rc = fa_sw_drv_rc();
endtask

task automatic swdrv_expect_ok(int op, int a0, int a1, int a2, string what);
  int rc;
  swdrv_op(rc, op, a0, a1, a2, 0, 0, 0);
  void'(sb.cmp_int($sformatf("driver return code of %s", what), SWDRV_FA_OK, rc));
  sb_check();
endtask

// The command header, CFIS and PRD table the driver built for c, against the bench's own
// encoding (fa_tb_cmd.hdr_dw0, cfis, prds); PRDBC 0.
function automatic void swdrv_check_build(fa_tb_cmd c);
  bit [31:0] e[$];
  bit [31:0] a[$];
  bit [31:0] cf[5];
  longint unsigned h;
  h = longint'(fa_sw_drv_addr(c.port, SWDRV_ADDR_CLB, 0)) + longint'(c.slot) * SW_CMD_HDR_BYTES;
  e = '{c.hdr_dw0(), 32'h0, c.ctba[31:0], c.ctba[63:32], 32'h0, 32'h0, 32'h0, 32'h0};
  for (int k = 0; k < 8; k++) a.push_back(fa_tb_top.u_mem.bd_read32(h + longint'(4 * k)));
  void'(sb.cmp_dwords(
      $sformatf("port %0d slot %0d command header built by the driver", c.port, c.slot), e, a
  ));
  e.delete();
  a.delete();
  c.cfis(cf);
  for (int k = 0; k < 5; k++) begin
    e.push_back(cf[k]);
    a.push_back(fa_tb_top.u_mem.bd_read32(c.ctba + longint'(4 * k)));
  end
  void'(sb.cmp_dwords(
      $sformatf("port %0d slot %0d CFIS built by the driver", c.port, c.slot), e, a
  ));
  e.delete();
  a.delete();
  foreach (c.prds[i]) begin
    longint unsigned ea;
    ea = c.ctba + SW_CT_PRDT_OFS + longint'(i) * SW_PRD_BYTES;
    e.push_back(c.prds[i].addr[31:0]);
    e.push_back(c.prds[i].addr[63:32]);
    e.push_back(32'h0);
    e.push_back({c.prds[i].irq, 9'h0, 22'(c.prds[i].bytes - 1)});
    for (int k = 0; k < 4; k++) a.push_back(fa_tb_top.u_mem.bd_read32(ea + longint'(4 * k)));
  end
  void'(sb.cmp_dwords(
      $sformatf("port %0d slot %0d PRD table built by the driver", c.port, c.slot), e, a
  ));
endfunction

// Build (through the driver) and issue c: areas registered with the ordering checker, the
// driver's structures checked, the model told of the issue.
task automatic swdrv_build_issue(fa_tb_cmd c);
  int rc;
  longint unsigned h;
  c.ctba = longint'(fa_sw_drv_addr(c.port, SWDRV_ADDR_CTBA, c.slot));
  h = longint'(fa_sw_drv_addr(c.port, SWDRV_ADDR_CLB, 0)) + longint'(c.slot) * SW_CMD_HDR_BYTES;
  fa_tb_top.u_order.cmd_begin(c.port, c.slot);
  foreach (c.prds[i]) begin
    fa_tb_top.u_order.cmd_area(c.port, c.slot, 1'b0, c.prds[i].addr, c.prds[i].bytes);
  end
  fa_tb_top.u_order.cmd_area(c.port, c.slot, 1'b1, h + SW_HDR_PRDBC_OFS, 4);
  fa_sw_drv_prd_clear();
  foreach (c.prds[i]) begin
    if (fa_sw_drv_prd_add(c.prds[i].addr, int'(c.prds[i].bytes), int'(c.prds[i].irq)) != 0) begin
      fail("too many PRD entries for the DPI-C PRD list");
      return;
    end
  end
  swdrv_op(rc, SWDRV_OP_BUILD, c.port, c.slot, c.is_write, 0, c.sectors, c.lba);
  void'(sb.cmp_int(
      $sformatf("driver return code of the build of %s", c.describe()), SWDRV_FA_OK, rc
  ));
  swdrv_check_build(c);
  sb_check();
  model.predict_issue(c);
  c.issue_cyc = fa_tb_top.now_cyc();
  swdrv_expect_ok(SWDRV_OP_ISSUE, c.port, 32'(1) << c.slot, 0, "the issue (PxCI)");
endtask

// Wait through the driver; rc_exp is the return code the bench expects.
task automatic swdrv_wait(fa_tb_cmd c, int rc_exp);
  int rc;
  swdrv_op(rc, SWDRV_OP_WAIT, c.port, 32'(1) << c.slot, sw_cmd_timeout(c.xfer_bytes
           ) / SWDRV_CYC_PER_US, 0, 0, 0);
  void'(sb.cmp_int($sformatf("driver return code of the wait for %s", c.describe()), rc_exp, rc));
  if (!sb.ok()) sw_diag(c.port);
  sb_check();
endtask

// A command run to good completion through the driver, with every check of sw_run_batch.
task automatic swdrv_run(fa_tb_cmd c);
  bit [31:0] v;
  bit [31:0] seen;
  int unsigned p;
  p = c.port;
  sw_prepare(c);
  swdrv_build_issue(c);
  swdrv_wait(c, SWDRV_FA_OK);
  seen = fa_sw_drv_out(SWDRV_OUT_IS);
  c.done_cyc = fa_tb_top.now_cyc();
  sw_check_cmd(c);
  // The driver cleared the PxIS bits it saw; a bit that rose after its read is still set.
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxIS seen by the driver and left after it", p), model.exp_is[p], seen | v
  ));
  if (v != 0) begin
    port_wr(p, FA_PREG_IS, v);
    reg_wr(int'(FA_REG_IS), 32'(1) << p);
  end
  model.clear_is(p, 32'hffff_ffff);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxTFD returned by the driver", p
      ),
      model.exp_tfd[p],
      fa_sw_drv_out(
          SWDRV_OUT_TFD
      ),
      32'hffff
  ));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI", p), model.exp_ci[p], v));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR", p), 32'h0, v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS after the driver's completion", p), 32'h0, v));
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o after the driver's completion", p), 0, fa_tb_top.irq_port[p]
  ));
  if (!sb.ok()) sw_diag(p);
  sb_check();
endtask

// WRITE DMA EXT then READ DMA EXT of the same sectors through the driver; read-back check.
task automatic swdrv_write_read(int unsigned p, int unsigned slot, longint unsigned lba,
                                int unsigned sectors, int unsigned wr_sizes[$],
                                int unsigned rd_sizes[$], int salt);
  fa_tb_cmd w;
  fa_tb_cmd r;
  bit [7:0] got[$];
  sw_alloc_reset(p);
  w = sw_new_cmd(p, slot % NS, FA_TB_ATA_WRITE_DMA_EXT, lba, sectors);
  sw_layout(w, wr_sizes, salt);
  swdrv_run(w);
  r = sw_new_cmd(p, (slot + 1) % NS, FA_TB_ATA_READ_DMA_EXT, lba, sectors);
  sw_layout(r, rd_sizes, salt + 1);
  swdrv_run(r);
  foreach (r.prds[j]) begin
    bit [7:0] b[$];
    b = fa_tb_top.u_mem.bd_read(r.prds[j].addr, r.prds[j].bytes);
    foreach (b[m]) got.push_back(b[m]);
  end
  void'(sb.cmp_bytes(
      $sformatf(
          "port %0d read-back of %0d sectors at LBA %0d (driver)", p, sectors, lba
      ),
      0,
      w.wdata,
      got
  ));
  sb_check();
  $display("[sw_drv] %0d sectors at LBA %0d: write %0d PRDs, read %0d PRDs ok", sectors, lba,
           w.prds.size(), r.prds.size());
endtask

// A command the drive ends with ERR, and the driver's recovery.
task automatic swdrv_dev_error(fa_tb_cmd c, bit [7:0] status, bit [7:0] error,
                               int unsigned after_dw);
  bit [31:0] v;
  bit [31:0] m[$];
  bit [31:0] a[$];
  longint unsigned since;
  int rc;
  int unsigned p;
  bit busy;
  p = c.port;
  busy = status[FA_ATA_STS_BSY] || status[FA_ATA_STS_DRQ];
  fa_tb_top.knob_err_status[p] = status;
  fa_tb_top.knob_err_error[p] = error;
  fa_tb_top.knob_err_after_dw[p] = after_dw;
  fa_tb_top.knob_err_seq[p]++;
  wait_cycles(2);
  sw_prepare(c);
  swdrv_build_issue(c);
  swdrv_wait(c, SWDRV_FA_ERR_DEVICE);
  model.predict_dev_error(c, status, error, 4 * after_dw);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxIS returned by the driver after the device error", p
      ),
      model.exp_is[p],
      fa_sw_drv_out(
          SWDRV_OUT_IS)
  ));
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxTFD returned by the driver after the device error", p
      ),
      model.exp_tfd[p],
      fa_sw_drv_out(
          SWDRV_OUT_TFD
      ),
      32'hffff
  ));
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxCI returned by the driver after the device error", p
      ),
      model.exp_ci[p],
      fa_sw_drv_out(
          SWDRV_OUT_CI)
  ));
  sw_check_fis_region(p);
  foreach (c.prds[i]) begin
    sw_check_bytes($sformatf("port %0d slot %0d PRD %0d buffer after the device error", p, c.slot, i
                   ), c.prds[i].addr - SW_GUARD, c.prds[i].bytes + 2 * SW_GUARD);
  end
  if (c.is_write) begin
    for (int unsigned s = 0; s < c.sectors; s++) begin
      for (int unsigned i = 0; i < FA_TB_SECTOR_DW; i++) begin
        m.push_back(fa_tb_top.media_h[p].default_dword(c.lba + s, i));
        a.push_back(fa_tb_top.media_h[p].read_dword(c.lba + s, i));
      end
    end
    void'(sb.cmp_dwords($sformatf("port %0d media after the aborted write", p), m, a));
  end
  sb_check();
  // Recovery by the driver.
  since = fa_tb_top.cyc;
  swdrv_op(rc, SWDRV_OP_RECOVER, p, NS - 1, 0, 0, 0, 0);
  void'(sb.cmp_int(
      $sformatf("driver return code of the recovery on port %0d", p), SWDRV_FA_OK, rc
  ));
  void'(sb.cmp_int(
      $sformatf(
          "port %0d recovery used PxCMD.CLO (status %02h)", p, status
      ),
      busy,
      fa_sw_drv_out(
          SWDRV_OUT_CLO)
  ));
  void'(sb.cmp_int(
      $sformatf("port %0d recovery used a COMRESET", p), 0, fa_sw_drv_out(SWDRV_OUT_COMRESET)
  ));
  void'(sb.cmp_int(
      $sformatf(
          "port %0d recovery: failed NCQ tag (none queued)", p
      ),
      -1,
      fa_sw_drv_out(
          SWDRV_OUT_TAG)
  ));
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxCI seen by the recovery", p
      ),
      model.exp_ci[p],
      fa_sw_drv_out(
          SWDRV_OUT_CI)
  ));
  model.predict_stop(p);
  model.clear_is(p, 32'hffff_ffff);
  // PxCMD.CLO clears PxTFD.STS BSY and DRQ (AHCI 1.3.1, section 3.3.7).
  if (busy) model.exp_tfd[p] &= ~((32'(1) << FA_ATA_STS_BSY) | (32'(1) << FA_ATA_STS_DRQ));
  sw_check_axi_idle_at_cr_fall(p, since, "in the driver's recovery");
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxCMD ST/CLO/FRE/FR/CR after the recovery", p
      ),
      (32'(1) << SW_PXCMD_ST) | (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_FR) |
      (32'(1) << SW_PXCMD_CR),
      v,
      (32'(1) << SW_PXCMD_ST) | (32'(1) << SWDRV_PXCMD_CLO) | (32'(1) << SW_PXCMD_FRE) |
      (32'(1) << SW_PXCMD_FR) | (32'(1) << SW_PXCMD_CR)
  ));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI after the recovery", p), 32'h0, v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS after the recovery", p), 32'h0, v));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR after the recovery", p), 32'h0, v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxTFD after the recovery", p), model.exp_tfd[p], v, 32'hffff
  ));
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o after the recovery", p), 0, fa_tb_top.irq_port[p]
  ));
  if (!sb.ok()) sw_diag(p);
  sb_check();
  $display("[sw_drv] device error status %02h error %02h on slot %0d recovered (CLO %0d)", status,
           error, c.slot, fa_sw_drv_out(SWDRV_OUT_CLO));
endtask

task automatic test_sw_drv();
  int unsigned p;
  int rc;
  bit [31:0] v;
  bit [31:0] cap;
  bit [31:0] cmd_mask;
  longint unsigned base;
  longint unsigned clb;
  longint unsigned fb;
  fa_tb_cmd c;
  fa_tb_top.set_watchdog(2_000_000);
  p = NP - 1;
  base = sw_port_base(p);
  cmd_mask = (32'(1) << SW_PXCMD_ST) | (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_FR) |
      (32'(1) << SW_PXCMD_CR);
  rc = fa_sw_drv_setup(base, SWDRV_DMA_BYTES, SWDRV_POLL_US, SWDRV_TIMEOUT_US);
  void'(sb.cmp_int("driver set-up", SWDRV_FA_OK, rc));
  sb_check();

  // 1. HBA reset and capabilities.
  swdrv_expect_ok(SWDRV_OP_HBA_RESET, 0, 0, 0, "the HBA reset");
  cap = fa_sw_drv_out(SWDRV_OUT_CAP);
  void'(sb.cmp_int("CAP.NP + 1 read by the driver", NP, cap[4:0] + 1));
  void'(sb.cmp_int("CAP.NCS + 1 read by the driver", NS, cap[12:8] + 1));
  void'(sb.cmp_int("CAP.S64A read by the driver", 1, cap[SWDRV_CAP_S64A]));
  void'(sb.cmp_int("CAP.SCLO read by the driver", 1, cap[SWDRV_CAP_SCLO]));
  void'(sb.cmp_reg("PI read by the driver", 32'((64'(1) << NP) - 1), fa_sw_drv_out(SWDRV_OUT_PI)));
  void'(sb.cmp_reg("VS read by the driver", SWDRV_VS_1_3_1, fa_sw_drv_out(SWDRV_OUT_VS)));
  void'(sb.cmp_int("ports the driver found", NP, fa_sw_drv_out(SWDRV_OUT_NPORTS)));
  void'(sb.cmp_int("slots the driver found", NS, fa_sw_drv_out(SWDRV_OUT_NSLOTS)));
  reg_rd(int'(FA_REG_GHC), v);
  void'(sb.cmp_reg(
      "GHC AE/IE/HR after the driver's HBA reset",
      32'(1) << SW_GHC_AE,
      v,
      (32'(1) << SW_GHC_AE) | (32'(1) << SW_GHC_IE) | (32'(1) << SWDRV_GHC_HR)
  ));
  sb_check();

  // 2. Port bring-up.
  swdrv_expect_ok(SWDRV_OP_PORT_ALLOC, p, SWDRV_MAX_PRDS, 0, "the port allocation");
  clb = longint'(fa_sw_drv_addr(p, SWDRV_ADDR_CLB, 0));
  fb  = longint'(fa_sw_drv_addr(p, SWDRV_ADDR_FB, 0));
  void'(sb.cmp_int(
      "command list 1 KB aligned in the driver's window",
      1,
      clb % 1024 == 0 && clb >= base && clb + 1024 <= base + SWDRV_DMA_BYTES
  ));
  void'(sb.cmp_int(
      "FIS region 256-byte aligned in the driver's window",
      1,
      fb % 256 == 0 && fb >= base && fb + 256 <= base + SWDRV_DMA_BYTES
  ));
  for (int unsigned s = 0; s < NS; s++) begin
    longint unsigned ct;
    ct = longint'(fa_sw_drv_addr(p, SWDRV_ADDR_CTBA, s));
    void'(sb.cmp_int(
        $sformatf(
            "command table of slot %0d 128-byte aligned in the window", s
        ),
        1,
        ct % 128 == 0 && ct >= base &&
                     ct + SW_CT_PRDT_OFS + SWDRV_MAX_PRDS * SW_PRD_BYTES <= base + SWDRV_DMA_BYTES
    ));
  end
  sb_check();
  model.set_clb(p, clb);
  model.set_fis_base(p, fb, 8'h00);
  fa_tb_top.u_order.set_fis_region(p, fb, SW_FIS_BYTES);
  // The HBA reset's COMRESET brings a new signature. Whether it lands in the FIS region
  // depends on whether FIS receive is on when it arrives, so wait until the HBA has taken it
  // (PxTFD loaded, BSY clear) before the driver sets FRE: then it is in PxSIG and PxTFD only.
  for (int unsigned t = 0;; t += SW_POLL_GAP) begin
    port_rd(p, FA_PREG_TFD, v);
    if (v[7:0] != 8'h7F && v[SW_ATA_STS_BSY] == 1'b0) break;
    if (t > 200_000) begin
      fail($sformatf("port %0d: no signature after the driver's HBA reset (PxTFD %08h)", p, v));
      return;
    end
    wait_cycles(SW_POLL_GAP);
  end
  sw_sig_checkable[p] = 1'b0;
  swdrv_expect_ok(SWDRV_OP_PORT_INIT, p, 0, 0, "the port initialization");
  swdrv_expect_ok(SWDRV_OP_PORT_START, p, FA_TB_PXIE_ALL, 0, "the port start");
  model.predict_signature(p, sw_sig_checkable[p]);
  model.clear_is(p, 32'hffff_ffff);
  model.exp_ie[p] = FA_TB_PXIE_ALL;
  port_rd(p, FA_PREG_CLB, v);
  void'(sb.cmp_reg("PxCLB", clb[31:0], v));
  port_rd(p, FA_PREG_CLBU, v);
  void'(sb.cmp_reg("PxCLBU", clb[63:32], v));
  port_rd(p, FA_PREG_FB, v);
  void'(sb.cmp_reg("PxFB", fb[31:0], v));
  port_rd(p, FA_PREG_FBU, v);
  void'(sb.cmp_reg("PxFBU", fb[63:32], v));
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxCMD ST/FRE/FR/CR after the driver's start", p), cmd_mask, v, cmd_mask
  ));
  port_rd(p, FA_PREG_SSTS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSSTS.DET", p), 32'(SW_DET_ESTABLISHED), v, 32'hf));
  port_rd(p, FA_PREG_SIG, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSIG", p), model.exp_sig[p], v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD", p), model.exp_tfd[p], v, 32'hffff));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR after the driver's start", p), 32'h0, v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS after the driver's start", p), 32'h0, v));
  sw_check_fis_region(p);
  sb_check();
  swdrv_expect_ok(SWDRV_OP_IRQ_GLOBAL, 1, 0, 0, "GHC.IE on");
  model.ghc_ie = 1'b1;

  // 3. WRITE/READ DMA EXT pairs with several PRDs.
  swdrv_write_read(p, 0, 64'(2000), 8, '{1000, 2094, 0}, '{4094, 0}, 0);
  swdrv_write_read(p, 2, 64'(2100), 33, '{6, 4090, 8192, 3000, 0}, '{16896}, 1);
  swdrv_write_read(p, 4, 64'(2200), 3, '{2, 0}, '{512, 510, 0}, 2);

  // 4. Device errors and the driver's recovery.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 6 % NS, FA_TB_ATA_WRITE_DMA_EXT, 64'(2300), 8);
  sw_layout(c, '{3000, 0}, 3);
  swdrv_dev_error(c, FA_TB_ATA_STS_GOOD | FA_TB_ATA_STS_ERR, FA_TB_ATA_ERR_ABRT, 0);
  swdrv_write_read(p, 1, 64'(2400), 8, '{1534, 0}, '{4096, 0}, 4);
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 3 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(2500), 16);
  sw_layout(c, '{700, 2000, 0}, 4);
  swdrv_dev_error(c, SWDRV_STS_BSY_ERR, FA_TB_ATA_ERR_UNC, 256);
  swdrv_write_read(p, 5, 64'(2600), 16, '{4096, 0}, '{1000, 1000, 0}, 5);

  // 5. Stop with FIS receive off.
  swdrv_expect_ok(SWDRV_OP_PORT_STOP, p, 1, 0, "the port stop");
  model.predict_stop(p);
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxCMD ST/FRE/FR/CR after the driver's stop", p), 32'h0, v, cmd_mask
  ));
  sb_check();
  $display("[sw_drv] driver made %0d register reads, %0d writes, %0d delays", fa_sw_drv_out(
           SWDRV_OUT_NRD), fa_sw_drv_out(SWDRV_OUT_NWR), fa_sw_drv_out(SWDRV_OUT_NDELAY));
endtask
`FA_TB_TEST(sw_drv)
