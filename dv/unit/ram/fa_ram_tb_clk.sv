// Clock and cycle watchdog of the RAM wrapper unit tests.
//
// clk_o starts low, has its first rising edge START + half_i after time zero and then toggles
// every half_i (read at each toggle, so a test may change the period between edges).
// expired_o rises once more than MAX_CYCLES rising edges have passed: the test fails on it, so
// a hung test ends by cycle count, not by wall-clock time.
module fa_ram_tb_clk #(
    parameter realtime         START      = 0.0,
    parameter longint unsigned MAX_CYCLES = 64'd5_000_000
) (
    // Half period, ns
    input  realtime half_i,
    // Clock and watchdog
    output logic    clk_o,
    output logic    expired_o
);

  longint unsigned cycle_count = 0;

  // The half period is a variable, so Verilator cannot prove it nonzero; it never is.
  /* verilator lint_off ZERODLY */
  initial begin
    clk_o = 1'b0;
    #(START);
    forever begin
      #(half_i);
      clk_o = ~clk_o;
    end
  end
  /* verilator lint_on ZERODLY */

  initial expired_o = 1'b0;

  always @(posedge clk_o) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MAX_CYCLES) expired_o <= 1'b1;
  end

endmodule
