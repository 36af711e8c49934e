// Test ccc_count: coalescing by count (AHCI 1.3.1, section 3.1.5 CC; doc/registers.rst), on
// the last port, with CCC_PORTS naming it, TV = 0 (no timeout). CC = 3: after the first and
// the second completion neither irq_o nor irq_port_o rises and IS holds neither the port's bit
// nor INT, although PxIS.DHRS is set and enabled (coalesced completions do not interrupt);
// the third sets IS bit INT and irq_o, irq_port_o stays low. Clearing INT drops irq_o. Three
// rounds, the last one with CC = 1 (every completion interrupts through INT). EN = 0 then
// gives the per-port interrupt again: the DHRS bits left set now raise the port's line and
// IS bit. Configuration: both; seed: any.
task automatic test_ccc_count();
  int unsigned p;
  fa_tb_top.set_watchdog(1_500_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  ccc_setup(32'(1) << p, 3, 0, 1000);
  for (int unsigned r = 0; r < 2; r++) begin
    for (int unsigned k = 0; k < 3; k++) begin
      ccc_cmd(p, k, 64'(88_000 + 10 * k + 100 * r));
      ccc_check_irq($sformatf("after completion %0d of round %0d (CC = 3)", k + 1, r));
    end
    ccc_clear_int();
    ccc_check_irq($sformatf("after clearing INT in round %0d", r));
  end
  ccc_setup(32'(1) << p, 1, 0, 1000);
  for (int unsigned k = 0; k < 2; k++) begin
    ccc_cmd(p, k + 3, 64'(88_500 + 10 * k));
    ccc_check_irq($sformatf("after completion %0d with CC = 1", k + 1));
    ccc_clear_int();
    ccc_check_irq($sformatf("after clearing INT, completion %0d with CC = 1", k + 1));
  end
  // EN = 0: completions interrupt on the port again.
  ccc_off();
  ccc_cmd(p, 6, 64'(88_600));
  ccc_check_irq("with coalescing off");
  ccc_clear_ports();
  ccc_check_irq("after clearing PxIS with coalescing off");
endtask
`FA_TB_TEST(ccc_count)
