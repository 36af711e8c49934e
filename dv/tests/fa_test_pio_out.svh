// Test pio_out: PIO data-out commands with several DRQ blocks on port 0 (Serial ATA 3.x, PIO
// data-out protocol; doc/xport.rst, PIO: per block a PIO Setup with D = 0 and a transfer
// count, one host Data FIS from the PRD table where the previous block ended, E_Status
// BSY = 1 until the last block, then a D2H Register FIS). 1. WRITE SECTORS EXT of one sector;
// 2. WRITE SECTORS EXT of five sectors (five blocks, PRD entries of 700, 1300 and the rest, so
// blocks cross entries); 3. WRITE MULTIPLE EXT of ten sectors with a DRQ block of four (blocks
// of 4, 4 and 2 sectors). Checks (model): media, PRDBC, PxIS (PSS for the blocks after the
// first, whose PIO Setup has I = 1; DHRS from the final D2H), PxTFD, PIO Setup at 0x20 and D2H
// at 0x40; each write is read back with READ DMA EXT. Configuration: both; seed: data.
task automatic pio_out_case(bit [7:0] opcode, int unsigned sectors, int unsigned sizes[$],
                            longint unsigned lba, int unsigned blocks);
  fa_tb_qcmd   w;
  fa_tb_qcmd   r;
  fa_tb_qcmd   q  [$];
  int unsigned b0;
  sw_alloc_reset(0);
  w = sw_q_new(0, 2, FA_TB_Q_PIO_OUT, 1'b1, lba, sectors);
  w.opcode = opcode;
  sw_q_layout(w, sizes, int'(sectors));
  q.push_back(w);
  b0 = fa_tb_top.g_dev[0].u_drive.pio_out_blocks;
  sw_q_run(0, q, sw_q_timeout(q));
  void'(sb.cmp_int(
      $sformatf(
          "DRQ blocks of the %0d-sector PIO write", sectors
      ),
      blocks,
      fa_tb_top.g_dev[0].u_drive.pio_out_blocks - b0
  ));
  r = sw_q_new(0, 4, FA_TB_Q_DMA, 1'b0, lba, sectors);
  sw_q_layout(r, '{0}, 3);
  q.delete();
  q.push_back(r);
  sw_q_run(0, q, sw_q_timeout(q));
  sw_q_readback(w, r, $sformatf("read-back of the %0d-sector PIO write", sectors));
  sb_check();
endtask

task automatic test_pio_out();
  fa_tb_top.set_watchdog(1_500_000);
  sw_q_bring_up();
  sw_q_knobs[0].multi_sectors = 4;
  sw_q_apply(0);
  pio_out_case(FA_TB_ATA_WRITE_SECTORS_EXT, 1, '{0}, 64'(100_000), 1);
  pio_out_case(FA_TB_ATA_WRITE_SECTORS_EXT, 5, '{700, 1300, 0}, 64'(100_100), 5);
  pio_out_case(FA_TB_ATA_WRITE_MULTIPLE_EXT, 10, '{2000, 4000, 0}, 64'(100_200), 3);
endtask
`FA_TB_TEST(pio_out)
