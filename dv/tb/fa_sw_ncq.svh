// Software layer of the queued-command, PIO data-out and ATAPI tests (included in fa_tb_tests
// after fa_sw.svh): what an AHCI driver does for native command queuing (Serial ATA AHCI
// 1.3.1, section 9.3: PxSACT then PxCI, completion by PxSACT and the Set Device Bits FIS;
// section 6.2.2.1 and 9.3.3 (NCQ error recovery: PxCMD.ST cleared, CR read 0, CLO when the
// device is still busy, READ LOG EXT page 10h, restart, reissue)), and the link between the
// drive models and the reference model:
// - every core cycle each port's drive hands over what it sent and received (non-data FISes
//   answered R_OKp, commands received, DMA Setup rounds, SDB SActive fields, completions;
//   fa_tb_drv_link); sw_q_sync() feeds them to the model in order;
// - queued-command knobs of the drive (sw_q_knobs) take effect when sw_q_apply(p) runs.

typedef struct {
  int unsigned order;  // drive ncq_order: 0 arrival, 1 newest first, 2 random, 3 elevator
  int unsigned round_bytes;  // bytes per DMA Setup round (0: whole command)
  int unsigned round_rand;  // non-zero: random rounds of 4 .. this many bytes
  bit auto_act;  // DMA Setup A bit for writes
  int unsigned sdb_batch;  // completions per SDB
  bit release_irq;  // I bit of the releasing D2H
  bit sdb_irq;  // I bit of completion SDBs
  bit dsetup_irq;  // I bit of DMA Setup
  int unsigned gather;  // slots the drive waits for more commands before a data phase
  int unsigned max_tags;  // queue depth the drive reports
  bit nonq_reject_err;  // a rejected non-queued command counts as a drive error
  int unsigned notify_next;  // the next n completion SDBs carry N
  bit [31:0] fail_tags;  // tags that fail with err_status / err_error
  bit [7:0] err_status;
  bit [7:0] err_error;
  int unsigned multi_sectors;  // DRQ block of WRITE MULTIPLE
  int unsigned atapi_block;  // ATAPI logical block bytes
} sw_q_knobs_t;

sw_q_knobs_t sw_q_knobs[NP];
int unsigned sw_q_knob_seq[NP];
bit sw_q_sdb_hold[NP];
bit sw_q_sdb_waiting[NP];
bit sw_q_rel_hold[NP];
bit sw_q_rel_waiting[NP];
int unsigned sw_q_nonq_rejects[NP];
// What the drives handed over and the model has not consumed yet.
dw_q_t sw_q_fis[NP][$];
int unsigned sw_q_cmds[NP][$];
// Records kept for the tests (cleared by sw_q_clear_records).
int unsigned sw_q_rx_order[NP][$];  // tags (or FA_TB_CMD_NONQ) in the order the drive got them
int unsigned sw_q_done_order[NP][$];  // tags in the order the drive completed them
fa_tb_dsetup_t sw_q_dsetups[NP][$];
bit [31:0] sw_q_sdbs[NP][$];
fa_tb_cov_ncq covq = new();

function automatic sw_q_knobs_t sw_q_knobs_default();
  sw_q_knobs_t k;
  k.order = 0;
  k.round_bytes = 0;
  k.round_rand = 0;
  k.auto_act = 1'b0;
  k.sdb_batch = 1;
  k.release_irq = 1'b0;
  k.sdb_irq = 1'b1;
  k.dsetup_irq = 1'b0;
  k.gather = 0;
  k.max_tags = NS;
  k.nonq_reject_err = 1'b1;
  k.notify_next = 0;
  k.fail_tags = '0;
  k.err_status = FA_TB_ATA_STS_GOOD | FA_TB_ATA_STS_ERR;
  k.err_error = FA_TB_ATA_ERR_ABRT;
  k.multi_sectors = 4;
  k.atapi_block = 2048;
  return k;
endfunction

initial begin
  for (int p = 0; p < NP; p++) begin
    sw_q_knobs[p] = sw_q_knobs_default();
    sw_q_knob_seq[p] = 0;
    sw_q_sdb_hold[p] = 1'b0;
    sw_q_sdb_waiting[p] = 1'b0;
    sw_q_rel_hold[p] = 1'b0;
    sw_q_rel_waiting[p] = 1'b0;
    sw_q_nonq_rejects[p] = 0;
  end
end

// The per-port exchange with the drives is fa_tb_drv_link (one per port, in fa_tb_tests).

// Drive knobs of port p take effect (at the next core edge).
task automatic sw_q_apply(int unsigned p);
  sw_q_knob_seq[p]++;
  wait_cycles(2);
endtask

function automatic void sw_q_clear_records(int unsigned p);
  sw_q_rx_order[p].delete();
  sw_q_done_order[p].delete();
  sw_q_dsetups[p].delete();
  sw_q_sdbs[p].delete();
endfunction

// Everything the drive of port p sent and received so far goes to the model, in order.
task automatic sw_q_sync(int unsigned p);
  wait_cycles(2);
  while (sw_q_cmds[p].size() > 0) model.cmd_seen(p, sw_q_cmds[p].pop_front());
  while (sw_q_fis[p].size() > 0) begin
    dw_q_t f;
    bit [31:0] q[$];
    f = sw_q_fis[p].pop_front();
    foreach (f[i]) q.push_back(f[i]);
    model.apply_fis(p, q);
    // The D2H area now holds a FIS the model knows (see sw_check_fis_region).
    if (q[0][7:0] == FA_TB_FIS_D2H) sw_sig_checkable[p] = 1'b1;
  end
endtask

// After bring-up: the signature and anything before is already predicted; start afresh.
task automatic sw_q_start(int unsigned p);
  wait_cycles(2);
  sw_q_cmds[p].delete();
  sw_q_fis[p].delete();
  sw_q_clear_records(p);
  model.ncq_reset(p);
endtask

// -----------------------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------------------
function automatic fa_tb_qcmd sw_q_new(int unsigned p, int unsigned slot, fa_tb_qkind_e kind,
                                       bit write, longint unsigned lba, int unsigned sectors);
  fa_tb_qcmd c;
  c = new(p, slot);
  c.kind = kind;
  c.lba = 48'(lba);
  c.sectors = sectors;
  c.ctba = sw_ctba(p, slot);
  c.is_write = write;
  c.xfer_bytes = sectors * FA_TB_SECTOR_BYTES;
  case (kind)
    FA_TB_Q_NCQ: c.opcode = write ? FA_TB_ATA_WRITE_FPDMA : FA_TB_ATA_READ_FPDMA;
    FA_TB_Q_DMA: c.opcode = write ? FA_TB_ATA_WRITE_DMA_EXT : FA_TB_ATA_READ_DMA_EXT;
    FA_TB_Q_PIO_OUT: c.opcode = FA_TB_ATA_WRITE_SECTORS_EXT;
    FA_TB_Q_PIO_IN: begin
      c.opcode = FA_TB_ATA_READ_LOG_EXT;
      c.is_pio = 1'b1;
    end
    default: c.opcode = FA_TB_ATA_PACKET;
  endcase
  return c;
endfunction

// READ LOG EXT of the NCQ command error log (log address 10h, one page; ATA8-ACS).
function automatic fa_tb_qcmd sw_q_new_log(int unsigned p, int unsigned slot);
  fa_tb_qcmd c;
  c = sw_q_new(p, slot, FA_TB_Q_PIO_IN, 1'b0, 64'h10, 1);
  return c;
endfunction

// ATAPI READ(10) of blocks logical blocks of block_bytes at ATAPI address blba: the command
// packet in acmd; lba / sectors name the media sectors it reads (for the model).
function automatic fa_tb_qcmd sw_q_new_atapi(int unsigned p, int unsigned slot, bit dma,
                                             int unsigned blba, int unsigned blocks,
                                             int unsigned block_bytes, int unsigned limit);
  fa_tb_qcmd c;
  c = sw_q_new(
      p,
      slot,
      FA_TB_Q_ATAPI,
      1'b0,
      64'(blba) * (block_bytes / FA_TB_SECTOR_BYTES),
      blocks * block_bytes / FA_TB_SECTOR_BYTES
  );
  c.atapi_dma = dma;
  c.atapi_byte_limit = 16'(limit);
  c.acmd[0] = FA_TB_SCSI_READ10;
  c.acmd[2] = blba[31:24];
  c.acmd[3] = blba[23:16];
  c.acmd[4] = blba[15:8];
  c.acmd[5] = blba[7:0];
  c.acmd[7] = 8'(blocks >> 8);
  c.acmd[8] = 8'(blocks);
  return c;
endfunction

// Buffers, command header, CFIS (and ACMD), PRD table; the model told of the issue.
function automatic void sw_q_build(fa_tb_qcmd c);
  sw_prepare(c);
  sw_build(c);
  if (c.kind == FA_TB_Q_ATAPI) begin
    for (int k = 0; k < 16; k += 4) begin
      sw_write32(c.ctba + FA_TB_CT_ACMD_OFS + longint'(k), {
                 c.acmd[k+3], c.acmd[k+2], c.acmd[k+1], c.acmd[k]});
    end
  end
  model.predict_issue_any(c, c.queued());
  c.issue_cyc = fa_tb_top.now_cyc();
endfunction

// Issue: PxSACT with the queued slots, then PxCI with all of them (AHCI 1.3.1, 9.3.1).
task automatic sw_q_issue(int unsigned p, fa_tb_qcmd cmds[$]);
  bit [31:0] sact;
  bit [31:0] ci;
  sact = 0;
  ci   = 0;
  foreach (cmds[i]) begin
    sw_q_build(cmds[i]);
    ci |= 32'(1) << cmds[i].slot;
    if (cmds[i].queued()) sact |= 32'(1) << cmds[i].slot;
  end
  if (sact != 0) port_wr(p, FA_PREG_SACT, sact);
  port_wr(p, FA_PREG_CI, ci);
endtask

// Wait until every slot of mask reads 0 in both PxSACT and PxCI, polling.
task automatic sw_q_wait(int unsigned p, bit [31:0] mask, int unsigned timeout);
  bit [31:0] ci;
  bit [31:0] sact;
  int unsigned t;
  t = 0;
  forever begin
    port_rd(p, FA_PREG_SACT, sact);
    port_rd(p, FA_PREG_CI, ci);
    if (((ci | sact) & mask) == 0) break;
    if (t > timeout) begin
      sw_diag(p);
      fail($sformatf(
           "port %0d: slots %08h not done after %0d cycles (PxSACT %08h PxCI %08h)",
           p,
           mask,
           timeout,
           sact,
           ci
           ));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
endtask

// Memory, media and header of one completed command against the model.
function automatic void sw_q_check_cmd(fa_tb_qcmd c, const ref bit [7:0] ident[$]);
  bit [31:0] e[$];
  bit [31:0] a[$];
  longint unsigned h;
  model.predict_data(c, !c.queued(), ident);
  void'(sb.cmp_int(
      $sformatf(
          "port %0d slot %0d completion seen by the ordering checker", c.port, c.slot
      ),
      1,
      fa_tb_top.u_order.cmd_completed(
          c.port, c.slot)
  ));
  void'(sb.cmp_int(
      $sformatf(
          "port %0d slot %0d bytes written into its PRD ranges", c.port, c.slot
      ),
      c.is_write ? 0 : c.xfer_bytes,
      fa_tb_top.u_order.cmd_bytes(
          c.port, c.slot)
  ));
  foreach (c.prds[i]) begin
    sw_check_bytes($sformatf("port %0d slot %0d PRD %0d buffer (with guards)", c.port, c.slot, i),
                   c.prds[i].addr - SW_GUARD, c.prds[i].bytes + 2 * SW_GUARD);
  end
  if (c.is_write) begin
    for (int unsigned s = 0; s < c.sectors; s++) begin
      for (int unsigned i = 0; i < FA_TB_SECTOR_DW; i++) begin
        e.push_back(model.media_get(c.port, c.lba + s, i));
        a.push_back(fa_tb_top.media_h[c.port].read_dword(c.lba + s, i));
      end
    end
    void'(sb.cmp_dwords(
        $sformatf("port %0d media after the write at LBA %0d", c.port, c.lba), e, a
    ));
  end
  e.delete();
  a.delete();
  h = sw_clb(c.port) + longint'(c.slot) * SW_CMD_HDR_BYTES;
  for (int k = 0; k < 8; k++) begin
    a.push_back(fa_tb_top.u_mem.bd_read32(h + longint'(4 * k)));
    e.push_back(model.hdr_exp[c.port][c.slot][k]);
  end
  void'(sb.cmp_dwords($sformatf("port %0d slot %0d command header", c.port, c.slot), e, a));
endfunction

// Registers and interrupt of port p against the model (PxCI, PxSACT, PxTFD, PxSERR, PxIS,
// PxSNTF, irq_port_o, IS, FIS region); then PxIS, PxSNTF and IS are cleared and the line
// must fall. when names the point in the messages.
task automatic sw_q_check_port(int unsigned p, string when, bit clear = 1'b1);
  bit [31:0] v;
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI %s", p, when), model.exp_ci[p], v));
  port_rd(p, FA_PREG_SACT, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSACT %s", p, when), model.exp_sact[p], v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD %s", p, when), model.exp_tfd[p], v, 32'hffff));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR %s", p, when), model.exp_serr[p], v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS %s", p, when), model.exp_is[p], v));
  port_rd(p, FA_PREG_SNTF, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSNTF %s", p, when), model.exp_sntf[p], v));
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
  if (!clear) return;
  port_wr(p, FA_PREG_IS, model.exp_is[p]);
  model.clear_is(p, 32'hffff_ffff);
  // PxIS.UFS reads PxSERR.DIAG.F and is not cleared through PxIS.
  if (model.exp_serr[p][FA_TB_SERR_DIAG_F]) model.exp_is[p] |= 32'(1) << FA_TB_PXIS_UFS;
  port_wr(p, FA_PREG_SNTF, model.exp_sntf[p]);
  model.exp_sntf[p] = 0;
  reg_wr(int'(FA_REG_IS), 32'(1) << p);
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf(
          "port %0d irq_port_o after clearing PxIS %s", p, when
      ),
      model.irq_port(
          p
      ),
      fa_tb_top.irq_port[p]
  ));
  port_rd(p, FA_PREG_SNTF, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSNTF after clearing it %s", p, when), 32'h0, v));
  sb_check();
endtask

// One batch: issue, wait for every slot, sync the model, check commands and registers.
task automatic sw_q_run(int unsigned p, fa_tb_qcmd cmds[$], int unsigned timeout);
  bit [31:0] mask;
  bit [ 7:0] none [$];
  mask = 0;
  foreach (cmds[i]) mask |= 32'(1) << cmds[i].slot;
  sw_q_clear_records(p);
  sw_q_issue(p, cmds);
  sw_q_wait(p, mask, timeout);
  sw_q_sync(p);
  foreach (cmds[i]) begin
    cmds[i].done_cyc = fa_tb_top.now_cyc();
    sw_q_check_cmd(cmds[i], none);
    cov.sample(cmds[i]);
  end
  covq.sample_batch(cmds, sw_q_rx_order[p], sw_q_done_order[p], sw_q_sdbs[p], sw_q_dsetups[p]);
  sb_check();
  sw_q_check_port(p, "after the batch");
endtask

function automatic int unsigned sw_q_timeout(fa_tb_qcmd cmds[$]);
  int unsigned b;
  b = 0;
  foreach (cmds[i]) b += cmds[i].xfer_bytes;
  return 100_000 + 10 * b + 2_000 * cmds.size();
endfunction

// -----------------------------------------------------------------------------------------
// NCQ error recovery (AHCI 1.3.1, sections 6.2.2.1 and 9.3.3): after PxIS.TFES from an SDB
// with ERR the driver reads PxSACT (the commands still outstanding), clears PxCMD.ST and waits
// for CR = 0 (PxCI and PxSACT read 0), clears PxSERR and PxIS, uses CLO when PxTFD still has
// BSY or DRQ, sets ST again and reads the NCQ command error log (READ LOG EXT page 10h), whose
// tag names the failed command. outstanding: PxSACT read before the stop; lc: the READ LOG
// EXT command (the caller checks it with the expected page); page: the bytes it read.
// -----------------------------------------------------------------------------------------
task automatic sw_q_recover(int unsigned p, int unsigned log_slot, output bit [31:0] outstanding,
                            output fa_tb_qcmd lc, output bit [7:0] page[$]);
  bit [31:0] v;
  int unsigned waited;
  fa_tb_qcmd q[$];
  int unsigned t;
  port_rd(p, FA_PREG_SACT, outstanding);
  sw_port_stop(p, 50_000, waited);
  model.predict_stop_queued(p);
  port_rd(p, FA_PREG_SACT, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSACT after PxCMD.ST cleared", p), 32'h0, v));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI after PxCMD.ST cleared", p), 32'h0, v));
  sw_clear_status(p);
  model.exp_serr[p] = 0;
  port_rd(p, FA_PREG_TFD, v);
  if (v[SW_ATA_STS_BSY] || v[SW_ATA_STS_DRQ]) begin
    port_wr(p, FA_PREG_CMD, (32'(1) << SW_PXCMD_FRE) | (32'(1) << FA_PXCMD_CLO));
    t = 0;
    do begin
      port_rd(p, FA_PREG_CMD, v);
      t += 1;
    end while (v[FA_PXCMD_CLO] && t < 1000);
    void'(sb.cmp_int($sformatf("port %0d PxCMD.CLO cleared", p), 0, v[FA_PXCMD_CLO]));
    model.exp_tfd[p][SW_ATA_STS_BSY] = 1'b0;
    model.exp_tfd[p][SW_ATA_STS_DRQ] = 1'b0;
  end
  port_wr(p, FA_PREG_CMD, (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_ST));
  sb_check();
  // READ LOG EXT page 10h: PIO data in, one 512-byte PRD entry.
  sw_alloc_reset(p);
  lc = sw_q_new_log(p, log_slot);
  sw_add_prd(lc, 512, 0, 1'b0, 1'b0);
  q.push_back(lc);
  sw_q_issue(p, q);
  sw_q_wait(p, 32'(1) << log_slot, 100_000);
  sw_q_sync(p);
  page = fa_tb_top.u_mem.bd_read(lc.prds[0].addr, 512);
endtask

// The NCQ command error log page (Serial ATA 3.x, Queued Error Log, log address 10h) that
// names tag failing with status and error for a command at lba of sectors: byte 0 the tag
// (NQ = 0), 2 status, 3 error, 4..6 LBA 23:0, 7 device, 8..10 LBA 47:24, 12..13 count,
// 511 the checksum (all bytes sum to 0).
function automatic void sw_q_expect_log(int unsigned tag, bit [7:0] status, bit [7:0] error,
                                        bit [47:0] lba, int unsigned sectors, bit nq,
                                        output bit [7:0] pg[$]);
  bit [7:0] sum;
  pg.delete();
  for (int i = 0; i < 512; i++) pg.push_back(8'h00);
  if (nq) begin
    pg[0] = 8'h80;
  end else begin
    pg[0]  = 8'(tag);
    pg[2]  = status;
    pg[3]  = error;
    pg[4]  = lba[7:0];
    pg[5]  = lba[15:8];
    pg[6]  = lba[23:16];
    pg[7]  = 8'h40;
    pg[8]  = lba[31:24];
    pg[9]  = lba[39:32];
    pg[10] = lba[47:40];
    pg[12] = 8'(sectors);
    pg[13] = 8'(sectors >> 8);
  end
  sum = 0;
  for (int i = 0; i < 511; i++) sum += pg[i];
  pg[511] = -sum;
endfunction

// Bring up every port, start them, and start the queued-command records afresh.
task automatic sw_q_bring_up();
  sw_bring_up_all(1'b0);
  for (int unsigned p = 0; p < NP; p++) sw_q_start(p);
endtask

// A PRD layout for a queued command from a list of entry sizes (as sw_layout).
function automatic void sw_q_layout(fa_tb_qcmd c, input int unsigned sizes[$], input int salt);
  sw_layout(c, sizes, salt);
endfunction

// Read-back: the bytes of r's PRD ranges against w's host bytes.
function automatic void sw_q_readback(fa_tb_qcmd w, fa_tb_qcmd r, string what);
  bit [7:0] got[$];
  foreach (r.prds[j]) begin
    bit [7:0] b[$];
    b = fa_tb_top.u_mem.bd_read(r.prds[j].addr, r.prds[j].bytes);
    foreach (b[m]) got.push_back(b[m]);
  end
  void'(sb.cmp_bytes(what, 0, w.wdata, got));
endfunction

// Stimulus checks: the drive did what the test asked of it (a test whose stimulus silently
// degenerates would pass without covering its case).
function automatic void sw_q_expect(bit cond, string what);
  void'(sb.cmp_int({"stimulus: ", what}, 1, cond));
endfunction
