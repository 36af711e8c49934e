// Test err_comreset_busy: COMRESET through PxSCTL.DET = 1 while PxCMD.ST = 1 and AXI bursts of
// a non-queued command are outstanding (doc/architecture.rst, errors table: "PxCMD.ST
// cleared, COMRESET, GHC.HR: stop new requests, discard ungranted ones, drain granted ones";
// AHCI 1.3.1, section 10.4.2), on the last port, twice: during a WRITE DMA EXT with AXI reads
// of its data open, and during a READ DMA EXT with AXI writes of its data open. Memory latency
// 200..300 cycles.
// Checks while DET = 1 is held (the drive is in reset and sends nothing): within
// CRB_DRAIN cycles every AXI transaction of the port has closed and no AxVALID/WVALID is high,
// then nothing at all is issued for SW_QUIET_CYCLES; both ID pools of the arbiter are full
// again; the command was not reported complete (its PxCI bit still reads 1 unless the stop
// has already cleared it with PxCMD.CR = 0). After DET = 0 the link comes back (PxSSTS,
// signature). Then software clears PxCMD.ST: CR reads 0 within 50,000 cycles, nothing is open
// in the cycle CR fell, PxCI and PxSACT read 0 and no AXI transaction follows; the read's PRD
// ranges hold only old bytes or the bytes the read carries to that place, the guards are
// untouched. Restart: status cleared, ST = 1, a WRITE/READ DMA EXT pair completes and reads
// back. Configuration: both; seed: any. The NCQ variant (queued slots active) is not built.
localparam int unsigned CRB_SECTORS = 256;
localparam int unsigned CRB_DRAIN = 20_000;
localparam int unsigned CRB_HOLD = 6_000;

// Both ID pools of the arbiter hold every ID (probe of fa_axi_rd and fa_axi_wr).
function automatic void crb_check_ids(string when);
  void'(sb.cmp_int(
      $sformatf("arbiter read ID pool full %s", when), 1, fa_tb_top.u_dut.u_top.u_arb.u_rd.all_free
  ));
  void'(sb.cmp_int(
      $sformatf("arbiter write ID pool full %s", when), 1, fa_tb_top.u_dut.u_top.u_arb.u_wr.all_free
  ));
endfunction

// COMRESET with the command c outstanding; returns after the link is back and ST cleared.
task automatic crb_reset_during(int unsigned p, fa_tb_cmd c, string what);
  int unsigned t;
  int unsigned waited;
  bit [31:0] v;
  bit [31:0] cmd;
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, FA_TB_SCTL_DET_COMRESET});
  // Drain: nothing open and nothing offered, within CRB_DRAIN cycles.
  t = 0;
  while (!(fa_tb_top.u_mem.u_mon.check_idle() && !fa_tb_top.axi_arvalid &&
           !fa_tb_top.axi_awvalid && !fa_tb_top.axi_wvalid)) begin
    @(posedge clk);
    t++;
    if (t > CRB_DRAIN) begin
      sw_diag(p);
      fail($sformatf("AXI still busy %0d cycles after the COMRESET %s", CRB_DRAIN, what));
      return;
    end
  end
  $display("[err_comreset_busy] port %0d %s: AXI drained %0d cycles after DET = 1", p, what, t);
  sw_check_axi_quiet({"with DET = 1 ", what});
  crb_check_ids({"with DET = 1 ", what});
  port_rd(p, FA_PREG_CI, v);
  port_rd(p, FA_PREG_CMD, cmd);
  void'(sb.cmp_int(
      $sformatf(
          "port %0d slot %0d not completed by the COMRESET %s", p, c.slot, what
      ),
      1,
      v[c.slot] || !cmd[SW_PXCMD_CR]
  ));
  port_rd(p, FA_PREG_SSTS, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxSSTS.DET with DET = 1 %s", p, what
      ),
      {
        28'h0, FA_TB_DET_PRESENT
      },
      v,
      32'hf
  ));
  sb_check();
  wait_cycles(CRB_HOLD > SW_QUIET_CYCLES + t ? CRB_HOLD - SW_QUIET_CYCLES - t : 0);
  model.predict_comreset(p);
  port_wr(p, FA_PREG_SCTL, {24'h0, 4'h0, FA_TB_SCTL_DET_NONE});
  sw_sig_checkable[p] = 1'b1;
  sw_wait_link(p, 200_000);
  // Software stops the port.
  sw_port_stop(p, 50_000, waited);
  sw_check_axi_idle_at_cr_fall(p, sw_stop_cyc[p], {"(stop after the COMRESET ", what, ")"});
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI after the stop %s", p, what), 32'h0, v));
  port_rd(p, FA_PREG_SACT, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSACT after the stop %s", p, what), 32'h0, v));
  sw_check_axi_quiet({"after the stop ", what});
  crb_check_ids({"after the stop ", what});
  sb_check();
endtask

task automatic crb_restart(int unsigned p);
  model.clear_serr(p, 32'hffff_ffff);
  sw_check_link_spd(p, 4'd3, 1'b0);
  sw_port_start(p);
endtask

task automatic test_err_comreset_busy();
  fa_tb_cmd c;
  int unsigned p;
  int unsigned t;
  int unsigned dw0;
  int unsigned frames0;
  int unsigned arrived;
  fa_tb_top.set_watchdog(2_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  fa_tb_top.u_mem.set_latency(200, 300);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  // 1. WRITE DMA EXT, AXI reads open.
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 1 % NS, FA_TB_ATA_WRITE_DMA_EXT, 64'(60_000), CRB_SECTORS);
  sw_layout(c, '{16384, 16384, 16384, 16384, 16384, 16384, 16384, 0}, 1);
  sw_prepare(c);
  sw_build(c);
  dw0 = fa_tb_top.media_h[p].writes;
  sw_issue(p, 32'(1) << c.slot);
  t = 0;
  while (!(fa_tb_top.media_h[p].writes > dw0 && fa_tb_top.u_mem.u_mon.open_reads() > 0)) begin
    @(posedge clk);
    t++;
    if (t > 400_000) begin
      sw_diag(p);
      fail("the write never reached its data phase");
      return;
    end
  end
  $display("[err_comreset_busy] COMRESET during the write: %0d reads open",
           fa_tb_top.u_mem.u_mon.open_reads());
  crb_reset_during(p, c, "during the write");
  model.media_forget(p, c.lba, CRB_SECTORS);
  ei_check_buffers(c, "after the COMRESET during the write");
  crb_restart(p);
  sw_write_read_check(p, 3, 64'(61_000), 16);
  // 2. READ DMA EXT, AXI writes open.
  fa_tb_top.u_mem.set_latency(200, 300);
  sw_alloc_reset(p);
  c = sw_new_cmd(p, 5 % NS, FA_TB_ATA_READ_DMA_EXT, 64'(62_000), CRB_SECTORS);
  sw_layout(c, '{16384, 16384, 16384, 16384, 16384, 16384, 16384, 0}, 2);
  sw_prepare(c);
  sw_build(c);
  frames0 = fa_tb_top.link_h[p].tx_frames;
  sw_issue(p, 32'(1) << c.slot);
  t = 0;
  while (!(fa_tb_top.link_h[p].tx_frames >= frames0 + 2 &&
           fa_tb_top.u_mem.u_mon.open_writes() > 0)) begin
    @(posedge clk);
    t++;
    if (t > 400_000) begin
      sw_diag(p);
      fail("the read never reached its data phase");
      return;
    end
  end
  $display("[err_comreset_busy] COMRESET during the read: %0d writes open",
           fa_tb_top.u_mem.u_mon.open_writes());
  crb_reset_during(p, c, "during the read");
  arrived = ei_read_partial(c, "read interrupted by the COMRESET");
  $display("[err_comreset_busy] %0d of %0d bytes of the read arrived", arrived, c.xfer_bytes);
  foreach (c.prds[k]) begin
    sw_check_bytes($sformatf("port %0d guard before PRD %0d", p, k), c.prds[k].addr - SW_GUARD,
                   SW_GUARD);
    sw_check_bytes($sformatf("port %0d guard after PRD %0d", p, k),
                   c.prds[k].addr + c.prds[k].bytes, SW_GUARD);
  end
  sb_check();
  crb_restart(p);
  sw_write_read_check(p, 6, 64'(63_000), 16);
endtask
`FA_TB_TEST(err_comreset_busy)
