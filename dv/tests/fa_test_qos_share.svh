// Test qos_share: byte shares of the eight ports under saturation with the AXI memory at half
// throughput (doc/testplan.rst, "Performance"; doc/axi.rst, "Pick"). Every port streams one
// command of many 8 KB Data FISes (fa_test_qos_lib.svh); ports have the weights of
// +qos_weights=w0,...,w7 and AxQOS 1 + p. +qos_dir selects the streams:
//   rd   every port READ DMA EXT (data as AXI writes), memory half mode per channel;
//   wr   every port WRITE DMA EXT (data as AXI reads), memory half mode per channel;
//   mix  even ports READ, odd ports WRITE DMA EXT, memory half mode overall (at most one
//        data beat every two cycles on both channels together), so that both directions
//        saturate; each direction is a group of its own, as the arbiter arbitrates them
//        separately.
// Window: from the time every port has moved QSH_WARMUP_BYTES until QSH_WINDOW cycles later
// or until some port is within QSH_TAIL_BYTES of the end of its command. Measured: each
// port's granted bytes in its data direction over the window (AXI monitor byte windows).
// Reference (independent of the design): the weighted max-min fair shares of each group's
// measured total, each port capped at its measured link demand. For READ DMA EXT streams the
// link demand is the ideal-host payload rate of the port's own drive over the Data FISes that
// lie inside the window (rtp_ideal, fa_test_read_tput.svh); for WRITE DMA EXT streams, where
// the drive model keeps no receive records, the cap is the raw Gen3 payload rate (4 bytes per
// slot at the pins' slot period) and the weights are chosen so that no share comes near it.
// Target: every port's share within 5% (relative) of its reference. The window must hold at
// least QSH_MIN_BURSTS bursts per port, every port must still be in its command at its end,
// and +qos_uncapped=1 (set where no port should reach its link rate) fails when the
// reference caps any port. Every burst's AxQOS is checked; the grant-bound probe runs with
// a bound from the weights. Commands are checked against the model at the end.
localparam int unsigned QSH_TARGET_PCT = 5;
localparam longint unsigned QSH_WARMUP_BYTES = 16 * 1024;
localparam longint unsigned QSH_TAIL_BYTES = 3 * QOS_FIS_BYTES;
localparam int unsigned QSH_WINDOW = 120_000;
localparam int unsigned QSH_MIN_BURSTS = 200;
// Rough rates used only to size the commands so that every port is still busy at the end of
// the window: memory data bytes per cycle per direction, and a port's link rate.
localparam real QSH_SIZE_BUS = 8.0;
localparam real QSH_SIZE_LINK = 1.2;

task automatic test_qos_share();
  int unsigned wt[NP];
  string s;
  string dir;
  bit uncapped;
  bit is_wr[NP];
  bit member[NP];
  real w[NP];
  real cap[NP];
  real e[NP];
  real size_e[NP];
  int unsigned n_fis[NP];
  int unsigned first_frame[NP];
  longint unsigned b0[NP];
  longint unsigned b1[NP];
  longint unsigned t0;
  longint unsigned t1;
  longint unsigned bound;
  real total[2];
  real worst;
  int unsigned worst_p;
  bit ok;
  bit busy;
  string why;
  fa_tb_top.set_watchdog(600_000);
  if (!$value$plusargs("qos_weights=%s", s) || !qos_parse_list(s, wt)) begin
    fail("+qos_weights=w0,...,w7 missing or malformed");
    return;
  end
  if (!$value$plusargs("qos_dir=%s", dir)) dir = "rd";
  if (dir != "rd" && dir != "wr" && dir != "mix") begin
    fail({"+qos_dir must be rd, wr or mix, not ", dir});
    return;
  end
  uncapped = $test$plusargs("qos_uncapped");
  if (NP != 8) begin
    fail("qos_share runs at the eight-port storage-server top only");
    return;
  end
  sw_bring_up_all(1'b0);
  qos_env((dir == "mix") ? QOS_HALF_OVERALL : QOS_HALF_PER_CHANNEL);
  bound = 0;
  for (int unsigned p = 0; p < NP; p++) begin
    qos_set(p, qos_ctl(wt[p], 1 + p, 1'b0, 1'b0, 0, 0), 16'h0, 16'h0);
    is_wr[p] = (dir == "wr") || (dir == "mix" && p % 2 == 1);
    w[p] = real'(wt[p]);
    bound += longint'(wt[p]) + 2;
  end
  qos_windows();
  // Grant bound: a DWRR round is at most every port's quantum (weight x 256 bytes, one burst
  // each) plus one overdrawn burst, one replenish cycle and one pick; a grant every second
  // cycle at worst (address register), and the memory's address channels never stall.
  fa_tb_top.grant_bound = 4 * bound + 64;
  // Command sizes from the reference with rough rates.
  for (int unsigned g = 0; g < 2; g++) begin
    for (int unsigned p = 0; p < NP; p++) begin
      member[p] = (is_wr[p] == (g == 1));
      cap[p] = QSH_SIZE_LINK;
    end
    qos_maxmin(w, cap, member, (dir == "mix") ? QSH_SIZE_BUS / 2.0 : QSH_SIZE_BUS, e);
    for (int unsigned p = 0; p < NP; p++) if (member[p]) size_e[p] = e[p];
  end
  for (int unsigned p = 0; p < NP; p++) begin
    n_fis[p] = 3 + int'(size_e[p] * 1.15 * real'(QSH_WINDOW + 30_000) / real'(QOS_FIS_BYTES));
    fa_tb_top.link_h[p].data_tx_log.delete();
    fa_tb_top.link_h[p].data_tx_log_en = !is_wr[p];
    first_frame[p] = fa_tb_top.rx_frame_q[p].size();
  end
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    fork
      qos_run(pp, is_wr[pp], n_fis[pp], 64'(1000 + 100_000 * pp));
    join_none
  end
  // Window.
  begin
    bit [NP-1:0] all_mask;
    all_mask = '1;
    qos_wait_started(all_mask, is_wr, QSH_WARMUP_BYTES, 200_000, ok);
  end
  if (!ok) begin
    fail("not every port reached its data phase");
    return;
  end
  t0 = fa_tb_top.cyc;
  for (int unsigned p = 0; p < NP; p++) b0[p] = qos_data_bytes(p, is_wr[p]);
  busy = 1'b1;
  while (fa_tb_top.cyc - t0 < QSH_WINDOW && busy) begin
    @(posedge clk);
    for (int unsigned p = 0; p < NP; p++) begin
      if (qos_data_bytes(p, is_wr[p]) + QSH_TAIL_BYTES >= longint'(n_fis[p]) * QOS_FIS_BYTES) begin
        busy = 1'b0;
      end
    end
  end
  t1 = fa_tb_top.cyc;
  for (int unsigned p = 0; p < NP; p++) b1[p] = qos_data_bytes(p, is_wr[p]);
  $display("[qos_share] %s, weights %s: window of %0d cycles from cycle %0d", dir, s, t1 - t0, t0);
  wait fork;
  sb_check();
  // Link demand per port over the window.
  for (int unsigned p = 0; p < NP; p++) begin
    longint unsigned bytes;
    longint unsigned span;
    longint unsigned waited;
    longint unsigned wcyc;
    real cps;
    int unsigned k0;
    int unsigned k1;
    int unsigned fr[$];
    fa_tb_top.link_h[p].data_tx_log_en = 1'b0;
    if (is_wr[p]) begin
      // Raw Gen3 payload rate: 4 bytes per slot; 150 MHz slots at 500 MHz core cycles.
      cap[p] = 4.0 * 150.0 / 500.0 * real'(t1 - t0);
      continue;
    end
    for (int unsigned i = first_frame[p]; i < fa_tb_top.rx_frame_q[p].size(); i++) begin
      if (fa_tb_top.rx_frame_q[p][i].fis_type == fa_drive_pkg::FIS_DATA) fr.push_back(i);
    end
    k0 = fr.size();
    k1 = 0;
    foreach (fr[k]) begin
      if (fa_tb_top.rx_frame_q[p][fr[k]].first_cyc >= t0 && k < k0) k0 = k;
      if (fa_tb_top.rx_frame_q[p][fr[k]].last_cyc <= t1) k1 = k;
    end
    if (k0 >= fr.size() || k1 <= k0) begin
      fail($sformatf("port %0d: fewer than two Data FISes inside the window", p));
      return;
    end
    if (!rtp_ideal(p, first_frame[p], k0, k1, bytes, span, waited, cps, wcyc)) return;
    cap[p] = real'(bytes) / (real'(span - waited) * cps) * real'(t1 - t0);
  end
  // Reference and check per group.
  why = "";
  for (int unsigned g = 0; g < 2; g++) begin
    total[g] = 0.0;
    for (int unsigned p = 0; p < NP; p++) begin
      member[p] = (is_wr[p] == (g == 1));
      if (member[p]) total[g] += real'(b1[p] - b0[p]);
    end
    if (total[g] == 0.0) continue;
    qos_maxmin(w, cap, member, total[g], e);
    worst   = 0.0;
    worst_p = 0;
    for (int unsigned p = 0; p < NP; p++) begin
      real got;
      real dev;
      if (!member[p]) continue;
      got = real'(b1[p] - b0[p]);
      dev = (e[p] > 0.0) ? 100.0 * (got - e[p]) / e[p] : 100.0;
      $display($sformatf({"[qos_share] port %0d (%s, weight %0d): %0d bytes, %.2f%% of the group; ",
                          "reference %.2f%% (link demand %.3f B/cycle%s); deviation %.2f%%"}, p,
                           is_wr[p] ? "WRITE DMA" : "READ DMA", wt[p], b1[p] - b0[p],
                           100.0 * got / total[g], 100.0 * e[p] / total[g], cap[p] / real'(t1 - t0),
                           (e[p] >= cap[p] * 0.999) ? ", capped" : "", dev));
      if ((dev < 0.0 ? -dev : dev) > (worst < 0.0 ? -worst : worst)) begin
        worst   = dev;
        worst_p = p;
      end
      if ((b1[p] - b0[p]) / 256 < QSH_MIN_BURSTS && why == "") begin
        why = $sformatf("port %0d: only %0d bursts in the window", p, (b1[p] - b0[p]) / 256);
      end
      if (uncapped && e[p] >= cap[p] * 0.999 && why == "") begin
        why = $sformatf("port %0d reaches its link demand in this weight set", p);
      end
    end
    $display(
        "qos_share: %s %s, worst deviation from the fair share %.2f%% (port %0d, target %0d%%)",
        dir, g ? "AXI reads" : "AXI writes", worst, worst_p, QSH_TARGET_PCT);
    if ((worst < 0.0 ? -worst : worst) > real'(QSH_TARGET_PCT) && why == "") begin
      why = $sformatf(
          "port %0d share deviates %.2f%% from its reference (target %0d%%)",
          worst_p,
          worst,
          QSH_TARGET_PCT
      );
    end
  end
  if (!busy && t1 - t0 < QSH_WINDOW / 2 && why == "") begin
    why = $sformatf("a port neared the end of its command after %0d cycles of the window", t1 - t0);
  end
  $display(
      "[qos_share] %0d bursts checked for AxQOS; longest eligible wait for a grant: %0d cycles",
      fa_tb_top.u_mem.u_mon.qos_checked, qsh_max_wait());
  if (why != "") fail(why);
endtask

function automatic longint unsigned qsh_max_wait();
  longint unsigned m;
  m = 0;
  for (int unsigned p = 0; p < NP; p++) begin
    for (int unsigned d = 0; d < 2; d++) begin
      if (fa_tb_top.grant_wait_max[p][d] > m) m = fa_tb_top.grant_wait_max[p][d];
    end
  end
  return m;
endfunction
`FA_TB_TEST(qos_share)
