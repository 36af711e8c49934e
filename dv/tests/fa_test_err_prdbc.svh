// Test err_prdbc: an AXI error response on the PRD byte-count write (doc/err.rst, host bus
// errors by memory source: the PRDBC write is a control-structure access, HBFS, fatal, the
// command does not complete; AHCI 1.3.1, sections 3.3.5 and 6.1.2), on the last port.
// A READ DMA EXT of 16 sectors over two PRD ranges (the first with the I bit): every data
// byte is written with OKAY, then the PRDBC write of the command header gets the error.
// Checks: PxIS = HBFS, DPS (the entry with the I bit moved all its data) and DHRS (the
// drive's good D2H Register FIS still gives its register effects, as after the PRD-table
// error); PxSERR = ERR.E; PxTFD 0x50; PxCI keeps the slot; CR 1; the PRDBC dword unchanged
// (0), all data in place, guards untouched; no AXI transaction open after the drain; a
// second command is held; recovery (ST = 0, clear, ST = 1, no COMRESET) and a WRITE/READ
// pair. Then a WRITE DMA EXT with its PRDBC write failing: HBFS, the media holds the data.
// +hb_resp=2 SLVERR (default DECERR). Configuration: both; seed: any.
task automatic test_err_prdbc();
  fa_tb_cmd c;
  int unsigned p;
  bit [1:0] resp;
  bit [31:0] v;
  longint unsigned h;
  fa_tb_top.set_watchdog(2_000_000);
  resp = hb_resp_arg(2'b11);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  // 1. Read.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 3 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(24_000), 16);
  sw_layout(c, '{3000, 0}, 3);
  h = sw_clb(p) + longint'(c.slot) * FA_CMD_HDR_BYTES;
  fa_tb_top.u_mem.add_err_window(h + 4, 4, resp, 2);
  ei_issue(c);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_HBFS, sw_cmd_timeout(c.xfer_bytes));
  wait_cycles(EI_SETTLE);
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  model.predict_read_prefix(c, c.xfer_bytes);
  model.predict_prd_irq(c, c.xfer_bytes);
  model.predict_d2h_no_completion(p, FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, 1'b1);
  ei_check_drained(p, "after the PRDBC write error of a read");
  ei_check_regs(p, "after the PRDBC write error of a read");
  ei_check_buffers(c, "after the PRDBC write error of a read");
  v = fa_tb_top.u_mem.bd_read32(h + 4);
  void'(sb.cmp_reg("PRDBC after its write failed", 32'h0, v));
  ei_expect_blocked(p, (c.slot + 1) % NS);
  fa_tb_top.u_mem.clear_err_windows();
  ei_recover(p, 1'b0);
  sw_write_read_check(p, 5, 64'(24_100), 8);
  // 2. Write.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 6 % NS, FA_TB_ATA_WRITE_DMA_EXT, 64'(24_200), 16);
  sw_layout(c, '{4096, 0}, 1);
  h = sw_clb(p) + longint'(c.slot) * FA_CMD_HDR_BYTES;
  fa_tb_top.u_mem.add_err_window(h + 4, 4, resp, 2);
  ei_issue(c);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_HBFS, sw_cmd_timeout(c.xfer_bytes));
  wait_cycles(EI_SETTLE);
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBFS, 32'(1) << FA_TB_SERR_ERR_E);
  ei_check_drained(p, "after the PRDBC write error of a write");
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_int("slot of the write kept in PxCI after its PRDBC error", 1, v[c.slot]));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg(
      "PxIS.HBFS after the PRDBC error of a write",
      32'(1) << FA_TB_PXIS_HBFS,
      v,
      32'(1) << FA_TB_PXIS_HBFS
  ));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg("PxSERR after the PRDBC error of a write", 32'(1) << FA_TB_SERR_ERR_E, v));
  v = fa_tb_top.u_mem.bd_read32(h + 4);
  void'(sb.cmp_reg("PRDBC of the write after its write failed", 32'h0, v));
  sb_check();
  // The drive may have taken all data (its media then holds it) and sent its D2H: the model
  // forgets the range and the recovery resets the device.
  model.media_forget(p, c.lba, c.sectors);
  fa_tb_top.u_mem.clear_err_windows();
  ei_recover(p, 1'b1);
  sw_write_read_check(p, 7, 64'(24_300), 8);
endtask
`FA_TB_TEST(err_prdbc)
