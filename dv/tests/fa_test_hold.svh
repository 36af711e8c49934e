// Test hold: HOLDp flow control in both directions during 64 KB transfers (Serial ATA link
// layer, HOLD/HOLDA: a transmitter may send up to 20 more dwords after it received HOLDp;
// doc/link.rst, doc/fifo.rst receive watermark), on the last port.
// The drive sends HOLDp as receiver every 64 payload dwords (and at random) and as
// transmitter every 96 (and at random), and reacts to the host's HOLDp only after 20 more
// payload dwords. 1. WRITE DMA EXT of 128 sectors from memory with 1,500..2,500 cycles of
// read latency, so the host's transmit FIFO runs dry and it sends HOLDp itself. 2. READ DMA
// EXT of the same 128 sectors into memory that takes a write beat in 4% of the cycles, so
// the host's receive FIFO reaches its watermark and it sends HOLDp while the drive transmits.
// Checks: both commands complete as predicted by the model (data, media, FIS region, PxIS,
// PxSERR = 0), the read-back equals the written data, no frame was answered with R_ERRp in
// either direction, the drive saw the host's HOLDp in both roles and sent its own in both.
// Configuration: both; seed: any.
localparam int unsigned HOLD_SECTORS = 128;
localparam int unsigned HOLD_REACT_DW = 20;

task automatic test_hold();
  fa_tb_cmd w;
  fa_tb_cmd r;
  fa_tb_cmd q[$];
  int unsigned p;
  bit [7:0] got[$];
  fa_drive_link l;
  fa_tb_top.set_watchdog(6_000_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  l = fa_tb_top.link_h[p];
  fa_tb_top.knob_rx_hold_every[p] = 64;
  fa_tb_top.knob_rx_hold_len[p] = 12;
  fa_tb_top.knob_tx_hold_every[p] = 96;
  fa_tb_top.knob_tx_hold_len[p] = 6;
  sw_apply_knobs(p);
  l.rx_hold_rand  = 8;
  l.tx_hold_rand  = 8;
  l.hold_react_dw = HOLD_REACT_DW;
  // 1. Write with slow reads.
  fa_tb_top.u_mem.set_latency(1500, 2500);
  sw_alloc_reset(p);
  w = sw_new_cmd(p, 1, FA_TB_ATA_WRITE_DMA_EXT, 64'(51_000), HOLD_SECTORS);
  sw_layout(w, '{16384, 8190, 24578, 0}, 1);
  q.push_back(w);
  sw_run_batch(p, q, 1'b0, 8 * sw_cmd_timeout(w.xfer_bytes));
  // 2. Read into memory that takes few write beats.
  fa_tb_top.u_mem.set_latency(20, 60);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 4);
  sw_alloc_reset(p);
  r = sw_new_cmd(p, 2, FA_TB_ATA_READ_DMA_EXT, 64'(51_000), HOLD_SECTORS);
  sw_layout(r, '{32768, 0}, 2);
  q.delete();
  q.push_back(r);
  sw_run_batch(p, q, 1'b0, 8 * sw_cmd_timeout(r.xfer_bytes));
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  foreach (r.prds[j]) begin
    bit [7:0] b[$];
    b = fa_tb_top.u_mem.bd_read(r.prds[j].addr, r.prds[j].bytes);
    foreach (b[m]) got.push_back(b[m]);
  end
  void'(sb.cmp_bytes("read-back of the 64 KB written under HOLDp", 0, w.wdata, got));
  $display($sformatf({"[hold] drive: host HOLDp as receiver %0d, as transmitter %0d; own HOLDp as ",
                      "receiver %0d, as transmitter %0d; R_ERRp sent %0d, received %0d"},
                       l.host_holds_tx, l.host_holds_rx, l.own_holds_rx, l.own_holds_tx, l.rx_bad,
                       l.tx_rerr));
  void'(sb.cmp_int("frames the drive answered with R_ERRp", 0, l.rx_bad));
  void'(sb.cmp_int("drive frames the host answered with R_ERRp", 0, l.tx_rerr));
  if (l.host_holds_tx == 0) sb.error("the host never sent HOLDp while the drive transmitted");
  if (l.host_holds_rx == 0) sb.error("the host never sent HOLDp while the drive received");
  if (l.own_holds_rx == 0 || l.own_holds_tx == 0) sb.error("the drive sent no HOLDp of its own");
  sb_check();
endtask
`FA_TB_TEST(hold)
