// Shared steps of the error-injection tests (hbd, hbf, crc_rx, rerr_tx, hold, code_err,
// collision): register checks against the model's error predictions, the "no new command
// while a fatal error stands" check, the host memory check of an interrupted read and the
// software recovery of AHCI 1.3.1, section 6.2.2 (PxCMD.ST cleared, CR read 0, PxSERR and
// PxIS cleared, a COMRESET when the device is still in its command, ST set again).
localparam int unsigned EI_BLOCK_WAIT = 6_000;
localparam int unsigned EI_SETTLE = 2_000;

// AXI error response of a host bus error test: +hb_resp=N (2 SLVERR, 3 DECERR), else dflt.
function automatic bit [1:0] hb_resp_arg(bit [1:0] dflt);
  int unsigned v;
  if ($value$plusargs("hb_resp=%d", v)) return 2'(v);
  return dflt;
endfunction

// PxIS, PxSERR, PxCI, PxTFD, PxCMD.CR (cr_exp), the interrupt lines and the FIS region
// against the model.
task automatic ei_check_regs(int unsigned p, string when, bit cr_exp = 1'b1);
  bit [31:0] v;
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS %s", p, when), model.exp_is[p], v));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR %s", p, when), model.exp_serr[p], v));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI %s", p, when), model.exp_ci[p], v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD %s", p, when), model.exp_tfd[p], v, 32'hffff));
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_int($sformatf("port %0d PxCMD.CR %s", p, when), cr_exp, v[FA_PXCMD_CR]));
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o %s", p, when), model.irq_port(p), fa_tb_top.irq_port[p]
  ));
  reg_rd(int'(FA_REG_IS), v);
  void'(sb.cmp_reg(
      $sformatf("IS bit of port %0d %s", p, when), 32'(model.is_pending(p)) << p, v, 32'(1) << p
  ));
  sw_check_fis_region(p);
  if (!sb.ok()) sw_diag(p);
  sb_check();
endtask

// Wait until every bit of mask reads 1 in PxIS (polling).
task automatic ei_wait_is_all(int unsigned p, bit [31:0] mask, int unsigned timeout);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    port_rd(p, FA_PREG_IS, v);
    if ((v & mask) == mask) break;
    if (t > timeout) begin
      sw_diag(p);
      fail($sformatf(
           "port %0d: PxIS bits %08h not all set after %0d cycles (PxIS %08h)", p, mask, timeout, v
           ));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
endtask

// A fatal error stands: a command issued in slot `slot` is not sent to the drive within
// EI_BLOCK_WAIT cycles and stays set in PxCI (doc/err.rst, fatal errors).
task automatic ei_expect_blocked(int unsigned p, int unsigned slot);
  fa_tb_cmd x;
  bit [31:0] v;
  int unsigned cmds0;
  x = sw_new_cmd(p, slot, FA_TB_ATA_READ_DMA_EXT, 64'(90_000 + slot), 1);
  sw_add_prd(x, 512, 0, 1'b0, 1'b0);
  sw_prepare(x);
  sw_build(x);
  cmds0 = fa_tb_top.drv_cmd_count[p];
  sw_issue(p, 32'(1) << x.slot);
  wait_cycles(EI_BLOCK_WAIT);
  void'(sb.cmp_int(
      $sformatf(
          "port %0d commands sent to the drive after the fatal error", p
      ),
      0,
      fa_tb_top.drv_cmd_count[p] - cmds0
  ));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxCI with a command held by the fatal error", p), model.exp_ci[p], v
  ));
  sb_check();
endtask

// No AXI transaction open and nothing offered once the port had EI_SETTLE cycles to drain.
task automatic ei_check_drained(int unsigned p, string when);
  wait_cycles(EI_SETTLE);
  sw_check_axi_idle($sformatf("port %0d %s", p, when));
  sb_check();
endtask

// Software recovery. comreset = 0: the device reported its status (PxTFD BSY = DRQ = 0 is
// checked), ST = 0, status cleared, ST = 1. comreset = 1: the device is still in its command;
// after ST = 0 a COMRESET and the signature (sw_recover_reset). PxCI reads 0 after CR = 0.
task automatic ei_recover(int unsigned p, bit comreset);
  bit [31:0] v;
  int unsigned waited;
  sw_port_stop(p, 50_000, waited);
  sw_check_axi_idle($sformatf("when port %0d read PxCMD.CR = 0", p));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI after the recovery stop", p), 32'h0, v));
  model.clear_serr(p, 32'hffff_ffff);
  if (comreset) begin
    sw_recover_reset(p);
    return;
  end
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxTFD.BSY/DRQ before the restart", p
      ),
      32'h0,
      v,
      (32'(1) << FA_ATA_STS_BSY) | (32'(1) << FA_ATA_STS_DRQ)
  ));
  sw_clear_status(p);
  sb_check();
  sw_port_start(p);
endtask

// Host memory of an interrupted read: every byte of the PRD ranges holds its old content or
// the stream byte the read carries there; returns how many hold a new stream byte. The bytes
// read back are frozen in the model (nothing may write them later).
function automatic int unsigned ei_read_partial(fa_tb_cmd c, string what);
  bit [7:0] stream[$];
  int unsigned arrived;
  int unsigned bad;
  int unsigned pos;
  for (int unsigned i = 0; i < c.xfer_bytes / 4; i++) begin
    bit [31:0] m;
    m = model.media_get(c.port, c.lba + i / FA_TB_SECTOR_DW, i % FA_TB_SECTOR_DW);
    for (int b = 0; b < 4; b++) stream.push_back(m[8*b+:8]);
  end
  arrived = 0;
  bad = 0;
  pos = 0;
  foreach (c.prds[k]) begin
    bit [7:0] a[$];
    a = fa_tb_top.u_mem.bd_read(c.prds[k].addr, c.prds[k].bytes);
    foreach (a[i]) begin
      bit [7:0] old;
      old = model.mem_exp[c.prds[k].addr+i];
      if (a[i] == stream[pos] && a[i] != old) arrived++;
      else if (a[i] != old && bad++ == 0) begin
        void'(sb.cmp_reg(
            $sformatf(
                "%s: byte at 0x%0h (stream byte %0d)", what, c.prds[k].addr + i, pos
            ),
            32'(stream[pos]),
            32'(a[i]),
            32'hff
        ));
      end
      pos++;
    end
    model.mem_freeze(c.prds[k].addr, a);
  end
  return arrived;
endfunction

// Every PRD range of c with its guards against the model.
function automatic void ei_check_buffers(fa_tb_cmd c, string when);
  foreach (c.prds[i]) begin
    sw_check_bytes($sformatf("port %0d slot %0d PRD %0d buffer %s", c.port, c.slot, i, when),
                   c.prds[i].addr - SW_GUARD, c.prds[i].bytes + 2 * SW_GUARD);
  end
endfunction

// The media of a write that the drive never took (no Data FIS accepted): unchanged.
function automatic void ei_check_media_unchanged(fa_tb_cmd c);
  bit [31:0] m[$];
  bit [31:0] a[$];
  for (int unsigned s = 0; s < c.sectors; s++) begin
    for (int unsigned i = 0; i < FA_TB_SECTOR_DW; i++) begin
      m.push_back(fa_tb_top.media_h[c.port].default_dword(c.lba + s, i));
      a.push_back(fa_tb_top.media_h[c.port].read_dword(c.lba + s, i));
    end
  end
  void'(sb.cmp_dwords(
      $sformatf("port %0d media after the failed write at LBA %0d", c.port, c.lba), m, a
  ));
endfunction

// Build, issue and return a command (not waited for).
task automatic ei_issue(fa_tb_cmd c);
  sw_prepare(c);
  sw_build(c);
  c.issue_cyc = fa_tb_top.now_cyc();
  sw_issue(c.port, 32'(1) << c.slot);
endtask

// A command that completes with extra, predicted error bits (a non-fatal error on the way):
// wait for PxCI, check memory and media as for a good completion, then the registers with
// the extra bits, then clear PxSERR, PxIS and IS.
task automatic ei_complete_with(fa_tb_cmd c, bit [31:0] is_bits, bit [31:0] serr_bits);
  int unsigned p;
  p = c.port;
  sw_wait_ci(p, 32'(1) << c.slot, 1'b0, sw_cmd_timeout(c.xfer_bytes));
  c.done_cyc = fa_tb_top.now_cyc();
  sw_check_cmd(c);
  model.predict_serr(p, is_bits, serr_bits);
  ei_check_regs(p, "after the completion with a recovered error");
  sw_clear_status(p);
  model.clear_serr(p, 32'hffff_ffff);
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o after clearing PxIS", p), 0, fa_tb_top.irq_port[p]
  ));
  sb_check();
endtask

// Arm error injections on port p (fa_tb_top knob_inj_*; zero fields stay off).
task automatic ei_inject(int unsigned p, bit [7:0] crc_type, bit [7:0] cerr_type,
                         int unsigned cerr_dw, int unsigned cerr_after, bit cerr_corrupt);
  fa_tb_top.knob_inj_crc_type[p] = crc_type;
  fa_tb_top.knob_inj_cerr_type[p] = cerr_type;
  fa_tb_top.knob_inj_cerr_dw[p] = cerr_dw;
  fa_tb_top.knob_inj_cerr_after[p] = cerr_after;
  fa_tb_top.knob_inj_cerr_corrupt[p] = cerr_corrupt;
  fa_tb_top.knob_inj_seq[p]++;
  wait_cycles(2);
endtask
