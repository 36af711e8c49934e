// Test ncq_coll: a hardware clear of PxSACT or PxCI colliding with a software write of the
// same register, swept over the cycles around the clear (Serial ATA AHCI 1.3.1, sections
// 3.3.13 and 3.3.14; doc/xport.rst, "PxCI, PxSACT, PxSNTF and the collision rule": the software
// write wins bit by bit, a bit hardware cleared is never lost or set again). Three kinds:
//   0: the SDB that completes slot a clears PxSACT[a] while software writes PxSACT[b];
//   1: the same SDB while software writes PxCI[b] (PxSACT[b] written before);
//   2: the D2H Register FIS that releases slot a clears PxCI[a] while software writes
//      PxCI[b] (PxSACT[b] written before).
// The drive holds the FIS until the test lets it go (collision knob); the first round of
// each kind measures the core cycles from the release to the hardware clear (probe of the
// register unit) and from the start of a register write to its effect; the following rounds
// start the write so that it lands k cycles from the clear, k over -R..R (R = 6, 3 in
// boot-drive), and record the offset actually seen (cover point). Each round: slot a clears
// and does not read 1 again, slot b reads 1 from the write on, and the model checks the
// registers, FIS region, interrupt and slot a's command. Configuration: both; seed: data.
int unsigned coll_fall_cyc;
int unsigned coll_rise_cyc;
int unsigned coll_again;
bit coll_watch;

task automatic coll_monitor(int unsigned kind, int unsigned a, int unsigned b);
  bit [31:0] clr_q;
  bit [31:0] set_q;
  bit fell;
  coll_fall_cyc = 0;
  coll_rise_cyc = 0;
  coll_again = 0;
  fell = 1'b0;
  clr_q = (kind == 2) ? fa_tb_top.prb_ci[0] : fa_tb_top.prb_sact[0];
  set_q = (kind == 0) ? fa_tb_top.prb_sact[0] : fa_tb_top.prb_ci[0];
  while (coll_watch) begin
    bit [31:0] clr_v;
    bit [31:0] set_v;
    @(posedge clk);
    clr_v = (kind == 2) ? fa_tb_top.prb_ci[0] : fa_tb_top.prb_sact[0];
    set_v = (kind == 0) ? fa_tb_top.prb_sact[0] : fa_tb_top.prb_ci[0];
    if (clr_q[a] && !clr_v[a] && !fell) begin
      fell = 1'b1;
      coll_fall_cyc = int'(fa_tb_top.cyc);
    end else if (fell && !clr_q[a] && clr_v[a]) begin
      coll_again++;
    end
    if (!set_q[b] && set_v[b] && coll_rise_cyc == 0) coll_rise_cyc = int'(fa_tb_top.cyc);
    clr_q = clr_v;
    set_q = set_v;
  end
endtask

task automatic coll_wait_hold(int unsigned kind, int unsigned timeout, string what);
  int unsigned t;
  t = 0;
  while (!((kind == 2) ? sw_q_rel_waiting[0] : sw_q_sdb_waiting[0]) && t < timeout) begin
    @(posedge clk);
    t++;
  end
  if (t >= timeout) fail($sformatf("collision kind %0d: the drive never held %s", kind, what));
endtask

task automatic coll_kind(int unsigned kind, int unsigned range);
  fa_tb_qcmd a_c;
  fa_tb_qcmd b_c;
  fa_tb_qcmd q[$];
  bit [7:0] none[$];
  int lat_clr;
  int lat_wr;
  int t0;
  int start;
  int ofs;
  int unsigned rounds;
  rounds = 2 * range + 3;
  sw_alloc_reset(0);
  if (kind == 2) sw_q_rel_hold[0] = 1'b1;
  else sw_q_sdb_hold[0] = 1'b1;
  a_c = sw_q_new(0, 0, FA_TB_Q_NCQ, 1'b0, 64'(70_000 + 100 * kind), 1);
  sw_q_layout(a_c, '{0}, int'(kind));
  q.push_back(a_c);
  sw_q_clear_records(0);
  sw_q_issue(0, q);
  coll_wait_hold(kind, 100_000, "the first FIS");
  for (int unsigned r = 1; r < rounds; r++) begin
    b_c = sw_q_new(0, r % NS, FA_TB_Q_NCQ, 1'b0, 64'(70_000 + 100 * kind + r), 1);
    sw_q_layout(b_c, '{0}, int'(r + kind));
    sw_q_build(b_c);
    if (kind != 0) port_wr(0, FA_PREG_SACT, 32'(1) << b_c.slot);
    wait_cycles(50);
    coll_watch = 1'b1;
    fork
      coll_monitor(kind, a_c.slot, b_c.slot);
    join_none
    t0 = int'(fa_tb_top.cyc);
    if (kind == 2) sw_q_rel_hold[0] = 1'b0;
    else sw_q_sdb_hold[0] = 1'b0;
    // The drive takes the release; hold the next FIS of this kind (slot b's) again.
    fork
      begin
        if (kind == 2) begin
          wait (!sw_q_rel_waiting[0]);
          sw_q_rel_hold[0] = 1'b1;
        end else begin
          wait (!sw_q_sdb_waiting[0]);
          sw_q_sdb_hold[0] = 1'b1;
        end
      end
    join_none
    if (r == 1) start = t0;
    else start = t0 + lat_clr - lat_wr + (int'(r) - 2 - int'(range));
    while (int'(fa_tb_top.cyc) < start) @(posedge clk);
    if (kind == 0) port_wr(0, FA_PREG_SACT, 32'(1) << b_c.slot);
    else port_wr(0, FA_PREG_CI, 32'(1) << b_c.slot);
    if (kind == 0) port_wr(0, FA_PREG_CI, 32'(1) << b_c.slot);
    coll_wait_hold(kind, 200_000, "slot b's FIS");
    wait_cycles(20);
    coll_watch = 1'b0;
    wait_cycles(2);
    if (r == 1) begin
      lat_clr = int'(coll_fall_cyc) - t0;
      lat_wr  = int'(coll_rise_cyc) - t0;
      $display("[ncq_coll] kind %0d: release to clear %0d cycles, write to effect %0d", kind,
               lat_clr, lat_wr);
    end
    ofs = int'(coll_rise_cyc) - int'(coll_fall_cyc);
    void'(sb.cmp_int(
        $sformatf("kind %0d round %0d: slot %0d cleared", kind, r, a_c.slot), 1, coll_fall_cyc != 0
    ));
    void'(sb.cmp_int(
        $sformatf(
            "kind %0d round %0d: slot %0d set by the write", kind, r, b_c.slot
        ),
        1,
        coll_rise_cyc != 0
    ));
    void'(sb.cmp_int(
        $sformatf(
            "kind %0d round %0d: slot %0d set again after its clear", kind, r, a_c.slot
        ),
        0,
        coll_again
    ));
    if (r > 1) covq.sample_collision(ofs, kind);
    $display("[ncq_coll] kind %0d round %0d: write effect %0d cycles from the clear", kind, r, ofs);
    sw_q_sync(0);
    sw_q_check_cmd(a_c, none);
    sw_q_check_port(0, $sformatf("after collision kind %0d round %0d", kind, r));
    a_c = b_c;
  end
  // Let the last slot finish.
  sw_q_rel_hold[0] = 1'b0;
  sw_q_sdb_hold[0] = 1'b0;
  sw_q_wait(0, '1, 200_000);
  sw_q_sync(0);
  sw_q_check_port(0, $sformatf("after collision kind %0d", kind));
endtask

task automatic test_ncq_coll();
  int unsigned range;
  fa_tb_top.set_watchdog(3_000_000);
  sw_q_bring_up();
  range = (NS >= 16) ? 6 : 3;
  for (int unsigned k = 0; k < 3; k++) coll_kind(k, range);
  sb_check();
endtask
`FA_TB_TEST(ncq_coll)
