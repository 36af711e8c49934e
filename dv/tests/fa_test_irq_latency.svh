// Test irq_latency: the D2H-FIS-to-interrupt target of doc/testplan.rst at a fixed 200-cycle
// memory latency, coalescing off (CCC_CTL.EN read back as 0); storage-server rows, boot-drive
// reports only. Port 0 runs READ and WRITE DMA EXT commands of 1, 8 and 16 sectors one at a
// time on an idle port, first with PxIE = all causes, then with PxIE = DHRS only; no PRD
// entry has its I bit, so DHRS is the only cause. Per command:
//   t_b    the B handshake of the received-FIS write that holds the D2H Register FIS (AXI
//          monitor log: a write overlapping PxFB + 0x40 .. + 0x53 after the PxCI write);
//   t_last the last B handshake of any write after the PxCI write (data and FIS);
//   t_irq  the rise of irq_port_o[0] (interrupt monitor);
//   t_eof  EOFp of the D2H Register FIS at the PHY receive pins (fa_tb_top.rx_frame_q).
// Checks: the interrupt rises after t_last (completion ordering), t_irq - max(t_b, t_last) <=
// 30 cycles; each command is then checked against the model (buffers, media, FIS region,
// PRDBC, PxCI, PxIS, PxTFD, interrupt). Also printed: EOFp to interrupt.
localparam int unsigned IRL_TARGET_CYCLES = 30;

typedef struct {
  bit [7:0]    opcode;
  int unsigned sectors;
  bit          dhrs_only;
} irl_case_t;

task automatic test_irq_latency();
  irl_case_t cases[$];
  fa_tb_cmd c;
  bit [31:0] v;
  bit [31:0] ie;
  longint unsigned t_w;
  longint unsigned d2h_lo;
  longint unsigned d2h_hi;
  longint unsigned a_lo;
  longint unsigned a_hi;
  longint t_b;
  longint t_last;
  longint t_irq;
  longint t_eof;
  longint t_ref;
  longint lat;
  longint worst;
  bit enforce;
  int unsigned p;
  fa_tb_top.set_watchdog(1_500_000);
  enforce = !IS_BOOT_DRIVE;
  p = 0;
  for (int k = 0; k < 2; k++) begin
    cases.push_back('{FA_TB_ATA_READ_DMA_EXT, 1, k == 1});
    cases.push_back('{FA_TB_ATA_WRITE_DMA_EXT, 1, k == 1});
    cases.push_back('{FA_TB_ATA_READ_DMA_EXT, 16, k == 1});
    cases.push_back('{FA_TB_ATA_WRITE_DMA_EXT, 8, k == 1});
  end
  sw_bring_up_all(1'b0);
  fa_tb_top.u_mem.set_latency(200, 200);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  fa_tb_top.u_mem.set_reorder(1'b0, 1'b0, 1'b0);
  fa_tb_top.u_axil.max_delay = 0;
  reg_rd(int'(FA_REG_CCC_CTL), v);
  void'(sb.cmp_int("CCC_CTL.EN (coalescing off)", 0, v[FA_CCC_EN]));
  sb_check();
  d2h_lo = sw_fb(p) + FA_TB_RFIS_D2H_OFS;
  d2h_hi = d2h_lo + 20;
  worst  = 0;
  foreach (cases[i]) begin
    ie = cases[i].dhrs_only ? 32'(1) << FA_TB_PXIS_DHRS : FA_TB_PXIE_ALL;
    if (ie != model.exp_ie[p]) begin
      port_wr(p, FA_PREG_IE, ie);
      model.exp_ie[p] = ie;
    end
    sw_alloc_reset(p);
    c = sw_new_cmd(p, i % NS, cases[i].opcode, 64'(300 + 20 * i), cases[i].sectors);
    sw_add_prd(c, c.xfer_bytes, 2 * (i % 4), 1'b0, 1'b0);
    sw_prepare(c);
    sw_build(c);
    wait_cycles(50);  // idle port and memory
    if (fa_tb_top.irq_port[p]) begin
      fail("irq_port_o[0] high before the command was issued");
      return;
    end
    fa_tb_top.u_mem.u_mon.clear_log();
    sw_issue(p, 32'(1) << c.slot);
    t_w = fa_tb_top.u_axil.last_w_cyc;
    c.issue_cyc = t_w;
    sw_wait_ci(p, 32'(1) << c.slot, 1'b1, sw_cmd_timeout(c.xfer_bytes));
    wait_cycles(4);
    t_b = -1;
    t_last = -1;
    foreach (fa_tb_top.u_mem.u_mon.log_q[j]) begin
      if (!fa_tb_top.u_mem.u_mon.log_q[j].is_write ||
          fa_tb_top.u_mem.u_mon.log_q[j].addr_cyc < t_w) begin
        continue;
      end
      a_lo = fa_tb_top.u_mem.u_mon.log_q[j].addr;
      a_hi = (a_lo & ~longint'(DWB - 1)) + longint'(DWB) *
          (longint'(fa_tb_top.u_mem.u_mon.log_q[j].len) + 1);
      if (a_lo < d2h_hi && a_hi > d2h_lo &&
          longint'(fa_tb_top.u_mem.u_mon.log_q[j].last_cyc) > t_b) begin
        t_b = longint'(fa_tb_top.u_mem.u_mon.log_q[j].last_cyc);
      end
      if (longint'(fa_tb_top.u_mem.u_mon.log_q[j].last_cyc) > t_last) begin
        t_last = longint'(fa_tb_top.u_mem.u_mon.log_q[j].last_cyc);
      end
    end
    t_irq = fa_tb_top.u_irq.first_rise_after(p, t_w);
    t_eof = -1;
    foreach (fa_tb_top.rx_frame_q[p][j]) begin
      if (fa_tb_top.rx_frame_q[p][j].fis_type == fa_drive_pkg::FIS_D2H_REG &&
          fa_tb_top.rx_frame_q[p][j].eof_cyc >= t_w) begin
        t_eof = longint'(fa_tb_top.rx_frame_q[p][j].eof_cyc);
      end
    end
    if (t_b < 0 || t_irq < 0 || t_eof < 0) begin
      fail($sformatf(
           "latency probes incomplete: D2H write B %0d, interrupt %0d, EOFp %0d", t_b, t_irq, t_eof
           ));
      return;
    end
    if (t_irq <= t_last) begin
      fail($sformatf(
           "irq_port_o[0] rose at cycle %0d, not after the last write response (%0d)", t_irq, t_last
           ));
      return;
    end
    t_ref = (t_last > t_b) ? t_last : t_b;
    lat   = t_irq - t_ref;
    if (lat > worst) worst = lat;
    $display("D2H-to-interrupt: %0d cycles after the last write response (target <= %0d)", lat,
             IRL_TARGET_CYCLES);
    $display($sformatf(
                 {"[irq_latency] %s of %0d sectors, PxIE %08h: D2H write B %0d, last B %0d, ",
                  "interrupt %0d; EOFp to interrupt %0d cycles"},
                   (cases[i].opcode == FA_TB_ATA_READ_DMA_EXT) ? "READ DMA EXT" : "WRITE DMA EXT",
                   cases[i].sectors, ie, t_b, t_last, t_irq, t_irq - t_eof));
    if (enforce && lat > IRL_TARGET_CYCLES) begin
      fail($sformatf(
           "irq_latency: %0d cycles from the last write response to irq_port_o[0] %s",
           lat,
           $sformatf(
               "(target %0d)", IRL_TARGET_CYCLES
           )
           ));
      return;
    end
    c.done_cyc = fa_tb_top.now_cyc();
    sw_check_cmd(c);
    sb_check();
    sw_check_port(p);
  end
  $display("[irq_latency] worst: %0d cycles (target %0d)", worst, IRL_TARGET_CYCLES);
  if (!enforce) $display("[irq_latency] the target is enforced at storage-server only");
endtask
`FA_TB_TEST(irq_latency)
