// Test reg_unit_ccc_tmr: the coalescing timer against the lockstep model (doc/registers.rst,
// "Command completion coalescing": the timer starts at the first counted completion, expires
// TV x CCC_TICK core cycles later and sets IS bit INT; any coalescing interrupt stops it).
// CCC_TICK = 20, CC = 4: with TV = 3 one completion gives INT 60 cycles later (stated here
// within 52 .. 75 cycles of the pulse, the model checks the exact cycle); with TV = 0 no INT
// within 2,000 cycles; CC = 2 with two completions gives INT by count and no later timeout;
// CCC_TICK = 7 in the middle of a running timer takes effect at the next tick.
task automatic tmr_complete(int unsigned p);
  fa_port_hw2reg_t h;
  pwr(p, FA_PREG_CI, 32'h1);
  h = hw_none();
  h.ci_clr = 32'h1;
  @(posedge clk);
  hw_pulse(p, h);
endtask

task automatic tmr_wait_int(int unsigned lo, int unsigned hi, string what);
  int unsigned t;
  bit [31:0] int_bit;
  int_bit = 32'(1) << NP;
  t = 0;
  while (!irq && t < hi + 10) begin
    @(posedge clk);
    t++;
  end
  check(t >= lo && t <= hi, $sformatf(
        "%s: irq_o after %0d cycles, expected %0d .. %0d", what, t, lo, hi));
  wr(FA_REG_IS, int_bit);
  idle(4);
endtask

task automatic test_ccc_tmr();
  wd_limit = 200_000;
  wr(FA_REG_GHC, 32'h2);
  pwr(0, FA_PREG_CMD, 32'h1);
  wr(FA_REG_CCC_TICK, 32'd20);
  wr(FA_REG_CCC_PORTS, 32'h1);
  wr(FA_REG_CCC_CTL, (32'd3 << 16) | (32'd4 << 8) | 32'h1);
  tmr_complete(0);
  tmr_wait_int(52, 75, "TV = 3, CCC_TICK = 20");
  tmr_complete(0);
  tmr_wait_int(52, 75, "TV = 3, CCC_TICK = 20, second time");
  wr(FA_REG_CCC_CTL, 32'h0);
  wr(FA_REG_CCC_CTL, (32'd4 << 8) | 32'h1);
  tmr_complete(0);
  idle(2_000);
  check(!irq, "irq_o with TV = 0 and the count below CC");
  wr(FA_REG_CCC_CTL, 32'h0);
  wr(FA_REG_CCC_CTL, (32'd3 << 16) | (32'd2 << 8) | 32'h1);
  tmr_complete(0);
  idle(5);
  tmr_complete(0);
  tmr_wait_int(0, 20, "count interrupt with CC = 2");
  idle(200);
  check(!irq, "irq_o after the count interrupt stopped the timer");
  wr(FA_REG_CCC_CTL, 32'h0);
  wr(FA_REG_CCC_CTL, (32'd5 << 16) | (32'd8 << 8) | 32'h1);
  tmr_complete(0);
  idle(30);
  wr(FA_REG_CCC_TICK, 32'd7);
  idle(200);
  wr(FA_REG_CCC_CTL, 32'h0);
  idle(10);
endtask
