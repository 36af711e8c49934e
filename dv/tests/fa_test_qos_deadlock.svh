// Test qos_deadlock: a port stalled with every ID it may take held does not stop the others,
// recovers when the stall ends, and a PxCMD.ST clear while stalled releases its IDs with no
// AXI transaction of it left open (requirements: check the slot scheduler and the arbiter
// together for deadlock when all IDs are held by a stalled port; doc/axi.rst, "Freedom from
// deadlock"; doc/testplan.rst). Memory: 200-cycle latency, full throughput, so that every
// port runs at its link rate. Every port has PxQOS.RDCAP = WRCAP = QDL_CAP (a port can hold
// no more); even ports run READ DMA EXT streams, odd ports WRITE DMA EXT streams.
// Stalls, for QDL_PHASE cycles:
//   port QDL_PORT_B (READ DMA EXT): the memory holds back the B responses of its writes, so
//   it takes its QDL_CAP write IDs and keeps them (checked every cycle of the stall);
//   port QDL_PORT_D (WRITE DMA EXT): its drive sends HOLDp in the middle of a Data FIS and
//   keeps it (stops taking data mid-frame).
// Checks: every other port moves at least QDL_KEEP_PCT percent of the bytes it moved in the
// QDL_PHASE cycles before the stall; the grant-bound probe (every eligible request granted
// within its bound) runs all along; after the stall ends, every command completes and matches
// the model. Then port QDL_PORT_B starts another READ DMA EXT, its B responses are held
// again until it holds QDL_CAP IDs, and PxCMD.ST is cleared: PxCMD.CR must stay 1 while its
// IDs are held (the stop drains granted bursts), the holds are released QDL_STOP_HOLD cycles
// later, and in the cycle CR falls the port holds no read or write ID and no AXI transaction
// in its memory area is open. Recovery: COMRESET (its drive is still in the command), start,
// and a WRITE/READ DMA EXT pair reads back. The other ports go on streaming throughout.
localparam int unsigned QDL_PORT_B = 2;
localparam int unsigned QDL_PORT_D = 5;
localparam int unsigned QDL_CAP = 6;
localparam int unsigned QDL_PHASE = 30_000;
localparam int unsigned QDL_KEEP_PCT = 95;
localparam int unsigned QDL_STOP_HOLD = 5_000;
localparam int unsigned QDL_FIS = 16;

function automatic int unsigned qdl_held(int unsigned p, bit is_write);
  return is_write ? 32'(fa_tb_top.u_dut.u_top.u_arb.u_wr.u_outst.held_q[p]) :
      32'(fa_tb_top.u_dut.u_top.u_arb.u_rd.u_outst.held_q[p]);
endfunction

function automatic longint unsigned qdl_bytes(int unsigned p);
  return qos_rd_bytes(p) + qos_wr_bytes(p);
endfunction

task automatic test_qos_deadlock();
  bit ok;
  bit is_wr[NP];
  bit [NP-1:0] all_mask;
  longint unsigned b0[NP];
  longint unsigned b1[NP];
  longint unsigned b2[NP];
  int unsigned t;
  int unsigned waited;
  bit cap_kept;
  fa_tb_cmd c;
  fa_drive_link lk;
  string why;
  fa_tb_top.set_watchdog(600_000);
  if (NP != 8) begin
    fail("qos_deadlock runs at the eight-port storage-server top only");
    return;
  end
  sw_bring_up_all(1'b0);
  qos_env(0);
  for (int unsigned p = 0; p < NP; p++) begin
    qos_set(p, qos_ctl(1, p + 4, 1'b0, 1'b0, QDL_CAP, QDL_CAP), 16'h0, 16'h0);
    is_wr[p] = (p % 2 == 1);
  end
  qos_windows();
  fa_tb_top.grant_bound = 256;
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    fork
      qos_run(pp, is_wr[pp], QDL_FIS, 64'(1000 + 100_000 * pp));
    join_none
  end
  all_mask = '1;
  qos_wait_started(all_mask, is_wr, 16 * 1024, 200_000, ok);
  if (!ok) begin
    fail("not every port reached its data phase");
    return;
  end
  // Before the stall.
  for (int unsigned p = 0; p < NP; p++) b0[p] = qdl_bytes(p);
  wait_cycles(QDL_PHASE);
  for (int unsigned p = 0; p < NP; p++) b1[p] = qdl_bytes(p);
  // Stall.
  lk = fa_tb_top.link_h[QDL_PORT_D];
  fa_tb_top.u_mem.add_b_hold_window(sw_port_base(QDL_PORT_B), SW_PORT_SPAN);
  lk.rx_hold_len = 10 * QDL_PHASE;
  lk.rx_hold_every = 700;
  t = 0;
  while (qdl_held(
      QDL_PORT_B, 1'b1
  ) != QDL_CAP || lk.own_hold_rem == 0) begin
    @(posedge clk);
    t++;
    if (t > 20_000) begin
      fail($sformatf(
           "stall not reached: port %0d holds %0d write IDs, drive %0d hold %0d",
           QDL_PORT_B,
           qdl_held(
               QDL_PORT_B, 1'b1
           ),
           QDL_PORT_D,
           lk.own_hold_rem
           ));
      return;
    end
  end
  lk.rx_hold_every = 0;
  for (int unsigned p = 0; p < NP; p++) b1[p] = qdl_bytes(p);
  cap_kept = 1'b1;
  for (int unsigned i = 0; i < QDL_PHASE; i++) begin
    @(posedge clk);
    if (qdl_held(QDL_PORT_B, 1'b1) != QDL_CAP) cap_kept = 1'b0;
  end
  for (int unsigned p = 0; p < NP; p++) b2[p] = qdl_bytes(p);
  // End of the stall.
  fa_tb_top.u_mem.clear_b_hold_windows();
  if (lk.own_hold_rem > 1) lk.own_hold_rem = 1;
  why = "";
  if (!cap_kept) why = $sformatf("port %0d did not keep its %0d write IDs", QDL_PORT_B, QDL_CAP);
  for (int unsigned p = 0; p < NP; p++) begin
    longint unsigned n_pre;
    longint unsigned n_dur;
    n_pre = b1[p] - b0[p];
    n_dur = b2[p] - b1[p];
    $display("[qos_deadlock] port %0d: %0d bytes in %0d cycles before the stall, %0d during it%s",
             p, n_pre, QDL_PHASE, n_dur, (p == QDL_PORT_B || p == QDL_PORT_D) ? " (stalled)" : "");
    if (p == QDL_PORT_B || p == QDL_PORT_D) continue;
    if (100 * n_dur < QDL_KEEP_PCT * n_pre && why == "") begin
      why = $sformatf("port %0d moved %0d bytes during the stall, %0d before", p, n_dur, n_pre);
    end
  end
  if (b2[QDL_PORT_B] - b1[QDL_PORT_B] > longint'(QDL_CAP) * 256 && why == "") begin
    why =
        $sformatf("stalled port %0d moved %0d bytes", QDL_PORT_B, b2[QDL_PORT_B] - b1[QDL_PORT_B]);
  end
  if (why != "") begin
    fail(why);
    return;
  end
  $display(
      $sformatf(
          {"qos_deadlock: the other ports kept at least %0d%% of their rate while port %0d held ",
           "its %0d write IDs and drive %0d held HOLDp"}, QDL_KEEP_PCT, QDL_PORT_B, QDL_CAP,
            QDL_PORT_D));
  // Recovery: every command completes (qos_run checks each against the model).
  wait fork;
  sb_check();
  // Stop while stalled.
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    if (pp == QDL_PORT_B) continue;
    fork
      qos_run(pp, is_wr[pp], 4, 64'(50_000 + 100_000 * pp));
    join_none
  end
  sw_alloc_reset(QDL_PORT_B);
  c = qos_cmd(QDL_PORT_B, 1, 1'b0, 64'(70_000 + 100_000 * QDL_PORT_B), 8);
  sw_prepare(c);
  sw_build(c);
  b0[QDL_PORT_B] = qos_wr_bytes(QDL_PORT_B);
  sw_issue(QDL_PORT_B, 32'(1) << c.slot);
  t = 0;
  while (qos_wr_bytes(
      QDL_PORT_B
  ) < b0[QDL_PORT_B] + 8 * 1024) begin
    @(posedge clk);
    t++;
    if (t > 100_000) begin
      fail("the stalled port's second read did not start");
      return;
    end
  end
  fa_tb_top.u_mem.add_b_hold_window(sw_port_base(QDL_PORT_B), SW_PORT_SPAN);
  t = 0;
  while (qdl_held(
      QDL_PORT_B, 1'b1
  ) != QDL_CAP) begin
    @(posedge clk);
    t++;
    if (t > 20_000) begin
      fail("the stalled port did not take its write IDs before the stop");
      return;
    end
  end
  fork
    begin
      bit [31:0] v;
      wait_cycles(QDL_STOP_HOLD);
      port_rd(QDL_PORT_B, FA_PREG_CMD, v);
      void'(sb.cmp_int("PxCMD.CR while the stopped port's IDs are held", 1, v[SW_PXCMD_CR]));
      fa_tb_top.u_mem.clear_b_hold_windows();
    end
    begin
      int unsigned n_open;
      int unsigned h_rd;
      int unsigned h_wr;
      while (!fa_tb_top.prb_cr[QDL_PORT_B]) @(posedge clk);
      while (fa_tb_top.prb_cr[QDL_PORT_B]) @(posedge clk);
      n_open = fa_tb_top.u_mem.u_mon.open_in_range(sw_port_base(QDL_PORT_B), SW_PORT_SPAN);
      h_rd   = qdl_held(QDL_PORT_B, 1'b0);
      h_wr   = qdl_held(QDL_PORT_B, 1'b1);
      $display(
          $sformatf(
              {"[qos_deadlock] port %0d: PxCMD.CR fell with %0d transactions open, %0d read and ",
               "%0d write IDs held"}, QDL_PORT_B, n_open, h_rd, h_wr));
      void'(sb.cmp_int("AXI transactions of the stopped port open when CR fell", 0, n_open));
      void'(sb.cmp_int("read IDs of the stopped port when CR fell", 0, h_rd));
      void'(sb.cmp_int("write IDs of the stopped port when CR fell", 0, h_wr));
    end
    sw_port_stop(QDL_PORT_B, 50_000, waited);
  join
  $display($sformatf(
               {"qos_deadlock: PxCMD.ST cleared with %0d write IDs held; CR fell %0d cycles later ",
                "with every ID released"}, QDL_CAP, waited));
  foreach (c.prds[i]) model.mem_forget(c.prds[i].addr, c.prds[i].bytes);
  sb_check();
  sw_recover_reset(QDL_PORT_B);
  sw_write_read_check(QDL_PORT_B, 2, 64'(90_000 + 100_000 * QDL_PORT_B), 16);
  wait fork;
  sb_check();
endtask
`FA_TB_TEST(qos_deadlock)
