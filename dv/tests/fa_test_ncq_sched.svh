// Test ncq_sched: the order in which command FISes leave the port under per-slot classes,
// issue order and aging (doc/cmd.rst, Scheduler; doc/registers.rst, PxQOS.AGE and PxSCLS0/1;
// doc/xport.rst, command transmission). Slot 0 holds a READ DMA EXT of 32 KB (non-queued);
// while it runs the other slots are issued as queued reads in three PxSACT/PxCI write pairs
// whose slot ranges are not in slot order (three ages), over four classes in a scrambled
// pattern. The barrier holds them until slot 0 completes; then all are eligible at once and
// the reference model (fa_tb_model.predict_sched) gives the pick order, compared with the
// order in which the drive received the command FISes at the PHY. Three rounds: aging off
// (AGE = 0), AGE = 2 and AGE = 6; each round checks every command and the registers.
// Configuration: both (31 queued slots in storage-server, 7 in boot-drive); seed: data.
task automatic ncq_sched_round(int unsigned age, int unsigned salt);
  fa_tb_qcmd nq;
  fa_tb_qcmd c;
  fa_tb_qcmd q[$];
  fa_tb_qcmd all[$];
  bit [1:0] cls[32];
  bit [31:0] scls0;
  bit [31:0] scls1;
  int unsigned groups[3][$];
  int unsigned age_order[$];
  int unsigned exp_order[$];
  bit exp_prom[$];
  int unsigned got[$];
  bit [7:0] none[$];
  int unsigned n;
  foreach (cls[i]) cls[i] = 2'((i * 5 + salt + i / 7) % 4);
  scls0 = 0;
  scls1 = 0;
  for (int unsigned s = 0; s < NS; s++) begin
    if (s < 16) scls0[2*s+:2] = cls[s];
    else scls1[2*(s-16)+:2] = cls[s];
  end
  port_wr(0, FA_PREG_SCLS0, scls0);
  port_wr(0, FA_PREG_SCLS1, scls1);
  port_wr(0, FA_PREG_QOS, {6'(age), 26'h000_0001});
  // Age groups: the top third of the slots first, then the bottom third, then the middle.
  n = NS - 1;
  for (int unsigned s = 1; s < NS; s++) begin
    if (s > 2 * n / 3) groups[0].push_back(s);
    else if (s <= n / 3) groups[1].push_back(s);
    else groups[2].push_back(s);
  end
  sw_alloc_reset(0);
  sw_q_clear_records(0);
  nq = sw_q_new(0, 0, FA_TB_Q_DMA, 1'b0, 64'(80_000 + 1000 * salt), 64);
  sw_q_layout(nq, '{0}, int'(salt));
  q.push_back(nq);
  sw_q_issue(0, q);
  all.push_back(nq);
  for (int g = 0; g < 3; g++) begin
    q.delete();
    foreach (groups[g][i]) begin
      c = sw_q_new(0, groups[g][i], FA_TB_Q_NCQ, 1'b0, 64'(81_000 + 1000 * salt + 8 * groups[g][i]),
                   1);
      sw_q_layout(c, '{0}, int'(groups[g][i]));
      q.push_back(c);
      all.push_back(c);
      age_order.push_back(groups[g][i]);
    end
    sw_q_issue(0, q);
  end
  sw_q_wait(0, '1, 400_000);
  sw_q_sync(0);
  foreach (all[i]) sw_q_check_cmd(all[i], none);
  sw_q_check_port(0, $sformatf("after the scheduler round with AGE = %0d", age));
  model.predict_sched(age_order, cls, age, exp_order, exp_prom);
  foreach (sw_q_rx_order[0][i]) if (i > 0) got.push_back(sw_q_rx_order[0][i]);
  void'(sb.cmp_int(
      $sformatf(
          "AGE %0d: first command at the drive is the non-queued slot 0", age
      ),
      FA_TB_CMD_NONQ,
      sw_q_rx_order[0][0]
  ));
  void'(sb.cmp_int(
      $sformatf("AGE %0d: queued commands at the drive", age), exp_order.size(), got.size()
  ));
  foreach (exp_order[i]) begin
    if (i < got.size()) begin
      void'(sb.cmp_int(
          $sformatf(
              "AGE %0d: pick %0d (expected order %p, seen %p)", age, i, exp_order, got
          ),
          exp_order[i],
          got[i]
      ));
    end
    covq.sample_pick(cls[exp_order[i]], exp_prom[i]);
  end
  $display("[ncq_sched] AGE %0d: order at the PHY %p", age, got);
  sb_check();
endtask

task automatic test_ncq_sched();
  fa_tb_top.set_watchdog(3_000_000);
  sw_q_bring_up();
  ncq_sched_round(0, 0);
  ncq_sched_round(2, 1);
  ncq_sched_round(6, 2);
endtask
`FA_TB_TEST(ncq_sched)
