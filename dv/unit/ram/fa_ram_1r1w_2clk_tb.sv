// Unit test of fa_ram_1r1w_2clk tiled onto the ASAP7 fakeregfile macro models (FA_RAM_MACROS).
//
// Random reads on rclk and writes on wclk, two unrelated clocks whose periods change from phase
// to phase (3 ns to 15 ns each), against a reference array with the time of each word's last
// write. Write addresses are drawn uniformly, sequentially, or at the word held on rdata_o;
// read addresses uniformly or at a recently written word. Checks, from the common-cells
// specification (RAM wrappers):
// - the wrapper is tiled as the specification's rule gives for this shape (fa_ram_tb_pkg);
// - read data one rclk edge after re_i equals the reference word, for words whose last write
//   was at least Margin before the read edge and not since (a read racing a write to the same
//   word is undefined and only counted);
// - rdata_o holds the last read word at every rclk edge until the next read, also while that
//   word is written again;
// - coverage: enough reads, reads in every depth bank, held words overwritten, few races.
// The macro models make their outputs unknown between reads, so a wrapper that relied on a
// held macro output fails here. Plusargs: +seed=N, +cycles=N (read cycles). A cycle watchdog
// fails the test.
module fa_ram_1r1w_2clk_tb #(
    parameter int unsigned WIDTH = 73,
    parameter int unsigned DEPTH = 64
);
  import fa_ram_tb_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PhaseCycles = 500;  // read cycles per clock setting
  localparam int unsigned MinBankReads = 20;
  localparam int unsigned MinOverwrittenHolds = 100;
  localparam realtime Margin = 1.0;  // ns between a write and a read of one word
  localparam longint unsigned MaxCycles = 64'd5_000_000;  // cycle watchdog (rclk)

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  if (WIDTH * DEPTH <= 4096) begin : g_check_shape
    $error("fa_ram_1r1w_2clk_tb: a %0d x %0d array is not mapped to macros", DEPTH, WIDTH);
  end

  string       TestName = "ram_2clk_macro";
  int unsigned Cycles = 60000;
  int unsigned Seed = 1;

  // ---------------------------------------------------------------------------------------
  // DUT and clocks
  // ---------------------------------------------------------------------------------------
  logic        wclk;
  logic        we;
  addr_t       waddr;
  word_t       wdata;
  logic        rclk;
  logic        re;
  addr_t       raddr;
  word_t       rdata;

  fa_ram_1r1w_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wclk   (wclk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .rclk   (rclk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  realtime wr_half = 5.0;
  realtime rd_half = 3.7;

  logic    watchdog;
  logic    wclk_watchdog;  // not used: the read clock's watchdog ends the test

  fa_ram_tb_clk #(
      .MAX_CYCLES(MaxCycles)
  ) u_wclk (
      .half_i   (wr_half),
      .clk_o    (wclk),
      .expired_o(wclk_watchdog)
  );

  fa_ram_tb_clk #(
      .START     (1.234),
      .MAX_CYCLES(MaxCycles)
  ) u_rclk (
      .half_i   (rd_half),
      .clk_o    (rclk),
      .expired_o(watchdog)
  );

  always @(posedge watchdog) fail("watchdog: test did not finish in time");

  // ---------------------------------------------------------------------------------------
  // Random numbers: one stream per side
  // ---------------------------------------------------------------------------------------
  rng_c rng_wr;
  rng_c rng_rd;

  function automatic int unsigned rand_wr(int unsigned n);
    return rng_wr.below(n);
  endfunction

  function automatic int unsigned rand_rd(int unsigned n);
    return rng_rd.below(n);
  endfunction

  function automatic word_t rand_word();
    return word_t'(rng_wr.bits(WIDTH));
  endfunction

  function automatic addr_t next_addr(addr_t a);
    return addr_t'(fa_ram_tb_pkg::next_addr(32'(a), DEPTH));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference array and check state
  // ---------------------------------------------------------------------------------------
  ref_mem_c #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) ref_arr;  // with the time of the last write edge to each word
  tiling_t tiling;

  bit rd_issued;  // a read was sampled at the last rclk edge
  realtime rd_time;
  addr_t rd_addr;
  bit chk_on;  // rdata_o must equal chk_data
  word_t chk_data;
  addr_t chk_addr;
  bit chk_overwritten;  // chk_addr written since its read
  addr_t last_waddr;

  int unsigned we_pct;
  int unsigned re_pct;
  longint unsigned reads_checked = 0;
  longint unsigned reads_raced = 0;
  longint unsigned holds_checked = 0;
  longint unsigned holds_overwritten = 0;
  int unsigned bank_reads[];

  function automatic void fail(string reason);
    $display("FAIL %s: %s", TestName, reason);
    $finish;
  endfunction

  // Write side: the reference takes each write at its edge, with the edge time.
  always @(posedge wclk) begin
    if (we) begin
      ref_arr.write(32'(waddr), wdata, $realtime);
      if (chk_on && waddr == chk_addr) chk_overwritten = 1'b1;
    end
  end

  // Read side: the read sampled at this edge.
  always @(posedge rclk) begin
    rd_issued = re;
    if (re) begin
      rd_time = $realtime;
      rd_addr = raddr;
    end
  end

  // Writer: drives the next write at each falling wclk edge.
  initial begin
    int unsigned pick;
    we         = 1'b0;
    waddr      = '0;
    wdata      = '0;
    last_waddr = '0;
    forever begin
      @(negedge wclk);
      pick = rand_wr(4);
      we   = rand_wr(100) < we_pct;
      if (pick == 0 && chk_on) waddr = chk_addr;
      else if (pick == 1) waddr = next_addr(last_waddr);
      else waddr = addr_t'(rand_wr(DEPTH));
      wdata = rand_word();
      if (we) last_waddr = waddr;
    end
  end

  // Reader, at each falling rclk edge: take the read of the last edge, compare rdata_o, then
  // drive the next read.
  function automatic void read_step();
    bit new_read;
    int bank;
    new_read = rd_issued;
    if (rd_issued) begin
      rd_issued = 1'b0;
      // Undefined when the word was written within Margin of the read edge or after it.
      if (!ref_arr.set[rd_addr]) begin
        chk_on = 1'b0;
      end else if (ref_arr.wtime[rd_addr] > rd_time - Margin) begin
        chk_on = 1'b0;
        reads_raced++;
      end else begin
        chk_on          = 1'b1;
        chk_data        = ref_arr.mem[rd_addr];
        chk_addr        = rd_addr;
        chk_overwritten = 1'b0;
      end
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
        if (chk_overwritten) holds_overwritten++;
      end
    end
    re = rand_rd(100) < re_pct;
    if (rand_rd(3) == 0) raddr = last_waddr;
    else raddr = addr_t'(rand_rd(DEPTH));
  endfunction

  function automatic void new_phase();
    int unsigned pcts[5] = '{0, 20, 50, 80, 100};
    we_pct = pcts[rand_rd(5)];
    re_pct = pcts[rand_rd(5)];
    if (we_pct == 0 && re_pct == 0) re_pct = 50;
    if (rand_rd(4) == 0) begin
      we_pct = 90;
      re_pct = 5;
    end
    // Half periods from 1.5 ns to 7.5 ns, in ps.
    wr_half = 1.5 + real'(rand_rd(6001)) / 1000.0;
    rd_half = 1.5 + real'(rand_rd(6001)) / 1000.0;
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
    rng_rd  = new(Seed, 32'h2545_F491, 32'h9E37_79B9);
    rng_wr  = new(Seed, 32'h6A09_E667, 32'h85EB_CA6B);
    ref_arr = new();

    tiling  = expect_tiling(1'b0, int'(DEPTH), int'(WIDTH));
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

    rd_issued  = 1'b0;
    chk_on     = 1'b0;
    re         = 1'b0;
    raddr      = '0;
    we_pct     = 50;
    re_pct     = 50;

    @(negedge rclk);
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      if (cyc % PhaseCycles == 0) new_phase();
      read_step();
      @(negedge rclk);
    end
    re = 1'b0;

    if (reads_checked < Cycles / 10) fail($sformatf("only %0d reads checked", reads_checked));
    if (reads_raced * 4 > reads_checked)
      fail($sformatf("%0d of %0d reads raced a write", reads_raced, reads_checked));
    if (holds_overwritten < MinOverwrittenHolds)
      fail($sformatf("only %0d held words checked after a write to them", holds_overwritten));
    begin
      string why;
      why = bank_reads_short(bank_reads, MinBankReads);
      if (why != "") fail(why);
    end
    $display("%s: %0d reads (%0d raced), %0d held-word cycles (%0d overwritten) checked", TestName,
             reads_checked, reads_raced, holds_checked, holds_overwritten);
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
