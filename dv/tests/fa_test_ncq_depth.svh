// Test ncq_depth: every slot of port 0 queued at once (32 in storage-server, 8 in boot-drive)
// with the drive reordering (Serial ATA AHCI 1.3.1, section 9.3; Serial ATA 3.x, FPDMA
// QUEUED protocol). Three batches, one per drive order: random, LBA elevator, newest first.
// The drive waits for more commands before each data phase, so every tag is outstanding at
// once; reads and writes of distinct sectors at LBAs that are not in slot order, 1 to 8
// sectors in one to three PRD entries. Each batch is checked as in ncq_rw; stimulus checks:
// every tag reached the drive before its first completion, and the completion order differs
// from the arrival order. Configuration: both; seed: sizes and data.
task automatic ncq_depth_batch(int unsigned order, longint unsigned base);
  fa_tb_qcmd c;
  fa_tb_qcmd q[$];
  int unsigned n;
  int unsigned first_done;
  bit same;
  sw_q_knobs[0].order  = order;
  sw_q_knobs[0].gather = 300;
  sw_q_apply(0);
  fa_tb_top.g_dev[0].u_drive.ncq_peak = 0;
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < NS; s++) begin
    n = rng.range(1, 8);
    // LBAs in a scrambled slot order (multiplication by an odd number modulo NS).
    c = sw_q_new(0, s, FA_TB_Q_NCQ, (s % 3) == 1, base + 64'((s * 13) % NS) * 16, n);
    sw_q_layout(c, '{rng.range(1, n * 256) * 2, 0}, int'(s));
    q.push_back(c);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  first_done = 0;
  sw_q_expect(sw_q_rx_order[0].size() == NS, "every tag reached the drive");
  sw_q_expect(fa_tb_top.g_dev[0].u_drive.ncq_peak >= NS, "every tag outstanding at the drive");
  same = 1'b1;
  foreach (sw_q_done_order[0][i]) if (sw_q_done_order[0][i] != sw_q_rx_order[0][i]) same = 1'b0;
  sw_q_expect(!same, $sformatf("completion order differs from arrival (order %0d)", order));
  sb_check();
  $display("[ncq_depth] order %0d: %0d tags, arrival %p, completion %p", order, NS,
           sw_q_rx_order[0], sw_q_done_order[0]);
endtask

task automatic test_ncq_depth();
  fa_tb_top.set_watchdog(3_000_000);
  sw_q_bring_up();
  ncq_depth_batch(2, 10_000);
  ncq_depth_batch(3, 20_000);
  ncq_depth_batch(1, 30_000);
endtask
`FA_TB_TEST(ncq_depth)
