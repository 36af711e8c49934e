// Test ncq_ofs: DMA Setup buffer offsets on port 0 (Serial ATA 3.x, DMA Setup FIS: DMA buffer
// offset and transfer count; doc/xport.rst, DMA Setup: the offset counts the PRD entries'
// sizes from entry 0 and may end anywhere in an entry). Four queued commands of 24 sectors
// each in PRD entries of 1534, 2050 and 4096 bytes and the rest, some placed across a 4 KB
// boundary; the drive moves each command in rounds that interleave with the other tags:
// 1. writes, rounds of 3000 bytes, DMA Setup with auto-activate (A = 1);
// 2. writes, rounds of 3000 bytes, A = 0 (a DMA Activate before every Data FIS);
// 3. reads of the written sectors, rounds of 3000 bytes, and the read-back;
// 4. writes and reads, rounds of 12,004 bytes (two Data FISes per round, the 8 KB limit)
//    with A = 1, then random rounds of 4 to 6000 bytes with DMA Setup I = 1 (PxIS.DSS).
// Checks per batch as in ncq_rw (the DSFIS copy at 0x00 is the last DMA Setup); stimulus:
// non-zero offsets that are not multiples of 512, rounds of different tags interleaved.
// Configuration: both; seed: data and the random rounds.
task automatic ncq_ofs_batch(bit write, longint unsigned base, int unsigned salt,
                             output fa_tb_qcmd q[$]);
  fa_tb_qcmd c;
  bit odd;
  bit mixed;
  q.delete();
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < 4; s++) begin
    c = sw_q_new(0, (2 * s + salt) % NS, FA_TB_Q_NCQ, write, base + 32 * s, 24);
    sw_q_layout(c, '{1534, 2050, 4096, 0}, int'(s + salt));
    q.push_back(c);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  odd   = 1'b0;
  mixed = 1'b0;
  foreach (sw_q_dsetups[0][i]) begin
    if (sw_q_dsetups[0][i].offset % 512 != 0) odd = 1'b1;
    if (i > 0 && sw_q_dsetups[0][i].tag != sw_q_dsetups[0][i-1].tag) mixed = 1'b1;
  end
  sw_q_expect(odd, "a DMA Setup offset that is not a multiple of 512");
  sw_q_expect(mixed, "DMA Setup rounds of different tags interleaved");
  sw_q_expect(sw_q_dsetups[0].size() > 4, "several rounds per command");
endtask

task automatic test_ncq_ofs();
  fa_tb_qcmd w[$];
  fa_tb_qcmd r[$];
  fa_tb_top.set_watchdog(3_000_000);
  sw_q_bring_up();
  sw_q_knobs[0].round_bytes = 3000;
  sw_q_knobs[0].auto_act = 1'b1;
  sw_q_knobs[0].gather = 100;
  sw_q_apply(0);
  ncq_ofs_batch(1'b1, 40_000, 0, w);
  sw_q_knobs[0].auto_act = 1'b0;
  sw_q_apply(0);
  ncq_ofs_batch(1'b1, 41_000, 1, w);
  ncq_ofs_batch(1'b0, 41_000, 2, r);
  foreach (r[i]) sw_q_readback(w[i], r[i], $sformatf("read-back of queued write %0d", i));
  sb_check();
  sw_q_knobs[0].round_bytes = 12_004;
  sw_q_knobs[0].auto_act = 1'b1;
  sw_q_apply(0);
  ncq_ofs_batch(1'b1, 42_000, 3, w);
  ncq_ofs_batch(1'b0, 42_000, 4, r);
  foreach (r[i]) sw_q_readback(w[i], r[i], $sformatf("read-back of 12 KB-round write %0d", i));
  sw_q_knobs[0].round_bytes = 0;
  sw_q_knobs[0].round_rand  = 6000;
  sw_q_knobs[0].dsetup_irq  = 1'b1;
  sw_q_apply(0);
  ncq_ofs_batch(1'b1, 43_000, 5, w);
  ncq_ofs_batch(1'b0, 43_000, 6, r);
  foreach (r[i]) sw_q_readback(w[i], r[i], $sformatf("read-back of random-round write %0d", i));
  sb_check();
endtask
`FA_TB_TEST(ncq_ofs)
