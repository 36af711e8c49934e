// Test ccc_timeout: coalescing by timeout and its interplay with the count (AHCI 1.3.1,
// section 3.1.5 TV; doc/registers.rst: the timer starts at the first completion counted after
// the last coalescing interrupt and expires TV x CCC_TICK core cycles later; any coalescing
// interrupt stops it), on the last port, CCC_TICK = 250 core cycles.
// 1. CC = 8, TV = 4: one completion; IS bit INT (seen on irq_o) rises between 1,000 - 2 and
//    1,000 + 16 cycles after the hardware PxCI clear, not earlier; irq_port_o stays low.
// 2. CC = 2, TV = 20 (5,000 cycles): two completions back to back raise INT by count; after
//    INT is cleared no timeout follows within 8,000 cycles (the timer stopped); one more
//    completion restarts the timer: INT 5,000 cycles after it.
// 3. CCC_TICK changed to 100 with TV = 4: the next timeout takes 400 cycles.
// Configuration: both; seed: any.
task automatic ccc_expect_timeout(int unsigned p, int unsigned slot, longint unsigned lba,
                                  int unsigned tmo, string what);
  fa_tb_cmd c;
  longint unsigned at;
  longint unsigned rise;
  int unsigned t;
  ccc_cmd_issue(p, slot, lba, c);
  ccc_wait_ci_clear(p, c.slot, sw_cmd_timeout(512), at);
  t = 0;
  while (!fa_tb_top.irq && t < tmo + 4 * CCC_INT_SLACK) begin
    @(posedge clk);
    t++;
  end
  rise = fa_tb_top.cyc;
  $display("[ccc_timeout] %s: irq_o %0d cycles after the completion (TV x CCC_TICK = %0d)", what,
           rise - at, tmo);
  void'(sb.cmp_int(
      $sformatf("coalescing timeout not before TV x CCC_TICK %s", what), 1, rise - at + 2 >= tmo
  ));
  void'(sb.cmp_int(
      $sformatf(
          "coalescing timeout by TV x CCC_TICK + %0d %s", CCC_INT_SLACK, what
      ),
      1,
      rise - at <= tmo + CCC_INT_SLACK
  ));
  sw_check_cmd(c);
  ccc_complete(p);
  ccc_int_exp = 1'b1;
  ccc_count   = 0;
  ccc_check_irq({"at the timeout ", what});
  ccc_clear_int();
  ccc_check_irq({"after clearing INT ", what});
endtask

task automatic test_ccc_timeout();
  int unsigned p;
  fa_tb_top.set_watchdog(1_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  // 1.
  ccc_setup(32'(1) << p, 8, 4, 250);
  ccc_expect_timeout(p, 0, 64'(89_000), 1_000, "(CC = 8, TV = 4)");
  ccc_expect_timeout(p, 1, 64'(89_010), 1_000, "(CC = 8, TV = 4, again)");
  // 2.
  ccc_setup(32'(1) << p, 2, 20, 250);
  ccc_cmd(p, 2, 64'(89_020));
  ccc_check_irq("after the first of two completions (CC = 2)");
  ccc_cmd(p, 3, 64'(89_030));
  ccc_check_irq("after the second completion (CC = 2): count interrupt");
  ccc_clear_int();
  wait_cycles(8_000);
  ccc_check_irq("8,000 cycles after the count interrupt (timer stopped)");
  ccc_expect_timeout(p, 4, 64'(89_040), 5_000, "(CC = 2, TV = 20, after a count interrupt)");
  // 3.
  ccc_off();
  ccc_setup(32'(1) << p, 8, 4, 100);
  ccc_expect_timeout(p, 5, 64'(89_050), 400, "(CCC_TICK = 100, TV = 4)");
  ccc_off();
endtask
`FA_TB_TEST(ccc_timeout)
