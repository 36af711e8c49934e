// Test qos_urgent: the urgent port's wait from request valid at the arbiter to AxVALID, at most
// QUR_TARGET core cycles, reads and writes (doc/testplan.rst, "Performance"; doc/axi.rst,
// "Targets"). Port QUR_PORT has PxQOS.URG = 1; the other seven load the memory, which runs at
// half throughput overall (at most one data beat every two cycles on R and W together, so
// that seven Gen3 streams exceed it): ports 2, 4, 6 with READ DMA EXT streams (AXI writes),
// 0, 1, 5, 7 with WRITE DMA EXT streams (AXI reads; four of them, as each reserves at most
// its 2 KB transmit FIFO, eight bursts, and phase 2 needs them to take every read ID they
// may). The urgent port runs WRITE DMA EXT and READ DMA EXT commands of 8 KB in turn (its
// command, PRD and FIS accesses are requests too).
// Phase 1: plain saturation. Phase 2: the memory holds back the B responses and R beats of
// every other port (hold windows), so that the others take every ID they may: the test waits
// until both pools are down to the URG_IDS reserved IDs, then runs the urgent commands again
// and releases the holds. Every request of the urgent port is timed by the bench probe
// (fa_tb_top axv_wait_q); the target holds for every sample; each phase and direction needs
// QUR_MIN_SAMPLES samples, and phase 2 needs that many taken while the others held every ID
// they may take. All commands are checked against the model; AxQOS on every burst.
localparam int unsigned QUR_PORT = 3;
localparam int unsigned QUR_TARGET = 64;
localparam int unsigned QUR_MIN_SAMPLES = 20;
localparam int unsigned QUR_CMD_FIS = 1;
localparam int unsigned QUR_PAIRS = 2;
localparam int unsigned QUR_OTHER_FIS = 14;

// Urgent commands: QUR_PAIRS of WRITE then READ DMA EXT.
task automatic qur_urgent_cmds(int unsigned base_lba);
  for (int unsigned i = 0; i < QUR_PAIRS; i++) begin
    qos_run(QUR_PORT, 1'b1, QUR_CMD_FIS, 64'(base_lba + 64 * i));
    qos_run(QUR_PORT, 1'b0, QUR_CMD_FIS, 64'(base_lba + 64 * i));
  end
endtask

function automatic bit qur_check(string phase, bit need_full);
  int unsigned n_full;
  int unsigned mx;
  for (int unsigned d = 0; d < 2; d++) begin
    n_full = 0;
    mx = 0;
    foreach (fa_tb_top.axv_wait_q[QUR_PORT][d][i]) begin
      if (fa_tb_top.axv_wait_q[QUR_PORT][d][i] > mx) mx = fa_tb_top.axv_wait_q[QUR_PORT][d][i];
      if (fa_tb_top.axv_full_q[QUR_PORT][d][i]) n_full++;
    end
    $display($sformatf(
                 {"qos_urgent: %s, %s: %0d requests, longest request-to-AxVALID wait %0d cycles ",
                  "(target %0d), %0d with the other ports holding every ID they may take"}, phase,
                   d ? "writes" : "reads", fa_tb_top.axv_wait_q[QUR_PORT][d].size(), mx,
                   QUR_TARGET, n_full));
    if (mx > QUR_TARGET) begin
      fail($sformatf(
           "%s: urgent %s waited %0d cycles for AxVALID (target %0d)",
           phase,
           d ? "write" : "read",
           mx,
           QUR_TARGET
           ));
      return 1'b0;
    end
    if (fa_tb_top.axv_wait_q[QUR_PORT][d].size() < QUR_MIN_SAMPLES ||
        (need_full && n_full < QUR_MIN_SAMPLES)) begin
      fail($sformatf(
           "%s: too few urgent %s samples (%0d, %0d with the IDs held)",
           phase,
           d ? "write" : "read",
           fa_tb_top.axv_wait_q[QUR_PORT][d].size(),
           n_full
           ));
      return 1'b0;
    end
    fa_tb_top.axv_wait_q[QUR_PORT][d].delete();
    fa_tb_top.axv_full_q[QUR_PORT][d].delete();
  end
  return 1'b1;
endfunction

task automatic test_qos_urgent();
  bit is_wr[NP];
  bit [NP-1:0] others;
  bit ok;
  int unsigned t;
  bit [31:0] v;
  int unsigned urg_rd;
  int unsigned urg_wr;
  fa_tb_top.set_watchdog(600_000);
  if (NP != 8) begin
    fail("qos_urgent runs at the eight-port storage-server top only");
    return;
  end
  sw_bring_up_all(1'b0);
  qos_env(QOS_HALF_OVERALL);
  reg_rd(int'(FA_REG_URG_IDS), v);
  urg_rd = v[4:0];
  urg_wr = v[12:8];
  others = '0;
  for (int unsigned p = 0; p < NP; p++) begin
    qos_set(p, qos_ctl(1, 2 + p, p == QUR_PORT, 1'b0, 0, 0), 16'h0, 16'h0);
    is_wr[p] = (p % 2 == 1) || p == 0;
    if (p != QUR_PORT) others[p] = 1'b1;
  end
  qos_windows();
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    if (pp == QUR_PORT) continue;
    fork
      qos_run(pp, is_wr[pp], QUR_OTHER_FIS, 64'(1000 + 100_000 * pp));
    join_none
  end
  qos_wait_started(others, is_wr, 32 * 1024, 200_000, ok);
  if (!ok) begin
    fail("the other ports did not reach their data phase");
    return;
  end
  // Phase 1: saturation.
  fa_tb_top.axv_log_en = 1'b1;
  qur_urgent_cmds(500);
  fa_tb_top.axv_log_en = 1'b0;
  if (!qur_check("saturation", 1'b0)) return;
  // Phase 2: the other ports hold every ID they may take.
  for (int unsigned p = 0; p < NP; p++) begin
    if (p == QUR_PORT) continue;
    fa_tb_top.u_mem.add_b_hold_window(sw_port_base(p), SW_PORT_SPAN);
    fa_tb_top.u_mem.add_r_hold_window(sw_port_base(p), SW_PORT_SPAN);
  end
  t = 0;
  while (!(fa_tb_top.u_dut.u_top.u_arb.u_rd.u_outst.free_cnt_i <= urg_rd &&
           fa_tb_top.u_dut.u_top.u_arb.u_wr.u_outst.free_cnt_i <= urg_wr)) begin
    @(posedge clk);
    t++;
    if (t > 100_000) begin
      fail($sformatf(
           "the other ports never took every ID they may (free %0d read, %0d write)",
           fa_tb_top.u_dut.u_top.u_arb.u_rd.u_outst.free_cnt_i,
           fa_tb_top.u_dut.u_top.u_arb.u_wr.u_outst.free_cnt_i
           ));
      return;
    end
  end
  $display("[qos_urgent] the other ports hold every ID they may take after %0d cycles", t);
  fa_tb_top.axv_log_en = 1'b1;
  qur_urgent_cmds(2000);
  fa_tb_top.axv_log_en = 1'b0;
  fa_tb_top.u_mem.clear_b_hold_windows();
  fa_tb_top.u_mem.clear_r_hold_windows();
  if (!qur_check("IDs held", 1'b1)) return;
  wait fork;
  sb_check();
  $display("[qos_urgent] %0d bursts checked for AxQOS", fa_tb_top.u_mem.u_mon.qos_checked);
endtask
`FA_TB_TEST(qos_urgent)
