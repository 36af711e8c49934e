// Unit test of fa_ram_1p tiled onto the ASAP7 fakeram7 macro models (FA_RAM_MACROS).
//
// Random reads and writes through the one port against a reference array, in phases of random
// access and write densities; addresses are drawn uniformly, sequentially, or at the last
// written word (a read right after the write). Checks, from the common-cells specification
// (RAM wrappers):
// - the wrapper is tiled as the specification's rule gives for this shape (macro shape, width
//   slices, depth banks; computed in fa_ram_tb_pkg on its own);
// - read data one edge after the read equals the reference word (written words only);
// - rdata_o holds the last read word in every idle cycle until the next access;
// - a write is visible to a read in the next cycle;
// - coverage: enough reads, reads in every depth bank, long holds (else FAIL).
// After a write rdata_o is undefined and not checked. The macro models make their outputs
// unknown after every edge that is not a read, so a wrapper that relied on a held macro output
// fails here. Plusargs: +seed=N, +cycles=N. A cycle watchdog fails the test.
module fa_ram_1p_tb #(
    parameter int unsigned WIDTH = 40,
    parameter int unsigned DEPTH = 512
);
  import fa_ram_tb_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned MinBankReads = 20;
  localparam int unsigned MinHolds = 1000;
  localparam longint unsigned MaxCycles = 64'd5_000_000;  // cycle watchdog

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  if (WIDTH * DEPTH <= 4096) begin : g_check_shape
    $error("fa_ram_1p_tb: a %0d x %0d array is not mapped to macros", DEPTH, WIDTH);
  end

  string       TestName = "ram_1p_macro";
  int unsigned Cycles = 60000;
  int unsigned Seed = 1;

  // ---------------------------------------------------------------------------------------
  // DUT and clock
  // ---------------------------------------------------------------------------------------
  logic        clk;
  logic        en;
  logic        we;
  addr_t       addr;
  word_t       wdata;
  word_t       rdata;

  fa_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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
  addr_t                                    last_addr;
  addr_t                                    last_waddr;

  int unsigned                              en_pct;
  int unsigned                              we_pct;
  longint unsigned                          reads_checked = 0;
  longint unsigned                          holds_checked = 0;
  int unsigned                              bank_reads                                     [];

  function automatic void fail(string reason);
    $display("FAIL %s: %s", TestName, reason);
    $finish;
  endfunction

  function automatic void new_phase();
    int unsigned pcts[5] = '{5, 20, 50, 80, 100};
    en_pct = pcts[rand_below(5)];
    we_pct = pcts[rand_below(5)];
  endfunction

  // One cycle, at the falling edge: take the read of the last edge, compare rdata_o, then
  // drive the next access and update the reference.
  function automatic void step();
    bit          new_read;
    bit          do_en;
    bit          do_we;
    addr_t       a;
    int unsigned pick;
    int          bank;

    new_read = pend;
    if (pend) begin
      chk_on   = pend_set;
      chk_data = pend_data;
      chk_addr = pend_addr;
      pend     = 1'b0;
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
        bank             = int'(chk_addr) / tiling.depth;
        bank_reads[bank] = bank_reads[bank] + 1;
      end else begin
        holds_checked++;
      end
    end

    do_en = rand_below(100) < en_pct;
    do_we = rand_below(100) < we_pct;
    pick  = rand_below(4);
    if (pick == 0) a = last_waddr;
    else if (pick == 1) a = next_addr(last_addr);
    else a = addr_t'(rand_below(DEPTH));

    en    = do_en;
    we    = do_we;
    addr  = a;
    wdata = rand_word();

    if (do_en) begin
      last_addr = a;
      // Any access ends the hold; after a write rdata_o is undefined.
      chk_on    = 1'b0;
      if (do_we) begin
        ref_arr.write(32'(a), wdata, $realtime);
        last_waddr = a;
      end else begin
        pend      = 1'b1;
        pend_set  = ref_arr.set[a];
        pend_data = ref_arr.mem[a];
        pend_addr = a;
      end
    end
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

    tiling  = expect_tiling(1'b1, int'(DEPTH), int'(WIDTH));
`ifdef FA_RAM_MACROS
    begin
      string why;
      why = tiling_mismatch(
          tiling,
          u_dut.g_macros.MacroDepth,
          u_dut.g_macros.MacroWidth,
          u_dut.g_macros.Cols,
          u_dut.g_macros.Banks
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
    last_addr  = '0;
    last_waddr = '0;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;

    @(negedge clk);
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      if (cyc % PhaseCycles == 0) new_phase();
      step();
      @(negedge clk);
    end
    en = 1'b0;

    if (reads_checked < Cycles / 20) fail($sformatf("only %0d reads checked", reads_checked));
    if (holds_checked < MinHolds) fail($sformatf("only %0d held words checked", holds_checked));
    begin
      string why;
      why = bank_reads_short(bank_reads, MinBankReads);
      if (why != "") fail(why);
    end
    $display("%s: %0d reads, %0d held-word cycles checked", TestName, reads_checked, holds_checked);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
