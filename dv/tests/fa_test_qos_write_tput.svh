// Test qos_write_tput: the eight-port write-stream figure (reported, not a target; README).
// Every port at once runs one WRITE DMA EXT of QWT_FIS_COUNT Data FISes of 8 KB (memory to
// drive: AXI reads) at a fixed 200-cycle memory latency and full throughput. Per port: the
// payload dwords its drive stores (media.writes, which grows as each Data FIS is taken) from
// the end of the first Data FIS to the end of the last, over those core cycles; printed with
// its ratio to the raw Gen3 payload rate (4 bytes per 150 MHz slot, 1.2 bytes per core
// cycle). Every command is checked against the model (media contents, FIS region, PxCI,
// PxIS, interrupt), and the measured windows of all ports must overlap.
localparam int unsigned QWT_FIS_COUNT = 7;
localparam real QWT_RAW_BPC = 4.0 * 150.0 / 500.0;

longint unsigned qwt_t0[NP];
longint unsigned qwt_t1[NP];
longint unsigned qwt_d0[NP];
longint unsigned qwt_d1[NP];

task automatic test_qos_write_tput();
  longint unsigned base[NP];
  longint unsigned ov_lo;
  longint unsigned ov_hi;
  bit [NP-1:0] seen0;
  bit [NP-1:0] seen1;
  int unsigned t;
  fa_tb_top.set_watchdog(400_000);
  sw_bring_up_all(1'b0);
  qos_env(0);
  for (int unsigned p = 0; p < NP; p++) base[p] = fa_tb_top.media_h[p].writes;
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    fork
      qos_run(pp, 1'b1, QWT_FIS_COUNT, 64'(1000 + 100_000 * pp));
    join_none
  end
  seen0 = '0;
  seen1 = '0;
  t = 0;
  while (seen1 != '1 && t < 300_000) begin
    @(posedge clk);
    t++;
    for (int unsigned p = 0; p < NP; p++) begin
      longint unsigned dw;
      dw = fa_tb_top.media_h[p].writes - base[p];
      if (!seen0[p] && dw >= QOS_FIS_BYTES / 4) begin
        seen0[p]  = 1'b1;
        qwt_t0[p] = fa_tb_top.cyc;
        qwt_d0[p] = dw;
      end
      if (!seen1[p] && dw >= QWT_FIS_COUNT * QOS_FIS_BYTES / 4) begin
        seen1[p]  = 1'b1;
        qwt_t1[p] = fa_tb_top.cyc;
        qwt_d1[p] = dw;
      end
    end
  end
  wait fork;
  sb_check();
  if (seen1 != '1) begin
    fail("not every port stored its write");
    return;
  end
  ov_lo = qwt_t0[0];
  ov_hi = qwt_t1[0];
  for (int unsigned p = 0; p < NP; p++) begin
    real r;
    r = 4.0 * real'(qwt_d1[p] - qwt_d0[p]) / real'(qwt_t1[p] - qwt_t0[p]);
    $display($sformatf(
                 {"qos_write_tput: port %0d stores %.3f B/cycle (%.0f MB/s), %.1f%% of the raw ",
                  "Gen3 payload rate"}, p, r, r * 500.0, 100.0 * r / QWT_RAW_BPC));
    if (qwt_t0[p] > ov_lo) ov_lo = qwt_t0[p];
    if (qwt_t1[p] < ov_hi) ov_hi = qwt_t1[p];
  end
  if (ov_hi <= ov_lo) begin
    fail("the measured windows of the ports do not overlap");
    return;
  end
  $display("[qos_write_tput] all %0d ports streamed together for %0d core cycles", NP,
           ov_hi - ov_lo);
endtask
`FA_TB_TEST(qos_write_tput)
