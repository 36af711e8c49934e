// Test ncq_rw: one WRITE FPDMA QUEUED and one READ FPDMA QUEUED on port 0 (Serial ATA AHCI
// 1.3.1, section 9.3; Serial ATA 3.x, FPDMA QUEUED protocol). 1. a queued write of 16 sectors
// in three PRD entries (one crossing 4 KB), alone; 2. a queued read of the same sectors into
// another layout, alone, and the read-back equals the written bytes; 3. a read and a write of
// other sectors outstanding together, the releasing D2H Register FIS with I = 1. Checks per
// batch (model): memory and guards, media, FIS region (D2H at 0x40, DMA Setup at 0x00, SDB at
// 0x58), PxCI (clears at the release), PxSACT (clears at the SDB), PxTFD, PxIS (SDBS; DHRS for
// I = 1), PxSERR, the interrupt line and IS, the header; the ordering checker sees every
// slot clear after its data. Configuration: both; seed: any.
task automatic test_ncq_rw();
  fa_tb_qcmd w;
  fa_tb_qcmd r;
  fa_tb_qcmd q [$];
  fa_tb_top.set_watchdog(1_000_000);
  sw_q_bring_up();
  sw_alloc_reset(0);
  w = sw_q_new(0, 3 % NS, FA_TB_Q_NCQ, 1'b1, 2000, 16);
  sw_q_layout(w, '{1534, 3000, 0}, 1);
  q.push_back(w);
  sw_q_run(0, q, sw_q_timeout(q));
  sw_q_expect(sw_q_dsetups[0].size() == 1, "one DMA Setup for the write");
  r = sw_q_new(0, 5 % NS, FA_TB_Q_NCQ, 1'b0, 2000, 16);
  sw_q_layout(r, '{4096, 1022, 0}, 2);
  q.delete();
  q.push_back(r);
  sw_q_run(0, q, sw_q_timeout(q));
  sw_q_readback(w, r, "read-back of the queued write by the queued read");
  sb_check();
  sw_q_knobs[0].release_irq = 1'b1;
  sw_q_apply(0);
  sw_alloc_reset(0);
  q.delete();
  r = sw_q_new(0, 6 % NS, FA_TB_Q_NCQ, 1'b0, 3000, 9);
  sw_q_layout(r, '{2000, 0}, 3);
  q.push_back(r);
  w = sw_q_new(0, 1, FA_TB_Q_NCQ, 1'b1, 4000, 5);
  sw_q_layout(w, '{512, 0}, 4);
  q.push_back(w);
  sw_q_run(0, q, sw_q_timeout(q));
  sw_q_expect(sw_q_sdbs[0].size() == 2, "two SDBs for two commands");
  sb_check();
endtask
`FA_TB_TEST(ncq_rw)
