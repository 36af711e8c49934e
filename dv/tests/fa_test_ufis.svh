// Test ufis: unknown FIS types from the device on port 0 (Serial ATA AHCI 1.3.1, sections 3.3.5
// PxIS.UFS and 4.2.1 UFIS; doc/xport.rst, Unknown FIS): 1. a FIS of type C7h with 6 dwords,
// posted at 0x60, PxSERR.DIAG.F and PxIS.UFS set (interrupt), the port goes on: a queued read
// and a READ DMA EXT complete; clearing DIAG.F clears UFS. 2. a FIS of type D9h with 20
// dwords: its first 16 dwords (64 bytes) at 0x60, nothing past the region's UFIS area.
// Checks (model): FIS region, PxSERR, PxIS, the interrupt line. Configuration: both.
task automatic ufis_send(bit [7:0] ty, int unsigned ndw, int unsigned salt);
  fa_drive_frame f;
  dw_q_t d;
  bit [31:0] q[$];
  int unsigned t;
  for (int unsigned k = 0; k < ndw; k++) begin
    d.push_back((k == 0) ? {16'(salt * 16'h1357), 8'h00, ty} : rng.next());
  end
  f = fa_tb_top.g_dev[0].u_drive.send_raw(d);
  t = 0;
  while (!f.done && t < 100_000) begin
    @(posedge clk);
    t++;
  end
  void'(sb.cmp_int($sformatf("unknown FIS %02h answered R_OKp", ty), 1, f.status == FR_OK));
  foreach (d[k]) q.push_back(d[k]);
  wait_cycles(500);
  model.predict_ufis(0, q);
endtask

task automatic ufis_clear(string when);
  port_wr(0, FA_PREG_SERR, 32'(1) << FA_TB_SERR_DIAG_F);
  model.clear_serr(0, 32'(1) << FA_TB_SERR_DIAG_F);
  sw_q_check_port(0, when);
endtask

task automatic test_ufis();
  fa_tb_qcmd q [$];
  fa_tb_qcmd c;
  fa_tb_top.set_watchdog(1_000_000);
  sw_q_bring_up();
  ufis_send(8'hC7, 6, 1);
  sw_q_check_port(0, "after an unknown FIS of 6 dwords", 1'b0);
  sw_alloc_reset(0);
  c = sw_q_new(0, 1, FA_TB_Q_NCQ, 1'b0, 64'(110_000), 4);
  sw_q_layout(c, '{0}, 1);
  q.push_back(c);
  c = sw_q_new(0, 2, FA_TB_Q_NCQ, 1'b1, 64'(110_100), 3);
  sw_q_layout(c, '{0}, 2);
  q.push_back(c);
  sw_q_run(0, q, sw_q_timeout(q));
  ufis_clear("after clearing DIAG.F");
  ufis_send(8'hD9, 20, 2);
  ufis_clear("after an unknown FIS of 20 dwords");
endtask
`FA_TB_TEST(ufis)
