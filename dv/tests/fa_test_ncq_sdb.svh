// Test ncq_sdb: Set Device Bits completions on port 0 (Serial ATA AHCI 1.3.1, sections 3.3.5
// SDBS, 3.3.13 PxSACT, 3.3.15 PxSNTF; Serial ATA 3.x, Set Device Bits FIS).
// 1. Twelve queued reads (eight in boot-drive), the drive gathering four completions per SDB:
//    SDBs that clear several PxSACT bits at once, with I = 1 (PxIS.SDBS, interrupt).
// 2. The same with I = 0 in every SDB: PxSACT clears, PxIS.SDBS stays 0.
// 3. Three queued writes, the first SDB with the Notification bit: PxSNTF bit 0 sets (no
//    interrupt of its own) and is cleared by writing 1.
// Checks per batch as in ncq_rw (model: PxSACT, PxIS, PxSNTF, PxTFD from the SDBs, SDBFIS at
// 0x58); stimulus: the SActive fields recorded carried more than one bit.
// Configuration: both; seed: data.
task automatic ncq_sdb_batch(int unsigned n, bit write, longint unsigned base, string what);
  fa_tb_qcmd c;
  fa_tb_qcmd q [$];
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < n; s++) begin
    c = sw_q_new(0, s, FA_TB_Q_NCQ, write, base + 8 * s, 1 + s % 4);
    sw_q_layout(c, '{0}, int'(s));
    q.push_back(c);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  $display("[ncq_sdb] %s: SActive fields %p", what, sw_q_sdbs[0]);
endtask

task automatic test_ncq_sdb();
  int unsigned n;
  int unsigned multi;
  fa_tb_top.set_watchdog(2_000_000);
  sw_q_bring_up();
  n = (NS < 12) ? NS : 12;
  sw_q_knobs[0].sdb_batch = 4;
  sw_q_knobs[0].gather = 300;
  sw_q_apply(0);
  ncq_sdb_batch(n, 1'b0, 5000, "four per SDB, I = 1");
  multi = 0;
  foreach (sw_q_sdbs[0][i]) if ($countones(sw_q_sdbs[0][i]) > 1) multi++;
  sw_q_expect(multi > 0, "an SDB cleared several PxSACT bits");
  sw_q_knobs[0].sdb_irq = 1'b0;
  sw_q_apply(0);
  ncq_sdb_batch(n, 1'b0, 6000, "four per SDB, I = 0");
  sw_q_knobs[0].sdb_irq = 1'b1;
  sw_q_knobs[0].sdb_batch = 1;
  sw_q_knobs[0].notify_next = 1;
  sw_q_apply(0);
  ncq_sdb_batch(3, 1'b1, 7000, "N bit in the first SDB");
  sb_check();
endtask
`FA_TB_TEST(ncq_sdb)
