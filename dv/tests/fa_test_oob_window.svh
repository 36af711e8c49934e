// Test oob_window: OOB signal timing against the Serial ATA 3.x OOB windows (section "OOB
// signaling": bursts of 160 UI_OOB, COMRESET/COMINIT gaps detected between 175 and 525 ns,
// COMWAKE gaps between 35 and 175 ns, at least six bursts per signal), on the last port.
// The PHY model checks every COMRESET and COMWAKE of the block in every row; here also:
// 1. The block's signals: the last COMRESET and COMWAKE had at least six bursts.
// 2. The drive sends its COMINIT and COMWAKE anywhere inside the windows (six to eight
//    bursts, random gaps, random answer delays and ALIGNp length): eight COMRESETs through
//    PxSCTL.DET all bring the link up with the signature and PxSSTS 0x133.
// 3. A faulty line stretches the host's gaps to 210% (COMRESET gaps 672 ns, COMWAKE 224 ns,
//    both outside the windows): the drive rejects the COMRESET (counted, expected here), the
//    port sees no COMINIT and PxSSTS reads DET = 1; when the line is repaired the block's own
//    retry (AWAIT_COMINIT timeout, doc/oob.rst) brings the link up without software.
// Then ST = 1 and a WRITE/READ pair. Configuration: both; seed: any.
task automatic test_oob_window();
  int unsigned p;
  int unsigned waited;
  int unsigned rej0;
  int unsigned cr0;
  bit [31:0] v;
  fa_tb_top.set_watchdog(3_000_000);
  p = NP - 1;
  sw_bring_up_all(1'b1);
  sw_port_stop(p, 50_000, waited);
  // 1.
  void'(sb.cmp_int(
      "bursts of the block's last OOB signal at least six", 1, `FA_OOB_PHY.host_bursts_last >= 6
  ));
  $display("[oob_window] last host OOB signal: %0d bursts", `FA_OOB_PHY.host_bursts_last);
  // 2.
  `FA_OOB_PHY.oob_random = 1'b1;
  for (int unsigned k = 0; k < 8; k++) begin
    sw_clear_status(p);
    sw_comreset(p, 4'd0);
    oob_check_ssts(p, 4'h1, 4'h3, 4'h3, $sformatf("after random-timing COMRESET %0d", k));
    sb_check();
  end
  `FA_OOB_PHY.oob_random = 1'b0;
  // 3.
  rej0 = `FA_OOB_PHY.oob_reject_count;
  cr0 = `FA_OOB_PHY.comreset_count;
  `FA_OOB_PHY.oob_expect_reject = 1'b1;
  `FA_OOB_PHY.host_gap_pct = 210;
  sw_clear_status(p);
  model.predict_comreset(p);
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, FA_TB_SCTL_DET_COMRESET});
  wait_cycles(SW_COMRESET_HOLD);
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, FA_TB_SCTL_DET_NONE});
  wait_cycles(6_000);
  oob_check_ssts(p, 4'h0, 4'h0, 4'h1, "with the host's gaps out of the windows");
  void'(sb.cmp_int(
      "COMRESETs rejected by the drive on the faulty line", 1, `FA_OOB_PHY.oob_reject_count > rej0
  ));
  void'(sb.cmp_int(
      "COMRESETs accepted by the drive on the faulty line", 0, `FA_OOB_PHY.comreset_count - cr0
  ));
  sb_check();
  `FA_OOB_PHY.host_gap_pct = 100;
  wait_cycles(3_000);
  `FA_OOB_PHY.oob_expect_reject = 1'b0;
  sw_sig_checkable[p] = 1'b1;
  sw_wait_link(p, 200_000);
  oob_check_ssts(p, 4'h1, 4'h3, 4'h3, "after the line was repaired");
  $display("[oob_window] %0d host signals rejected on the faulty line",
           `FA_OOB_PHY.oob_reject_count - rej0);
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sw_port_start(p);
  sw_write_read_check(p, 3, 64'(87_000), 8);
endtask
`FA_TB_TEST(oob_window)
