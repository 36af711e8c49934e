// Test oob_offline: PxSCTL.DET = 4 takes the PHY offline (AHCI 1.3.1, section 3.3.11; doc/oob.rst,
// OFFLINE), on the last port, with PxCMD.ST = 0. Checks: PxSSTS reads DET = 4, SPD = 0, IPM = 0
// within 2,000 cycles; the link is lost (PxSERR.DIAG.N, PxIS.PRCS); for 20,000 cycles no OOB
// burst reaches the line. DET = 0 then starts a COMRESET: the link comes back with the
// signature, PxSSTS = 0x133. A second round sets DET = 4 during a COMRESET (DET = 1 first; the
// COMRESET cut short is rejected by the drive, as expected there). Then ST = 1 and a
// WRITE/READ pair. Configuration: both; seed: any.
task automatic oob_offline_round(int unsigned p, string what);
  int unsigned bursts0;
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, 4'h4});
  oob_wait_det(p, 4'h4, 2_000, {"after DET = 4 ", what});
  oob_check_ssts(p, 4'h0, 4'h0, 4'h4, {"offline ", what});
  bursts0 = `FA_OOB_PHY.host_burst_count;
  wait_cycles(20_000);
  void'(sb.cmp_int(
      $sformatf(
          "OOB bursts on the line while offline %s", what
      ),
      0,
      `FA_OOB_PHY.host_burst_count - bursts0
  ));
  oob_check_ssts(p, 4'h0, 4'h0, 4'h4, {"offline after 20,000 cycles ", what});
  oob_check_set(p, 32'(1) << FA_TB_SERR_DIAG_N, 32'(1) << FA_TB_PXIS_PRCS, {"offline ", what});
  sb_check();
  sw_clear_status(p);
  model.predict_comreset(p);
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, 4'h0});
  sw_sig_checkable[p] = 1'b1;
  sw_wait_link(p, 200_000);
  void'(sb.cmp_int(
      $sformatf("OOB bursts after DET = 0 %s", what), 1, `FA_OOB_PHY.host_burst_count > bursts0
  ));
  oob_check_ssts(p, 4'h1, 4'h3, 4'h3, {"back online ", what});
  sb_check();
endtask

task automatic test_oob_offline();
  int unsigned p;
  int unsigned waited;
  fa_tb_top.set_watchdog(1_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b1);
  sw_port_stop(p, 50_000, waited);
  oob_offline_round(p, "from a running link");
  `FA_OOB_PHY.oob_expect_reject = 1'b1;
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, FA_TB_SCTL_DET_COMRESET});
  wait_cycles(200);
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, 4'h4});
  wait_cycles(1_000);
  `FA_OOB_PHY.oob_expect_reject = 1'b0;
  oob_offline_round(p, "during a COMRESET");
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sw_port_start(p);
  sw_write_read_check(p, 2, 64'(83_000), 8);
endtask
`FA_TB_TEST(oob_offline)
