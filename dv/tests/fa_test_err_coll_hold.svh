// Test err_coll_hold: an X_RDYp collision while the receive FIFO is near its HOLDp watermark,
// swept over the distance to the watermark (Serial ATA link layer: on an X_RDYp collision the
// host backs off and receives the device's frame; doc/fifo.rst: HOLD watermark Wm = 15
// entries (storage-server) or 26 (boot-drive) of free space, a new frame is accepted with at
// least Wm + 2 free; doc/link.rst), on the last port.
// Each point: memory stops taking writes (AWREADY low), so the unknown FISes the drive sends
// pile up in the receive FIFO: four short ones, then one long one sized from the FIFO's free
// space (probe of the link side) so that Wm + d entries stay free. Then a READ DMA EXT is
// issued and, at the host's first X_RDYp on the pins, the drive queues a 40-dword unknown FIS:
// both sides want to transmit, with the FIFO d entries above the watermark. After 4,000
// cycles the memory takes writes again. Checks per point: the drive saw the collision; every
// frame the drive sent was answered R_OKp (no overflow, no R_ERRp); the host's CFIS reached
// the drive only after the drive's frame ended; the read completed as the model predicts;
// PxSERR holds only DIAG.F and PxIS only UFS, DHRS (no IFS, INFS, ERR.T); the unknown-FIS
// area holds the colliding FIS; one FIS-region write at 0x60 per unknown FIS (none lost, none
// twice). d = 0, 1, 2, 3, 4, 6, 10, 20. Configuration: both; seed: any.
localparam bit [7:0] CH_FIS_TYPE = 8'hC7;  // reserved FIS type (vendor specific)
localparam bit [31:0] CH_PRIM_X_RDY = 32'h5757B57C;
localparam bit [3:0] CH_PRIM_CHARISK = 4'b0001;
localparam int unsigned CH_SHORT = 4;
localparam int unsigned CH_COLL_DW = 40;
localparam int unsigned CH_NDW = CFG.axi_data_w / 32;  // dwords per receive FIFO entry
localparam int unsigned CH_WM = IS_BOOT_DRIVE ? 26 : 15;  // doc/fifo.rst, HOLD watermark

function automatic fa_drive_frame ch_frame(int unsigned n, int unsigned tag);
  fa_drive_frame f;
  f = new();
  f.dw.push_back({8'(tag), 16'h0000, CH_FIS_TYPE});
  for (int unsigned i = 1; i < n; i++) f.dw.push_back(32'hC0DE_0000 ^ (32'(tag) << 16) ^ 32'(i));
  return f;
endfunction

task automatic ch_wait_done(fa_drive_frame f, string what);
  int unsigned t;
  t = 0;
  while (!f.done) begin
    @(posedge clk);
    if (++t > 400_000) begin
      fail($sformatf("%s never ended", what));
      return;
    end
  end
endtask

task automatic test_err_coll_hold();
  int unsigned  dists[$];
  int unsigned  p;
  fa_drive_link l;
  fa_tb_top.set_watchdog(6_000_000);
  p = NP - 1;
  dists = '{0, 1, 2, 3, 4, 6, 10, 20};
  sw_bring_up_all(1'b0);
  l = fa_tb_top.link_h[p];
  foreach (dists[k]) begin
    fa_drive_frame fr[$];
    fa_drive_frame fc;
    fa_tb_cmd c;
    int unsigned free0;
    int unsigned free1;
    int unsigned n;
    int unsigned t;
    int unsigned coll0;
    int unsigned frames0;
    int unsigned frames_at_end;
    int unsigned ufis_writes;
    bit [31:0] last[$];
    bit [31:0] v;
    string pt;
    pt = $sformatf("distance %0d", dists[k]);
    sw_alloc_reset(p);
    fa_tb_top.u_mem.u_mon.clear_log();
    fa_tb_top.u_mem.set_ready_pct(100, 0, 100);
    for (int unsigned i = 0; i < CH_SHORT; i++) begin
      fr.push_back(ch_frame(3, 16 * k + i));
      l.send(fr[$]);
      ch_wait_done(fr[$], "a short unknown FIS");
    end
    wait_cycles(3_000);
    free0 = fa_tb_top.u_dut.u_top.g_port[NP-1].u_port.u_cdc.u_rx.free;
    if (free0 < CH_WM + dists[k] + 4) begin
      fail($sformatf("%s: only %0d entries free before the long FIS", pt, free0));
      return;
    end
    n = CH_NDW * (free0 - CH_WM - dists[k] - 2) + 1;
    if (n > 2049) n = 2049;
    fr.push_back(ch_frame(n, 16 * k + CH_SHORT));
    l.send(fr[$]);
    ch_wait_done(fr[$], "the long unknown FIS");
    wait_cycles(1_000);
    free1 = fa_tb_top.u_dut.u_top.g_port[NP-1].u_port.u_cdc.u_rx.free;
    $display("[err_coll_hold] %s: %0d entries free, long FIS of %0d dwords, %0d free (Wm %0d)", pt,
             free0, n, free1, CH_WM);
    // The collision.
    c = sw_new_cmd(p, k % NS, FA_TB_ATA_READ_DMA_EXT, 64'(92_000 + 10 * k), 1);
    sw_add_prd(c, 512, 0, 1'b0, 1'b0);
    fc = ch_frame(CH_COLL_DW, 16 * k + CH_SHORT + 1);
    coll0 = l.collisions;
    frames0 = l.rx_frames;
    t = 0;
    fork
      ei_issue(c);
      begin
        while (!(fa_tb_top.phy_tx[p].charisk == CH_PRIM_CHARISK &&
                 fa_tb_top.phy_tx[p].data == CH_PRIM_X_RDY) && t <= 200_000) begin
          @(posedge clk);
          t++;
        end
        if (t <= 200_000) l.send(fc);
      end
    join
    if (t > 200_000) begin
      fail($sformatf("%s: the host never sent X_RDYp for the command", pt));
      return;
    end
    wait_cycles(4_000);
    fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
    ch_wait_done(fc, "the colliding unknown FIS");
    frames_at_end = l.rx_frames;
    sw_wait_ci(p, 32'(1) << c.slot, 1'b0, sw_cmd_timeout(512) + 50_000);
    c.done_cyc = fa_tb_top.now_cyc();
    sw_check_cmd(c);
    void'(sb.cmp_int({pt, ": collisions the drive saw"}, 1, l.collisions - coll0));
    void'(sb.cmp_int(
        {pt, ": host frames received before the drive's frame ended"}, 0, frames_at_end - frames0
    ));
    foreach (fr[i]) begin
      void'(sb.cmp_int($sformatf("%s: unknown FIS %0d answered R_OKp", pt, i), 1,
                       fr[i].status == FR_OK));
    end
    void'(sb.cmp_int({pt, ": colliding FIS answered R_OKp"}, 1, fc.status == FR_OK));
    wait_cycles(EI_SETTLE);
    ufis_writes = 0;
    foreach (fa_tb_top.u_mem.u_mon.log_q[i]) begin
      if (fa_tb_top.u_mem.u_mon.log_q[i].is_write && fa_tb_top.u_mem.u_mon.log_q[i].addr == sw_fb(
              p
          ) + FA_TB_RFIS_UFIS_OFS) begin
        ufis_writes++;
      end
    end
    void'(sb.cmp_int(
        {pt, ": FIS-region writes at 0x60 (one per unknown FIS)"}, CH_SHORT + 2, ufis_writes
    ));
    last = fc.dw;
    model.predict_ufis(p, last);
    ei_check_regs(p, {pt, ": after the collision"});
    port_wr(p, FA_PREG_SERR, 32'(1) << FA_TB_SERR_DIAG_F);
    model.clear_serr(p, 32'(1) << FA_TB_SERR_DIAG_F);
    sw_clear_status(p);
    port_rd(p, FA_PREG_IS, v);
    void'(sb.cmp_reg({pt, ": PxIS after clearing"}, 32'h0, v));
    sb_check();
  end
endtask
`FA_TB_TEST(err_coll_hold)
