// Test oob_cominit: an unsolicited COMINIT from the drive while the link is up and the port
// runs (AHCI 1.3.1, sections 3.3.5 PxIS.PCS and 3.3.12 PxSERR.DIAG.X; doc/err.rst: a COMINIT
// while ST = 1 stops the port; doc/oob.rst, READY: COMINIT starts COMWAKE at the top rate),
// on the last port, twice: with the port idle, and during a READ DMA EXT of 128 sectors.
// The drive resets and sends a new signature (0x00000101 then 0xEB140101 ... its knob).
// Checks: PxSERR.DIAG.X and PxIS.PCS are set, the port's interrupt line rises (PCE
// enabled), the link comes back (PxSSTS 0x133) and PxSIG takes the new signature, PxCMD.CR
// still reads 1 and no new command is taken (the port halted), in the read case no AXI
// transaction is open 20,000 cycles later. Recovery: ST = 0 (CR = 0, PxCI = 0), PxSERR
// cleared (PCS falls with DIAG.X), ST = 1, a WRITE/READ pair. Configuration: both; seed: any.
task automatic oob_cominit_round(int unsigned p, bit [31:0] sig, bit busy, string what);
  fa_tb_cmd c;
  bit [31:0] v;
  int unsigned t;
  int unsigned frames0;
  fa_tb_top.knob_signature[p] = sig;
  sw_apply_knobs(p);
  model.set_drive_signature(p, sig, 1'b0);
  if (busy) begin
    fa_tb_top.u_mem.set_latency(200, 300);
    sw_alloc_reset(p);
    c = sw_new_cmd(p, 4 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(84_000), 128);
    sw_layout(c, '{16384, 16384, 16384, 16384, 0}, 1);
    sw_prepare(c);
    sw_build(c);
    frames0 = fa_tb_top.link_h[p].tx_frames;
    sw_issue(p, 32'(1) << c.slot);
    t = 0;
    while (!(fa_tb_top.link_h[p].tx_frames >= frames0 + 2)) begin
      @(posedge clk);
      if (++t > 400_000) begin
        fail("the read never reached its data phase");
        return;
      end
    end
  end
  `FA_OOB_PHY.send_cominit();
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_PCS, 20_000);
  wait_cycles(10);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o after the COMINIT %s", p, what), 1, fa_tb_top.irq_port[p]
  ));
  model.predict_comreset(p);
  sw_sig_checkable[p] = 1'b1;
  sw_wait_link(p, 200_000);
  oob_check_ssts(p, 4'h1, 4'h3, 4'h3, {"after the COMINIT ", what});
  oob_check_set(p, (32'(1) << FA_TB_SERR_DIAG_X) | (32'(1) << FA_TB_SERR_DIAG_N),
                32'(1) << FA_TB_PXIS_PCS, {"after the COMINIT ", what});
  port_rd(p, FA_PREG_SIG, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSIG after the COMINIT %s", p, what), sig, v));
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_int(
      $sformatf("port %0d PxCMD.CR after the COMINIT %s", p, what), 1, v[SW_PXCMD_CR]
  ));
  if (busy) begin
    wait_cycles(20_000);
    sw_check_axi_idle({"20,000 cycles after the COMINIT ", what});
    void'(ei_read_partial(c, "read interrupted by the COMINIT"));
  end else ei_expect_blocked(p, 2);
  sb_check();
  oob_restart(p, 5, 64'(85_000));
endtask

task automatic test_oob_cominit();
  int unsigned p;
  fa_tb_top.set_watchdog(2_000_000);
  p = NP - 1;
  sw_bring_up_all(1'b1);
  oob_cominit_round(p, 32'h0000_0101, 1'b0, "with the port idle");
  oob_cominit_round(p, 32'hEB14_0101, 1'b1, "during a read");
endtask
`FA_TB_TEST(oob_cominit)
