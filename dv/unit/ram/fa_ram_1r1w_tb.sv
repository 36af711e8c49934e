// Unit test of fa_ram_1r1w tiled onto the ASAP7 fakeregfile macro models (FA_RAM_MACROS).
//
// Random reads and writes against a reference array, in phases of random read and write
// densities; write addresses are drawn uniformly, sequentially, or at the word just read (a
// write under a held word), read addresses uniformly or at the word written in the cycle
// before. Checks, from the common-cells specification (RAM wrappers):
// - the wrapper is tiled as the specification's rule gives for this shape (macro shape, width
//   slices, depth banks; computed in fa_ram_tb_pkg on its own);
// - read data one edge after re_i equals the reference word (written words only);
// - rdata_o holds the last read word in every cycle until the next read, also when that word
//   is written again meanwhile;
// - a write is visible to a read issued in the next cycle;
// - coverage: enough reads, reads in every depth bank, held words overwritten (else FAIL).
// The macro models make their outputs unknown between reads, so a wrapper that relied on a
// held macro output fails here. Plusargs: +seed=N, +cycles=N. A cycle watchdog fails the test.
module fa_ram_1r1w_tb #(
    parameter int unsigned WIDTH = 66,
    parameter int unsigned DEPTH = 128
);
  import fa_ram_tb_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned MinBankReads = 20;
  localparam int unsigned MinOverwrittenHolds = 100;
  localparam longint unsigned MaxCycles = 64'd5_000_000;  // cycle watchdog

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  if (WIDTH * DEPTH <= 4096) begin : g_check_shape
    $error("fa_ram_1r1w_tb: a %0d x %0d array is not mapped to macros", DEPTH, WIDTH);
  end

  string       TestName = "ram_1r1w_macro";
  int unsigned Cycles = 60000;
  int unsigned Seed = 1;

  // ---------------------------------------------------------------------------------------
  // DUT and clock
  // ---------------------------------------------------------------------------------------
  logic        clk;
  logic        we;
  addr_t       waddr;
  word_t       wdata;
  logic        re;
  addr_t       raddr;
  word_t       rdata;

  fa_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic watchdog;

  fa_ram_tb_clk #(
      .MAX_CYCLES(MaxCycles)
  ) u_clk (
      .half_i   (5.0),
      .clk_o    (clk),
      .expired_o(watchdog)
  );

  always @(posedge watchdog) fail("watchdog: test did not finish in time");

  // ---------------------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------------------
  rng_c rng;

  function automatic int unsigned rand_below(int unsigned n);
    return rng.below(n);
  endfunction

  function automatic word_t rand_word();
    return word_t'(rng.bits(WIDTH));
  endfunction

  function automatic addr_t next_addr(addr_t a);
    return addr_t'(fa_ram_tb_pkg::next_addr(32'(a), DEPTH));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference array and check state
  // ---------------------------------------------------------------------------------------
  ref_mem_c #(.WIDTH(WIDTH), .DEPTH(DEPTH)) ref_arr;
  tiling_t                                  tiling;

  bit                                       pend;  // a read was issued for the coming edge
  bit                                       pend_set;
  word_t                                    pend_data;
  addr_t                                    pend_addr;
  bit                                       chk_on;  // rdata_o must equal chk_data
  word_t                                    chk_data;
  addr_t                                    chk_addr;
  bit                                       chk_overwritten;  // chk_addr written since its read
  addr_t                                    last_waddr;
  bit                                       last_we;

  int unsigned                              we_pct;
  int unsigned                              re_pct;
  longint unsigned                          reads_checked = 0;
  longint unsigned                          holds_checked = 0;
  longint unsigned                          holds_overwritten = 0;
  int unsigned                              bank_reads                                          [];

  function automatic void fail(string reason);
    $display("FAIL %s: %s", TestName, reason);
    $finish;
  endfunction

  function automatic void new_phase();
    int unsigned pcts[5] = '{0, 20, 50, 80, 100};
    we_pct = pcts[rand_below(5)];
    re_pct = pcts[rand_below(5)];
    // Keep some traffic in every phase, and some phases of rare reads with many writes.
    if (we_pct == 0 && re_pct == 0) re_pct = 50;
    if (rand_below(4) == 0) begin
      we_pct = 90;
      re_pct = 5;
    end
  endfunction

  // One cycle, at the falling edge: take the read of the last edge, compare rdata_o, then
  // drive the next accesses and update the reference.
  function automatic void step();
    bit          new_read;
    bit          do_we;
    bit          do_re;
    addr_t       wa;
    addr_t       ra;
    int unsigned pick;
    int          bank;

    new_read = pend;
    if (pend) begin
      chk_on          = pend_set;
      chk_data        = pend_data;
      chk_addr        = pend_addr;
      chk_overwritten = 1'b0;
      pend            = 1'b0;
    end
    if (chk_on) begin
      if (rdata !== chk_data) begin
        fail($sformatf(
             "%s at address %0d: got %h, expected %h",
             new_read ? "read" : "held word",
             chk_addr,
             rdata,
             chk_data
             ));
      end
      if (new_read) begin
        reads_checked++;
        bank = int'(chk_addr) / tiling.depth;
        bank_reads[bank] = bank_reads[bank] + 1;
      end else begin
        holds_checked++;
        if (chk_overwritten) holds_overwritten++;
      end
    end

    do_we = rand_below(100) < we_pct;
    do_re = rand_below(100) < re_pct;
    pick  = rand_below(4);
    if (pick == 0 && chk_on) wa = chk_addr;
    else if (pick == 1) wa = next_addr(last_waddr);
    else wa = addr_t'(rand_below(DEPTH));
    if (rand_below(3) == 0 && last_we) ra = last_waddr;
    else ra = addr_t'(rand_below(DEPTH));
    // The wrapper forbids a read of the word written in the same cycle.
    if (do_we && do_re && wa == ra) wa = next_addr(wa);

    we    = do_we;
    waddr = wa;
    wdata = rand_word();
    re    = do_re;
    raddr = ra;

    // The read sees the array before this cycle's write (a different word anyway).
    if (do_re) begin
      pend      = 1'b1;
      pend_set  = ref_arr.set[ra];
      pend_data = ref_arr.mem[ra];
      pend_addr = ra;
    end
    if (do_we) begin
      ref_arr.write(32'(wa), wdata, $realtime);
      if (chk_on && wa == chk_addr) chk_overwritten = 1'b1;
      last_waddr = wa;
    end
    last_we = do_we;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    if ($value$plusargs("test=%s", TestName)) begin
    end
    if ($value$plusargs("seed=%d", Seed)) begin
    end
    if ($value$plusargs("cycles=%d", Cycles)) begin
    end
    rng     = new(Seed, 32'h2545_F491, 32'h9E37_79B9);
    ref_arr = new();

    // Tiling against the specification's rule
    tiling  = expect_tiling(1'b0, int'(DEPTH), int'(WIDTH));
`ifdef FA_RAM_MACROS
    begin
      string why;
      why = tiling_mismatch(
          tiling,
          u_dut.u_tech.g_macros.MacroDepth,
          u_dut.u_tech.g_macros.MacroWidth,
          u_dut.u_tech.g_macros.Cols,
          u_dut.u_tech.g_macros.Banks
      );
      if (why != "") fail(why);
    end
`else
    fail("built without FA_RAM_MACROS");
`endif
    $display("%s: %0d x %0d on %0d slices x %0d banks of %0d x %0d", TestName, DEPTH, WIDTH,
             tiling.cols, tiling.banks, tiling.depth, tiling.width);
    bank_reads = new[tiling.banks];

    pend       = 1'b0;
    chk_on     = 1'b0;
    last_waddr = '0;
    last_we    = 1'b0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;

    @(negedge clk);
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      if (cyc % PhaseCycles == 0) new_phase();
      step();
      @(negedge clk);
    end
    we = 1'b0;
    re = 1'b0;

    // Coverage: the checks above must have had something to check.
    if (reads_checked < Cycles / 10) fail($sformatf("only %0d reads checked", reads_checked));
    if (holds_overwritten < MinOverwrittenHolds)
      fail($sformatf("only %0d held words checked after a write to them", holds_overwritten));
    begin
      string why;
      why = bank_reads_short(bank_reads, MinBankReads);
      if (why != "") fail(why);
    end
    $display("%s: %0d reads, %0d held-word cycles (%0d after a write to the word) checked",
             TestName, reads_checked, holds_checked, holds_overwritten);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
