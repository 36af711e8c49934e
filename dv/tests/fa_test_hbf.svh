// Test hbf: command-side memory structures in an AXI DECERR window (doc/err.rst, errors
// table: SLVERR or DECERR on a command header, CFIS, PRD or FIS-region access sets
// PxSERR.ERR.E and PxIS.HBFS, a fatal error; doc/cmd.rst, doc/dma.rst, doc/rfis.rst), on the
// last port, four times, each followed by the check that a second command is held, the
// recovery (ST = 0, CR = 0, clear, ST = 1; the device never is left in a command, so no
// COMRESET: PxTFD BSY = DRQ = 0 is checked) and a WRITE/READ pair.
// 1. Command header read in the window: HBFS only, the command is never sent, PxCI keeps it.
// 2. CFIS read in the window: the same.
// 3. PRD table read in the window (READ DMA EXT): HBFS, plus DHRS from the drive's good D2H
//    Register FIS (register effects without completion after the halt, doc/xport.rst);
//    PxTFD 0x50; no byte of the PRD ranges written.
// 4. FIS-region write in the window (READ DMA EXT): the data and PRDBC complete, the D2H
//    Register FIS write fails: HBFS and DHRS, PxTFD 0x50, PxCI keeps the slot, the FIS region
//    unchanged. The first PRD entry has the I bit and all its bytes moved before the FIS
//    write, so PxIS.DPS is set as well (AHCI 1.3.1, section 4.2.3.3: the interrupt is for the
//    entry's data block, not for the command).
// Configuration: both; seed: any. +hb_resp=2 answers SLVERR instead of DECERR (rows
// hbf.slverr).
localparam bit [1:0] HBF_DECERR = 2'b11;

// Common part after the error: checks, held command, recovery, a good pair.
task automatic hbf_after(int unsigned p, fa_tb_cmd c, string what, int unsigned next_slot,
                         longint unsigned lba);
  ei_check_drained(p, {"after the ", what});
  ei_check_regs(p, {"after the ", what});
  ei_check_buffers(c, {"after the ", what});
  ei_expect_blocked(p, (c.slot + 1) % NS);
  fa_tb_top.u_mem.clear_err_windows();
  ei_recover(p, 1'b0);
  sw_write_read_check(p, next_slot, lba, 8);
endtask

task automatic test_hbf();
  fa_tb_cmd c;
  int unsigned p;
  int unsigned cmds0;
  bit [31:0] v;
  bit [1:0] resp;
  fa_tb_top.set_watchdog(3_000_000);
  resp = hb_resp_arg(HBF_DECERR);
  $display("[hbf] error response %0d", resp);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  // 1. Command header.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 2, FA_TB_ATA_READ_DMA_EXT, 64'(21_000), 8);
  sw_layout(c, '{0}, 0);
  fa_tb_top.u_mem.add_err_window(sw_clb(p) + longint'(c.slot) * FA_CMD_HDR_BYTES, FA_CMD_HDR_BYTES,
                                 resp, 1);
  cmds0 = fa_tb_top.drv_cmd_count[p];
  ei_issue(c);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_HBFS, 50_000);
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  void'(sb.cmp_int(
      "commands sent after a header read error", 0, fa_tb_top.drv_cmd_count[p] - cmds0
  ));
  hbf_after(p, c, "command header read error", 4, 64'(21_100));
  // 2. CFIS.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 3, FA_TB_ATA_WRITE_DMA_EXT, 64'(21_200), 8);
  sw_layout(c, '{0}, 1);
  fa_tb_top.u_mem.add_err_window(c.ctba, 64, resp, 1);
  cmds0 = fa_tb_top.drv_cmd_count[p];
  ei_issue(c);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_HBFS, 50_000);
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  void'(sb.cmp_int("commands sent after a CFIS read error", 0, fa_tb_top.drv_cmd_count[p] - cmds0));
  hbf_after(p, c, "CFIS read error", 5, 64'(21_300));
  // 3. PRD table of a read.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 6 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(21_400), 16);
  sw_layout(c, '{2048, 2048, 0}, 2);
  fa_tb_top.u_mem.add_err_window(c.ctba + FA_CT_PRDT_OFS, c.prds.size() * FA_PRD_BYTES, resp, 1);
  ei_issue(c);
  ei_wait_is_all(p, (32'(1) << FA_TB_PXIS_HBFS) | (32'(1) << FA_TB_PXIS_DHRS), sw_cmd_timeout(
                 c.xfer_bytes));
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  model.predict_d2h_no_completion(p, FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, 1'b1);
  hbf_after(p, c, "PRD table read error", 0, 64'(21_500));
  // 4. FIS region: the D2H Register FIS write of a read.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 7 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(21_600), 16);
  sw_layout(c, '{3000, 0}, 3);
  fa_tb_top.u_mem.add_err_window(sw_fb(p) + FA_TB_RFIS_D2H_OFS, 20, resp, 2);
  ei_issue(c);
  ei_wait_is_all(p, (32'(1) << FA_TB_PXIS_HBFS) | (32'(1) << FA_TB_PXIS_DHRS), sw_cmd_timeout(
                 c.xfer_bytes));
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  model.predict_read_prefix(c, c.xfer_bytes);
  model.predict_prd_irq(c, c.xfer_bytes);
  model.predict_d2h_no_completion(p, FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, 1'b0);
  v = fa_tb_top.u_mem.bd_read32(sw_clb(p) + longint'(c.slot) * FA_CMD_HDR_BYTES + 4);
  void'(sb.cmp_reg("PRDBC of the read whose FIS write failed", c.xfer_bytes, v));
  hbf_after(p, c, "FIS region write error", 1, 64'(21_700));
endtask
`FA_TB_TEST(hbf)
