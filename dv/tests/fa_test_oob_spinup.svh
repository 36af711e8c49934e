// Test oob_spinup: staggered spin-up (AHCI 1.3.1, sections 3.1.1 CAP.SSS, 3.3.7 PxCMD.SUD and
// 10.10; doc/oob.rst, LISTEN), run with the strap +sss=1. Checks: CAP.SSS reads 1 and PxCMD.SUD
// 0 after reset; for 20,000 cycles no port sends an OOB burst (listen mode); a COMINIT from
// the last port's drive in listen mode sets PxSERR.DIAG.X and PxIS.PCS and PxSSTS.DET = 1 but
// starts no COMWAKE or COMRESET; then each port in turn gets SUD = 1: its COMRESET starts, the
// link and the signature come up, while the ports not yet spun up stay silent; a WRITE/READ
// pair per port (PxCMD written with SUD kept at 1). GHC.HR: SUD reads 0 again and no port
// sends a burst for 10,000 cycles. Configuration: both, +sss=1; seed: any.
localparam bit [31:0] SPIN_SUD = 32'(1) << 1;

task automatic test_oob_spinup();
  bit [31:0] v;
  int unsigned bursts0[NP];
  int unsigned t;
  fa_tb_top.set_watchdog(2_000_000);
  reg_rd(int'(FA_REG_CAP), v);
  void'(sb.cmp_int("CAP.SSS with the strap set", 1, v[27]));
  for (int unsigned p = 0; p < NP; p++) begin
    port_rd(p, FA_PREG_CMD, v);
    void'(sb.cmp_int($sformatf("port %0d PxCMD.SUD after reset", p), 0, v[1]));
    sw_port_setup(p);
  end
  wait_cycles(20_000);
  void'(sb.cmp_int(
      "OOB bursts of port 0 in listen mode", 0, fa_tb_top.g_dev[0].u_phy.host_burst_count
  ));
  void'(sb.cmp_int("OOB bursts of the last port in listen mode", 0, `FA_OOB_PHY.host_burst_count));
  sb_check();
  // COMINIT in listen mode.
  `FA_OOB_PHY.send_cominit();
  ei_wait_is_all(NP - 1, 32'(1) << FA_TB_PXIS_PCS, 20_000);
  wait_cycles(3_000);
  oob_check_set(NP - 1, 32'(1) << FA_TB_SERR_DIAG_X, 32'(1) << FA_TB_PXIS_PCS,
                "after a COMINIT in listen mode");
  oob_check_ssts(NP - 1, 4'h0, 4'h0, 4'h1, "after a COMINIT in listen mode");
  void'(sb.cmp_int("OOB bursts after a COMINIT in listen mode", 0, `FA_OOB_PHY.host_burst_count));
  sb_check();
  // Spin up the ports one at a time.
  for (int unsigned p = 0; p < NP; p++) begin
    for (int unsigned q = 0; q < NP; q++)
    bursts0[q] = (q == 0) ?
        fa_tb_top.g_dev[0].u_phy.host_burst_count : `FA_OOB_PHY.host_burst_count;
    port_wr(p, FA_PREG_CMD, SPIN_SUD | (32'(1) << SW_PXCMD_FRE));
    sw_wait_link(p, 200_000);
    sw_check_link_spd(p, 4'd3, 1'b0);
    if (p + 1 < NP) begin
      void'(sb.cmp_int(
          $sformatf(
              "OOB bursts of the last port while port %0d spins up", p
          ),
          0,
          `FA_OOB_PHY.host_burst_count - bursts0[NP-1]
      ));
    end
    sw_clear_status(p);
    model.clear_serr(p, 32'hffff_ffff);
    port_wr(p, FA_PREG_IE, FA_TB_PXIE_ALL);
    model.exp_ie[p] = FA_TB_PXIE_ALL;
    port_wr(p, FA_PREG_CMD, SPIN_SUD | (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_ST));
    sb_check();
  end
  sw_enable_irq();
  for (int unsigned p = 0; p < NP; p++) sw_write_read_check(p, 1, 64'(97_000 + 1000 * p), 8);
  // GHC.HR: SUD back to 0, listen again.
  for (int unsigned p = 0; p < NP; p++) begin
    port_wr(p, FA_PREG_CMD, SPIN_SUD | (32'(1) << SW_PXCMD_FRE));
    wait_cycles(2_000);
  end
  reg_wr(int'(FA_REG_GHC), 32'h1);
  t = 0;
  forever begin
    reg_rd(int'(FA_REG_GHC), v);
    if (v[0] == 1'b0 || t > 100_000) break;
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
  void'(sb.cmp_int("GHC.HR done", 0, v[0]));
  model.ghc_ie = 1'b0;
  for (int unsigned p = 0; p < NP; p++) begin
    port_rd(p, FA_PREG_CMD, v);
    void'(sb.cmp_int($sformatf("port %0d PxCMD.SUD after GHC.HR", p), 0, v[1]));
    model.exp_ie[p] = 0;
    model.clear_is(p, 32'hffff_ffff);
    model.clear_serr(p, 32'hffff_ffff);
    model.predict_comreset(p);
  end
  wait_cycles(1_000);
  bursts0[0] = fa_tb_top.g_dev[0].u_phy.host_burst_count;
  bursts0[NP-1] = `FA_OOB_PHY.host_burst_count;
  wait_cycles(10_000);
  void'(sb.cmp_int(
      "OOB bursts of port 0 after GHC.HR (listen)",
      0,
      fa_tb_top.g_dev[0].u_phy.host_burst_count - bursts0[0]
  ));
  void'(sb.cmp_int(
      "OOB bursts of the last port after GHC.HR (listen)",
      0,
      `FA_OOB_PHY.host_burst_count - bursts0[NP-1]
  ));
  sb_check();
  // The drives were left in a link: the model forgets their signatures' FIS region content.
  for (int unsigned p = 0; p < NP; p++) sw_sig_checkable[p] = 1'b0;
endtask
`FA_TB_TEST(oob_spinup)
