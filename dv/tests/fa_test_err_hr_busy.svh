// Test err_hr_busy: GHC.HR while every port is transferring (AHCI 1.3.1, section 10.4.3;
// doc/registers.rst, "GHC.HR sequence": every port stops as for a PxCMD.ST clear, the AXI
// manager drains, the registers return to their reset values, HR reads 0 again). Every port
// runs a READ DMA EXT of 128 sectors (memory latency 200..300); once every port has a Data FIS
// on its link and AXI writes are open, GHC.HR is written. Checks: HR reads 0 within 100,000
// cycles; at that read no AXI transaction is open and nothing is offered, then nothing is
// issued for SW_QUIET_CYCLES; both ID pools are full; GHC.IE 0, IS 0, CCC_CTL 0x00010100 with
// INT, CCC_PORTS 0; per port PxCLB/PxFB 0, PxIS 0, PxIE 0, PxCMD ST = FRE = CR = FR = 0,
// PxCI 0, PxSACT 0, PxSCTL 0, PxSERR with no bit of the stopped transfer (only DIAG.N/W/X of
// the link restart may be set); every PRD byte holds its old value or its stream byte. Then
// the driver sets the ports up again (each port's link came back by the COMRESET of the
// reset): every port runs a WRITE/READ pair. Configuration: both; seed: any.
task automatic test_err_hr_busy();
  fa_tb_cmd c[NP];
  bit [31:0] v;
  int unsigned t;
  int unsigned frames0[NP];
  bit all_busy;
  fa_tb_top.set_watchdog(3_000_000);
  sw_bring_up_all(1'b0);
  fa_tb_top.u_mem.set_latency(200, 300);
  for (int unsigned p = 0; p < NP; p++) begin
    sw_alloc_reset(p);
    c[p] = sw_new_cmd(p, 2 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(95_000 + 1000 * p), 128);
    sw_layout(c[p], '{16384, 16384, 16384, 16384, 0}, p);
    sw_prepare(c[p]);
    sw_build(c[p]);
    frames0[p] = fa_tb_top.link_h[p].tx_frames;
  end
  for (int unsigned p = 0; p < NP; p++) sw_issue(p, 32'(1) << c[p].slot);
  t = 0;
  do begin
    @(posedge clk);
    all_busy = fa_tb_top.u_mem.u_mon.open_writes() > 0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (fa_tb_top.link_h[p].tx_frames < frames0[p] + 2) all_busy = 1'b0;
    end
    if (++t > 400_000) begin
      fail("the ports never all reached their data phase");
      return;
    end
  end while (!all_busy);
  $display("[err_hr_busy] GHC.HR with %0d writes and %0d reads open",
           fa_tb_top.u_mem.u_mon.open_writes(), fa_tb_top.u_mem.u_mon.open_reads());
  reg_wr(int'(FA_REG_GHC), 32'h1);
  t = 0;
  forever begin
    reg_rd(int'(FA_REG_GHC), v);
    if (v[0] == 1'b0) break;
    if (t > 100_000) begin
      fail("GHC.HR still reads 1 after 100,000 cycles");
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
  $display("[err_hr_busy] GHC.HR read 0 after %0d cycles", t);
  sw_check_axi_idle("when GHC.HR read 0");
  sw_check_axi_quiet("after GHC.HR");
  void'(sb.cmp_int(
      "arbiter read ID pool full after GHC.HR", 1, fa_tb_top.u_dut.u_top.u_arb.u_rd.all_free
  ));
  void'(sb.cmp_int(
      "arbiter write ID pool full after GHC.HR", 1, fa_tb_top.u_dut.u_top.u_arb.u_wr.all_free
  ));
  void'(sb.cmp_reg("GHC after GHC.HR", 32'h8000_0000, v));
  reg_rd(int'(FA_REG_IS), v);
  void'(sb.cmp_reg("IS after GHC.HR", 32'h0, v));
  reg_rd(int'(FA_REG_CCC_CTL), v);
  void'(sb.cmp_reg("CCC_CTL after GHC.HR", 32'h0001_0100, v, 32'hffff_ff07));
  reg_rd(int'(FA_REG_CCC_PORTS), v);
  void'(sb.cmp_reg("CCC_PORTS after GHC.HR", 32'h0, v));
  model.ghc_ie = 1'b0;
  for (int unsigned p = 0; p < NP; p++) begin
    port_rd(p, FA_PREG_CLB, v);
    void'(sb.cmp_reg($sformatf("port %0d PxCLB after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_FB, v);
    void'(sb.cmp_reg($sformatf("port %0d PxFB after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_IS, v);
    void'(sb.cmp_reg($sformatf("port %0d PxIS after GHC.HR", p), 32'h0, v, ~32'h0044_0040));
    port_rd(p, FA_PREG_IE, v);
    void'(sb.cmp_reg($sformatf("port %0d PxIE after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_CMD, v);
    void'(sb.cmp_reg(
        $sformatf("port %0d PxCMD ST/FRE/FR/CR after GHC.HR", p), 32'h0, v, 32'h0000_c011
    ));
    port_rd(p, FA_PREG_CI, v);
    void'(sb.cmp_reg($sformatf("port %0d PxCI after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_SACT, v);
    void'(sb.cmp_reg($sformatf("port %0d PxSACT after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_SCTL, v);
    void'(sb.cmp_reg($sformatf("port %0d PxSCTL after GHC.HR", p), 32'h0, v));
    port_rd(p, FA_PREG_SERR, v);
    void'(sb.cmp_reg(
        $sformatf(
            "port %0d PxSERR after GHC.HR (link restart bits only)", p
        ),
        32'h0,
        v,
        ~32'h0405_0000
    ));
    void'(ei_read_partial(c[p], $sformatf("port %0d read interrupted by GHC.HR", p)));
    model.exp_ie[p] = 0;
    model.exp_ci[p] = 0;
    model.clear_is(p, 32'hffff_ffff);
    model.clear_serr(p, 32'hffff_ffff);
    model.predict_comreset(p);
  end
  sb_check();
  // The driver sets the ports up again.
  sw_bring_up_all(1'b0);
  for (int unsigned p = 0; p < NP; p++) sw_write_read_check(p, 4, 64'(96_000 + 1000 * p), 16);
endtask
`FA_TB_TEST(err_hr_busy)
