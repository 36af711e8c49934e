// Test qos_bucket: a rate-limited port gets its programmed rate within QTB_TARGET_PCT percent
// (relative), alone and while the other ports saturate (doc/testplan.rst, "Performance";
// doc/axi.rst, "Token buckets"). QOS_TICK = QTB_TICK cycles; port QTB_PORT has PxQOS.TBE = 1,
// PxTB.RATE = QTB_RATE tokens of 16 bytes per tick and PxTB.DEPTH = QTB_DEPTH tokens: a rate
// of QTB_RATE x 16 / QTB_TICK bytes per cycle, below its Gen3 link rate and below its
// weighted share under saturation. Memory at half throughput per channel.
// Phase 1: the port alone runs a READ DMA EXT stream. Phase 2: the seven others run READ DMA
// EXT streams (AXI writes, more than the memory takes) and the port another one. In each
// phase, after a warm-up, the port's granted bytes in both directions (the bucket is shared
// by reads and writes; a burst costs (AxLEN + 1) x 16 bytes) over QTB_WINDOW cycles, divided
// by the window, must be within the target of the programmed rate, and the port must still
// be in its command at the end of the window. Commands are checked against the model.
localparam int unsigned QTB_PORT = 5;
localparam int unsigned QTB_TICK = 64;
localparam int unsigned QTB_RATE = 2;
localparam int unsigned QTB_DEPTH = 16;
localparam int unsigned QTB_WINDOW = 48_000;
localparam int unsigned QTB_TARGET_PCT = 5;
localparam int unsigned QTB_FIS = 5;
localparam int unsigned QTB_OTHER_FIS = 14;

// Measures the rate of QTB_PORT over QTB_WINDOW cycles once its command (which started with
// base bytes written) has moved 8 KB.
task automatic qtb_measure(string phase, longint unsigned base, output bit ok);
  longint unsigned b0;
  longint unsigned b1;
  longint unsigned t0;
  real rate;
  real target;
  real dev;
  int unsigned t;
  ok = 1'b0;
  t  = 0;
  while (qos_wr_bytes(
      QTB_PORT
  ) < base + 8 * 1024) begin
    @(posedge clk);
    t++;
    if (t > 100_000) begin
      fail($sformatf("%s: the rate-limited port did not start", phase));
      return;
    end
  end
  b0 = qos_rd_bytes(QTB_PORT) + qos_wr_bytes(QTB_PORT);
  t0 = fa_tb_top.cyc;
  wait_cycles(QTB_WINDOW);
  b1 = qos_rd_bytes(QTB_PORT) + qos_wr_bytes(QTB_PORT);
  rate = real'(b1 - b0) / real'(fa_tb_top.cyc - t0);
  target = real'(QTB_RATE * QOS_TOKEN_BYTES) / real'(QTB_TICK);
  dev = 100.0 * (rate - target) / target;
  $display($sformatf(
               {"qos_bucket: %s: port %0d %.4f B/cycle over %0d cycles, programmed %.4f (%.2f%%, ",
                "target %0d%%)"}, phase, QTB_PORT, rate, fa_tb_top.cyc - t0, target, dev,
                 QTB_TARGET_PCT));
  if ((dev < 0.0 ? -dev : dev) > real'(QTB_TARGET_PCT)) begin
    fail($sformatf("%s: rate-limited port at %.2f%% of its programmed rate", phase, dev));
    return;
  end
  if (qos_wr_bytes(QTB_PORT) >= base + longint'(QTB_FIS) * QOS_FIS_BYTES) begin
    fail($sformatf("%s: the rate-limited port ended its command inside the window", phase));
    return;
  end
  ok = 1'b1;
endtask

task automatic test_qos_bucket();
  bit ok;
  bit is_wr[NP];
  bit [NP-1:0] others;
  fa_tb_top.set_watchdog(600_000);
  if (NP != 8) begin
    fail("qos_bucket runs at the eight-port storage-server top only");
    return;
  end
  sw_bring_up_all(1'b0);
  qos_env(QOS_HALF_PER_CHANNEL);
  reg_wr(int'(FA_REG_QOS_TICK), QTB_TICK);
  others = '0;
  for (int unsigned p = 0; p < NP; p++) begin
    qos_set(p, qos_ctl(1, p, 1'b0, p == QTB_PORT, 0, 0), (p == QTB_PORT) ? 16'(QTB_RATE) : 16'h0,
            (p == QTB_PORT) ? 16'(QTB_DEPTH) : 16'h0);
    is_wr[p] = 1'b0;
    if (p != QTB_PORT) others[p] = 1'b1;
  end
  qos_windows();
  // Phase 1: alone.
  fork
    qos_run(QTB_PORT, 1'b0, QTB_FIS, 64'(1000));
  join_none
  qtb_measure("alone", 0, ok);
  if (!ok) return;
  wait fork;
  sb_check();
  // Phase 2: with the other ports saturating.
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    if (pp == QTB_PORT) continue;
    fork
      qos_run(pp, 1'b0, QTB_OTHER_FIS, 64'(1000 + 100_000 * pp));
    join_none
  end
  qos_wait_started(others, is_wr, 16 * 1024, 200_000, ok);
  if (!ok) begin
    fail("the other ports did not reach their data phase");
    return;
  end
  begin
    longint unsigned base;
    base = qos_wr_bytes(QTB_PORT);
    fork
      qos_run(QTB_PORT, 1'b0, QTB_FIS, 64'(3000));
    join_none
    qtb_measure("with the others saturating", base, ok);
  end
  if (!ok) return;
  wait fork;
  sb_check();
endtask
`FA_TB_TEST(qos_bucket)
