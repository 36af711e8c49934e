// Test ccc_ports: coalescing across the ports named in CCC_PORTS (AHCI 1.3.1, section 3.1.6),
// boot-drive (two ports), CC = 2, TV = 0. 1. CCC_PORTS = port 0: completions on port 1
// interrupt on port 1 as usual and do not count; two completions on port 0 set INT, without a
// port 0 interrupt. 2. CCC_PORTS = both: one completion on each port sets INT; neither port's
// line rises. 3. CCC_PORTS = port 1: the reverse of 1. Configuration: boot-drive (needs two
// ports); seed: any.
task automatic test_ccc_ports();
  fa_tb_top.set_watchdog(1_500_000);
  if (NP < 2) begin
    fail("ccc_ports needs two ports");
    return;
  end
  sw_bring_up_all(1'b0);
  // 1.
  ccc_setup(32'h1, 2, 0, 1000);
  ccc_cmd(1, 0, 64'(90_000));
  ccc_check_irq("after a completion on port 1 (not coalesced)");
  ccc_cmd(0, 0, 64'(90_010));
  ccc_check_irq("after the first completion on port 0");
  ccc_cmd(1, 1, 64'(90_020));
  ccc_check_irq("after a second completion on port 1");
  ccc_cmd(0, 1, 64'(90_030));
  ccc_check_irq("after the second completion on port 0: INT");
  ccc_clear_int();
  ccc_clear_ports();
  ccc_check_irq("after clearing INT and the ports");
  // 2.
  ccc_setup(32'h3, 2, 0, 1000);
  ccc_cmd(0, 2, 64'(90_040));
  ccc_check_irq("after a completion on port 0 (both coalesced)");
  ccc_cmd(1, 2, 64'(90_050));
  ccc_check_irq("after a completion on port 1 (both coalesced): INT");
  ccc_clear_int();
  ccc_clear_ports();
  ccc_check_irq("after clearing, both coalesced");
  // 3.
  ccc_setup(32'h2, 2, 0, 1000);
  ccc_cmd(0, 3, 64'(90_060));
  ccc_cmd(1, 3, 64'(90_070));
  ccc_check_irq("port 1 coalesced, one completion on each");
  ccc_cmd(1, 4, 64'(90_080));
  ccc_check_irq("port 1 coalesced, second completion on port 1: INT");
  ccc_clear_int();
  ccc_off();
  ccc_clear_ports();
  ccc_check_irq("after coalescing off");
endtask
`FA_TB_TEST(ccc_ports)
