// One-clock RAM wrapper with one read and one write port.
//
// Function: DEPTH words of WIDTH bits. we_i writes wdata_i at waddr_i; re_i reads raddr_i.
// Latency: read data on rdata_o one clk edge after re_i; rdata_o holds until the next read.
// A write is visible to reads issued from the next cycle on.
// Hazard: a read of the address being written in the same cycle is undefined (X in the
// behavioural model) and is flagged by an assertion; callers must never issue one.
// Handshake: none; a read and a write are accepted in every cycle.
// Reset: none; the array and rdata_o are not reset and start unknown.
// Implementation: the single point where a one-clock two-port array maps to a technology
// macro. Without FA_RAM_MACROS, a behavioural array (flops). With FA_RAM_MACROS, every shape
// goes through fa_ram_1r1w_2clk with both clocks on clk: it keeps arrays of at most 4,096 bits
// in flops and tiles larger ones onto the ASAP7 fakeregfile macros, with the same latency and
// hold behaviour.
module fa_ram_1r1w #(
    parameter int unsigned WIDTH,
    parameter int unsigned DEPTH
) (
    // Clock
    input  logic                     clk,
    // Write port
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read port
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef FA_RAM_MACROS
  // Technology mapping: the two-clock wrapper with both clocks on clk.
  fa_ram_1r1w_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tech (
      .wclk   (clk),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .rclk   (clk),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );
`else
  // Behavioural array
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // A read of the word being written returns X in the model (the macros leave it undefined).
  always_ff @(posedge clk) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
`ifndef SYNTHESIS
    if (re_i && we_i && (waddr_i == raddr_i)) begin
      rdata_q <= 'x;
    end
`endif
  end

  assign rdata_o = rdata_q;
`endif

  // Elaboration checks
  if (WIDTH < 1) begin : g_check_width
    $error("fa_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_check_depth
    $error("fa_ram_1r1w: DEPTH must be at least 2");
  end

`ifndef SYNTHESIS
  // The checks start at the second edge of their clock. A caller's flop whose asynchronous
  // reset is low from time zero sees no falling reset edge in simulation and keeps its random
  // initial value up to the first clock edge (in silicon the low reset level holds it from
  // power-up); a reset held low at that edge has reset every caller flop, so no access after
  // reset goes unchecked. The flags are simulation-only, with an initial value and no reset.
  /* verilator lint_off PROCASSINIT */
  bit chk_armed = 1'b0;  // a clk edge has passed
  always @(posedge clk) chk_armed <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  // keep each property on its own readable lines
  // Accesses stay inside the array (checked where DEPTH is not a power of two).
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_check_range
    a_waddr_in_range :
    assert property (@(posedge clk) chk_armed && we_i |-> 32'(waddr_i) < DEPTH);
    a_raddr_in_range :
    assert property (@(posedge clk) chk_armed && re_i |-> 32'(raddr_i) < DEPTH);
  end

  // No read of the address being written in the same cycle.
  a_no_read_during_write :
  assert property (@(posedge clk) chk_armed && re_i && we_i |-> raddr_i != waddr_i);
  // verilog_format: on
`endif

endmodule
