// Test ncq_mixed: non-queued commands mixed into a queued stream on port 0 (doc/cmd.rst,
// barriers; doc/xport.rst, command transmission: a non-queued command waits until every
// earlier queued command of its device has cleared PxSACT, a queued command waits until
// every earlier non-queued command has completed). The drive rejects a non-queued command
// that arrives while queued ones are outstanding (ATA: it aborts the command and the queue)
// and counts it as an error, so every batch also checks that none was rejected.
// 1. One issue of slots 0..5 (queued 0..2, READ DMA EXT in 3, queued 4, WRITE DMA EXT in 5):
//    at the drive, 0..2 before 3, 3 before 4, 4 before 5 (same-cycle issue: lower slot older).
// 2. A WRITE DMA EXT first, then queued reads issued while it runs: they reach the drive after
//    its completion. 3. Queued reads, then a READ DMA EXT issued while they are outstanding.
// Every command and the registers are checked against the model. Configuration: both.
task automatic test_ncq_mixed();
  fa_tb_qcmd q [$];
  fa_tb_qcmd c;
  fa_tb_top.set_watchdog(2_000_000);
  sw_q_bring_up();
  // 1.
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < 6; s++) begin
    if (s == 3) c = sw_q_new(0, s, FA_TB_Q_DMA, 1'b0, 64'(90_000 + 64 * s), 8);
    else if (s == 5) c = sw_q_new(0, s, FA_TB_Q_DMA, 1'b1, 64'(90_000 + 64 * s), 8);
    else c = sw_q_new(0, s, FA_TB_Q_NCQ, s == 1, 64'(90_000 + 64 * s), 4 + s);
    sw_q_layout(c, '{1500, 0}, int'(s));
    q.push_back(c);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  // Non-queued commands appear as FA_TB_CMD_NONQ in the drive's order: positions 3 and 5.
  void'(sb.cmp_int("batch 1: commands at the drive", 6, sw_q_rx_order[0].size()));
  if (sw_q_rx_order[0].size() == 6) begin
    void'(sb.cmp_int("batch 1: fourth command non-queued", FA_TB_CMD_NONQ, sw_q_rx_order[0][3]));
    void'(sb.cmp_int("batch 1: sixth command non-queued", FA_TB_CMD_NONQ, sw_q_rx_order[0][5]));
    void'(sb.cmp_int("batch 1: fifth command is slot 4", 4, sw_q_rx_order[0][4]));
  end
  void'(sb.cmp_int("non-queued commands rejected by the drive", 0, sw_q_nonq_rejects[0]));
  sb_check();
  // 2. Non-queued write, queued reads issued behind it.
  sw_alloc_reset(0);
  q.delete();
  sw_q_clear_records(0);
  c = sw_q_new(0, 7 % NS, FA_TB_Q_DMA, 1'b1, 64'(91_000), 64);
  sw_q_layout(c, '{0}, 1);
  q.push_back(c);
  sw_q_issue(0, q);
  wait_cycles(300);
  begin
    fa_tb_qcmd q2[$];
    for (int unsigned s = 0; s < 3; s++) begin
      c = sw_q_new(0, s, FA_TB_Q_NCQ, 1'b0, 64'(91_200 + 8 * s), 2);
      sw_q_layout(c, '{0}, int'(s));
      q2.push_back(c);
      q.push_back(c);
    end
    sw_q_issue(0, q2);
  end
  sw_q_wait(0, '1, sw_q_timeout(q));
  sw_q_sync(0);
  begin
    bit [7:0] none[$];
    foreach (q[i]) sw_q_check_cmd(q[i], none);
  end
  void'(sb.cmp_int(
      "batch 2: the non-queued write reached the drive first", FA_TB_CMD_NONQ, sw_q_rx_order[0][0]
  ));
  sw_q_check_port(0, "after batch 2");
  // 3. Queued reads, then a non-queued read issued while they are outstanding.
  sw_alloc_reset(0);
  q.delete();
  sw_q_clear_records(0);
  sw_q_knobs[0].gather = 400;
  sw_q_apply(0);
  for (int unsigned s = 0; s < 4; s++) begin
    c = sw_q_new(0, s, FA_TB_Q_NCQ, 1'b0, 64'(92_000 + 16 * s), 8);
    sw_q_layout(c, '{0}, int'(s));
    q.push_back(c);
  end
  sw_q_issue(0, q);
  wait_cycles(500);
  begin
    fa_tb_qcmd q2[$];
    c = sw_q_new(0, 5 % NS, FA_TB_Q_DMA, 1'b0, 64'(92_500), 4);
    sw_q_layout(c, '{0}, 9);
    q2.push_back(c);
    q.push_back(c);
    sw_q_issue(0, q2);
  end
  sw_q_wait(0, '1, sw_q_timeout(q));
  sw_q_sync(0);
  begin
    bit [7:0] none[$];
    foreach (q[i]) sw_q_check_cmd(q[i], none);
  end
  void'(sb.cmp_int(
      "batch 3: the non-queued read reached the drive last",
      FA_TB_CMD_NONQ,
      sw_q_rx_order[0][sw_q_rx_order[0].size()-1]
  ));
  void'(sb.cmp_int("non-queued commands rejected by the drive", 0, sw_q_nonq_rejects[0]));
  sw_q_check_port(0, "after batch 3");
endtask
`FA_TB_TEST(ncq_mixed)
