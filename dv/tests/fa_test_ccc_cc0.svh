// Test ccc_cc0: CC = 0 (AHCI 1.3.1, section 3.1.5: the count does not interrupt; doc/
// registers.rst: only the timeout sets INT), on the last port, CCC_TICK = 500, TV = 40
// (20,000 cycles). Six completions back to back: no interrupt of any kind after each; the
// timeout started by the first raises INT 20,000 cycles after the first completion (checked
// against the hardware PxCI clear, within -2 .. +16 cycles); then INT cleared, and with no
// further completion no INT for 30,000 cycles. Configuration: both; seed: any.
task automatic test_ccc_cc0();
  int unsigned p;
  fa_tb_cmd c;
  longint unsigned at;
  longint unsigned rise;
  int unsigned t;
  fa_tb_top.set_watchdog(1_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  ccc_setup(32'(1) << p, 0, 40, 500);
  ccc_cmd_issue(p, 0, 64'(89_500), c);
  ccc_wait_ci_clear(p, c.slot, sw_cmd_timeout(512), at);
  sw_check_cmd(c);
  ccc_complete(p);
  ccc_check_irq("after completion 1 (CC = 0)");
  for (int unsigned k = 1; k < 6; k++) begin
    ccc_cmd(p, k, 64'(89_500 + 10 * k));
    void'(sb.cmp_int(
        $sformatf("completion %0d before the timeout", k + 1), 1, fa_tb_top.cyc - at < 20_000 - 200
    ));
    ccc_check_irq($sformatf("after completion %0d (CC = 0)", k + 1));
  end
  t = 0;
  while (!fa_tb_top.irq && t < 40_000) begin
    @(posedge clk);
    t++;
  end
  rise = fa_tb_top.cyc;
  $display("[ccc_cc0] irq_o %0d cycles after the first completion (TV x CCC_TICK = 20000)",
           rise - at);
  void'(sb.cmp_int("CC = 0 timeout not before TV x CCC_TICK", 1, rise - at + 2 >= 20_000));
  void'(sb.cmp_int("CC = 0 timeout by TV x CCC_TICK + 16", 1, rise - at <= 20_000 + 16));
  ccc_int_exp = 1'b1;
  ccc_check_irq("at the CC = 0 timeout");
  ccc_clear_int();
  wait_cycles(30_000);
  ccc_check_irq("30,000 cycles after the timeout with no completion");
  ccc_off();
endtask
`FA_TB_TEST(ccc_cc0)
