// Test oob_hotplug: hot-plug removal and insertion on the last port while PxCMD.ST = 1 and
// the port is idle (AHCI 1.3.1, sections 3.3.5 PxIS.PRCS/PCS, 3.3.10 PxSSTS and 3.3.12
// PxSERR; doc/err.rst, evt link_down; doc/oob.rst, hazards: hot unplug).
// Removal (the PHY model's drive absent: no signal, phy_ready falls): PxSERR.DIAG.N and ERR.C
// and PxIS.PRCS are set, the interrupt line rises (PRCE enabled), PxSSTS reads DET = 0 (no
// device), SPD = 0, IPM = 0 within 20,000 cycles; the port halts (CR = 1, a new command is
// not taken) and, while the drive is absent, no AXI transaction is open. Insertion (the drive
// powers up and sends COMINIT): PxSERR.DIAG.X and PxIS.PCS, the link comes back with the
// signature, PxSSTS 0x133. Recovery: ST = 0, status cleared, ST = 1, a WRITE/READ pair.
// Twice. Configuration: both; seed: any.
task automatic test_oob_hotplug();
  int unsigned p;
  bit [31:0] v;
  fa_tb_top.set_watchdog(2_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b1);
  for (int unsigned k = 0; k < 2; k++) begin
    sw_clear_status(p);
    model.clear_serr(p, 32'hffff_ffff);
    `FA_OOB_PHY.set_present(1'b0);
    ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_PRCS, 20_000);
    wait_cycles(10);
    void'(sb.cmp_int(
        $sformatf("round %0d: irq_port_o after the removal", k), 1, fa_tb_top.irq_port[p]
    ));
    oob_wait_det(p, 4'h0, 20_000, "after the removal");
    oob_check_ssts(p, 4'h0, 4'h0, 4'h0, $sformatf("round %0d: drive removed", k));
    oob_check_set(p, (32'(1) << FA_TB_SERR_DIAG_N) | (32'(1) << 9), 32'(1) << FA_TB_PXIS_PRCS,
                  $sformatf("round %0d: drive removed", k));
    port_rd(p, FA_PREG_CMD, v);
    void'(sb.cmp_int(
        $sformatf("round %0d: PxCMD.CR with the drive removed", k), 1, v[SW_PXCMD_CR]
    ));
    ei_expect_blocked(p, (2 * k + 1) % NS);
    sw_check_axi_idle($sformatf("round %0d: drive removed", k));
    sb_check();
    // Insertion.
    sw_clear_status(p);
    model.predict_comreset(p);
    `FA_OOB_PHY.set_present(1'b1);
    sw_sig_checkable[p] = 1'b1;
    sw_wait_link(p, 200_000);
    oob_check_ssts(p, 4'h1, 4'h3, 4'h3, $sformatf("round %0d: drive inserted", k));
    oob_check_set(p, (32'(1) << FA_TB_SERR_DIAG_X) | (32'(1) << FA_TB_SERR_DIAG_N),
                  32'(1) << FA_TB_PXIS_PCS, $sformatf("round %0d: drive inserted", k));
    sb_check();
    oob_restart(p, (2 * k + 2) % NS, 64'(86_000 + 100 * k));
  end
endtask
`FA_TB_TEST(oob_hotplug)
