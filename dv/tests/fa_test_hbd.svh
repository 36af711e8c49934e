// Test hbd: a PRD data buffer in an AXI SLVERR window (doc/err.rst, errors table: SLVERR or
// DECERR on a data access sets PxSERR.ERR.E and PxIS.HBDS, a fatal error; AHCI 1.3.1,
// section 6.1.2), on the last port, twice.
// 1. READ DMA EXT of 32 sectors over four PRD ranges, the second in a write SLVERR window:
//    PxIS = HBDS, and DHRS from the drive's good D2H Register FIS, which still gives its
//    register effects but no completion (doc/rfis.rst: a failed data write removes the PxCI
//    clear); PxSERR = ERR.E; PxTFD 0x50; PxCI keeps the slot; CR stays 1; the second range
//    unchanged, every other byte old or its stream byte, guards untouched.
// 2. WRITE DMA EXT of 32 sectors, the second range in a read SLVERR window: PxIS = HBDS,
//    PxSERR = ERR.E, PxTFD unchanged, the media unchanged (the drive never receives a whole
//    Data FIS).
// Each time: no AXI transaction open after the drain, a second command stays in PxCI and is
// not sent, recovery (1: the device reported status, BSY = DRQ = 0, no COMRESET; 2: the
// device is still in its command, COMRESET), then a WRITE/READ pair completes.
// Configuration: both; seed: any. +hb_resp=3 answers DECERR instead of SLVERR (rows
// hbd.decerr).
localparam bit [1:0] HBD_SLVERR = 2'b10;

task automatic test_hbd();
  fa_tb_cmd c;
  int unsigned p;
  int unsigned arrived;
  bit [1:0] resp;
  fa_tb_top.set_watchdog(3_000_000);
  resp = hb_resp_arg(HBD_SLVERR);
  $display("[hbd] error response %0d", resp);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  // 1. Read: the data writes into the second range get SLVERR.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 1, FA_TB_ATA_READ_DMA_EXT, 64'(11_000), 32);
  sw_layout(c, '{4096, 4096, 4096, 0}, 1);
  fa_tb_top.u_mem.add_err_window(c.prds[1].addr, c.prds[1].bytes, resp, 2);
  ei_issue(c);
  ei_wait_is_all(p, (32'(1) << FA_TB_PXIS_HBDS) | (32'(1) << FA_TB_PXIS_DHRS), sw_cmd_timeout(
                 c.xfer_bytes));
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBDS, 32'(1) << FA_TB_SERR_ERR_E);
  model.predict_d2h_no_completion(p, FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, 1'b1);
  ei_check_drained(p, "after the data write error");
  ei_check_regs(p, "after the data write error");
  // The first range is written before the failing bursts: predicted exactly; the ranges
  // after the window may or may not have been written.
  model.predict_read_prefix(c, c.prds[0].bytes);
  sw_check_bytes($sformatf("port %0d PRD 1 range in the SLVERR window", p), c.prds[1].addr,
                 c.prds[1].bytes);
  arrived = ei_read_partial(c, $sformatf("port %0d read with a data write error", p));
  ei_check_buffers(c, "(guards) after the data write error");
  $display("[hbd] read: %0d of %0d bytes arrived after the first range", arrived,
           c.xfer_bytes - c.prds[0].bytes);
  sb_check();
  ei_expect_blocked(p, 3);
  fa_tb_top.u_mem.clear_err_windows();
  ei_recover(p, 1'b0);
  sw_write_read_check(p, 4, 64'(11_100), 8);
  // 2. Write: the data reads from the second range get SLVERR.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 2 % NS, FA_TB_ATA_WRITE_DMA_EXT, 64'(11_200), 32);
  sw_layout(c, '{4096, 4096, 4096, 0}, 2);
  fa_tb_top.u_mem.add_err_window(c.prds[1].addr, c.prds[1].bytes, resp, 1);
  ei_issue(c);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_HBDS, sw_cmd_timeout(c.xfer_bytes));
  model.predict_serr(p, 32'(1) << FA_TB_PXIS_HBDS, 32'(1) << FA_TB_SERR_ERR_E);
  ei_check_drained(p, "after the data read error");
  ei_check_regs(p, "after the data read error");
  ei_check_buffers(c, "after the data read error");
  ei_check_media_unchanged(c);
  sb_check();
  ei_expect_blocked(p, 5 % NS);
  fa_tb_top.u_mem.clear_err_windows();
  ei_recover(p, 1'b1);
  ei_check_media_unchanged(c);
  sw_write_read_check(p, 6, 64'(11_300), 8);
endtask
`FA_TB_TEST(hbd)
