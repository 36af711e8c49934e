// Test ncq_rerr: R_ERRp on a received Data FIS while other queued commands are active, on
// port 0 (Serial ATA AHCI 1.3.1, section 6.1.2, interface fatal error; doc/xport.rst, "Data
// FIS errors while queued commands are active"; doc/err.rst: rx_data_err sets ERR.T and IFS).
// Four queued reads of 32 sectors (two 8 KB Data FISes each) in slots 0..3, served in arrival
// order. When the first has completed, the drive corrupts the CRC of its next Data FIS (the
// first of slot 1): the host answers R_ERRp; the drive then reports the error with an SDB with
// ERR (status 0x41, error ICRC | ABRT) and aborts slots 2 and 3.
// Checks (model): PxSERR = DIAG.C | DIAG.H | ERR.T, PxIS = IFS | TFES (and the SDBS of slot 0),
// PxTFD from the error SDB, SDBFIS; PxSACT keeps 1..3 (no completion after the fatal error),
// PxCI 0; slot 0 complete; slot 1's buffers hold the 8 KB of the bad frame (cut-through) and
// nothing else; slots 2 and 3 untouched; no AXI transaction open; a new command is held.
// Recovery as in ncq_err (READ LOG EXT names tag 1), reissue of slots 1..3, all complete.
// Configuration: both; seed: data.
task automatic test_ncq_rerr();
  fa_tb_qcmd c[4];
  fa_tb_qcmd q[$];
  fa_tb_qcmd lc;
  bit [31:0] outstanding;
  bit [7:0] page[$];
  bit [7:0] pg[$];
  bit [7:0] none[$];
  int unsigned rerr0;
  int unsigned t;
  fa_tb_top.set_watchdog(2_000_000);
  sw_q_bring_up();
  sw_q_knobs[0].gather = 300;
  sw_q_apply(0);
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < 4; s++) begin
    c[s] = sw_q_new(0, s, FA_TB_Q_NCQ, 1'b0, 64'(60_000 + 64 * s), 32);
    sw_q_layout(c[s], '{5000, 6000, 0}, int'(s));
    q.push_back(c[s]);
  end
  rerr0 = fa_tb_top.link_h[0].tx_rerr;
  sw_q_clear_records(0);
  sw_q_issue(0, q);
  t = 0;
  while (sw_q_sdbs[0].size() == 0 && t < sw_q_timeout(
      q
  )) begin
    @(posedge clk);
    t++;
  end
  fa_tb_top.g_dev[0].u_drive.corrupt_next_crc(1, FA_TB_FIS_DATA);
  ei_wait_is_all(0, (32'(1) << FA_TB_PXIS_IFS) | (32'(1) << FA_TB_PXIS_TFES), sw_q_timeout(q));
  wait_cycles(EI_SETTLE);
  void'(sb.cmp_int(
      "R_ERRp answers to the corrupted Data FIS", 1, fa_tb_top.link_h[0].tx_rerr - rerr0
  ));
  sw_q_expect(sw_q_done_order[0].size() == 1 && sw_q_done_order[0][0] == 0,
              "only slot 0 completed before the error");
  // Slot 0 completed (its SDB came before the error); then the fatal error.
  sw_q_check_cmd(c[0], none);
  model.predict_serr(
      0, 32'(1) << FA_TB_PXIS_IFS,
      (32'(1) << FA_TB_SERR_DIAG_C) | (32'(1) << FA_TB_SERR_DIAG_H) | (32'(1) << FA_TB_SERR_ERR_T));
  // The SDB of slot 0 may have been applied before the bad frame; everything after is not.
  sw_q_sync(0);
  model.predict_read_prefix(c[1], 8192);
  ei_check_drained(0, "after the Data FIS CRC error with queued commands active");
  sw_q_check_port(0, "after the Data FIS CRC error", 1'b0);
  void'(sb.cmp_reg("PxSACT after the Data FIS CRC error", 32'hE, model.exp_sact[0]));
  for (int unsigned s = 1; s < 4; s++) ei_check_buffers(c[s], "after the Data FIS CRC error");
  sb_check();
  ei_expect_blocked(0, 5);
  sw_q_recover(0, 6, outstanding, lc, page);
  void'(sb.cmp_reg("PxSACT read by the recovery", 32'hE, outstanding));
  sw_q_expect_log(1, FA_TB_ATA_STS_ERR | 8'h40, FA_TB_ATA_ERR_ICRC | FA_TB_ATA_ERR_ABRT, c[1].lba,
                  c[1].sectors, 1'b0, pg);
  void'(sb.cmp_bytes("NCQ command error log page", lc.prds[0].addr, pg, page));
  sw_q_check_cmd(lc, pg);
  sw_q_check_port(0, "after READ LOG EXT");
  q.delete();
  for (int unsigned s = 1; s < 4; s++) begin
    fa_tb_qcmd r;
    r = sw_q_new(0, s, FA_TB_Q_NCQ, 1'b0, c[s].lba, c[s].sectors);
    sw_q_layout(r, '{8192, 0}, int'(s + 10));
    q.push_back(r);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  sb_check();
endtask
`FA_TB_TEST(ncq_rerr)
