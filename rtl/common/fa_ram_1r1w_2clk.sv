// Two-clock RAM wrapper with one read and one write port.
//
// Function: DEPTH words of WIDTH bits. we_i writes wdata_i at waddr_i on wclk; re_i reads
// raddr_i on rclk.
// Latency: read data on rdata_o one rclk edge after re_i; rdata_o holds until the next read.
// Hazard: the clocks are unrelated, so a read of a word sees a write to it only when the write
// happened well before (callers order this through synchronized pointers, as fa_async_fifo
// does); a read racing a write to the same word returns an undefined value.
// Handshake: none; a read and a write are accepted in every cycle of their clocks.
// Reset: none; the array and rdata_o are not reset and start unknown.
// Implementation: the single point where a two-clock array maps to a technology macro. Without
// FA_RAM_MACROS, and with it for arrays of at most 4,096 bits, a behavioural array. With
// FA_RAM_MACROS, a larger array is tiled onto ASAP7 fakeregfile macros (one write port on wclk,
// one read port on rclk, read data one edge after the read): width slices side by side, the
// last one padded; depth banks selected by the upper address bits, the read bank registered
// with the read so that the read-data mux follows the macro outputs in the next cycle. The
// macros keep no output between reads, so a hold register keeps rdata_o after the read cycle;
// the latency stays one edge. A shape that needs more than MaxBanks banks stops elaboration.
module fa_ram_1r1w_2clk #(
    parameter int unsigned WIDTH,
    parameter int unsigned DEPTH
) (
    // Write clock and port
    input  logic                     wclk,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read clock and port
    input  logic                     rclk,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef FA_RAM_MACROS
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam bit UseMacros = (WIDTH * DEPTH > fa_ram_pkg::FA_RAM_FLOW_MAX_BITS);
  // The macro of fa_ram_pkg::FA_RAM_REGFILE for this shape (fa_ram_pkg::fa_ram_pick_macro).
  localparam int unsigned NumMacros = fa_ram_pkg::FA_RAM_REGFILE_NUM;
  localparam int unsigned MaxBanks = fa_ram_pkg::FA_RAM_MAX_BANKS;
  localparam int unsigned Picked = fa_ram_pkg::fa_ram_pick_macro(
      fa_ram_pkg::FA_RAM_REGFILE, NumMacros, WIDTH, DEPTH
  );
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops
    // -------------------------------------------------------------------------------------------
    // Behavioural array
    // -------------------------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge wclk) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge rclk) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
`ifdef FA_RAM_MACROS
    // -------------------------------------------------------------------------------------------
    // Tiling onto fakeregfile macros
    // -------------------------------------------------------------------------------------------
    localparam int unsigned Macro = (Picked < NumMacros) ? Picked : 0;
    localparam int unsigned MacroWidth = fa_ram_pkg::FA_RAM_REGFILE[Macro].width;
    localparam int unsigned MacroDepth = fa_ram_pkg::FA_RAM_REGFILE[Macro].depth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Cols = fa_ram_pkg::fa_ram_cols(
        fa_ram_pkg::FA_RAM_REGFILE[Macro], WIDTH
    );
    localparam int unsigned Banks = fa_ram_pkg::fa_ram_banks(
        fa_ram_pkg::FA_RAM_REGFILE[Macro], DEPTH
    );
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    typedef logic [PadWidth-1:0] pad_t;  // one word across all width slices

    pad_t                      wdata_pad;
    pad_t                      wmask_all;
    logic [MacroAddrWidth-1:0] waddr_word;
    logic [MacroAddrWidth-1:0] raddr_word;
    logic [     BankWidth-1:0] wbank;
    logic [     BankWidth-1:0] rbank;
    logic [         Banks-1:0] bank_we;
    logic [         Banks-1:0] bank_re;
    pad_t [         Banks-1:0] bank_rdata;
    logic [     BankWidth-1:0] rbank_q;  // bank of the last read
    logic                      rd_done_q;  // the macros show a read word in this cycle
    pad_t                      rdata_pad;
    logic [         WIDTH-1:0] rdata_word;
    logic [         WIDTH-1:0] hold_q;  // last read word, kept after its read cycle

    if (Picked >= NumMacros) begin : g_check_map
      $error(
          "fa_ram_1r1w_2clk: no macro mapping for a %0d x %0d array (over %0d banks)",
          DEPTH,
          WIDTH,
          MaxBanks
      );
    end

    // Padding bits of the last slice are written as zero and never read.
    assign wdata_pad = pad_t'(wdata_i);
    assign wmask_all = '1;

    if (Banks > 1) begin : g_bank_addr
      assign waddr_word = waddr_i[MacroAddrWidth-1:0];
      assign raddr_word = raddr_i[MacroAddrWidth-1:0];
      assign wbank      = waddr_i[AddrWidth-1:MacroAddrWidth];
      assign rbank      = raddr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : g_one_bank
      assign waddr_word = MacroAddrWidth'(waddr_i);
      assign raddr_word = MacroAddrWidth'(raddr_i);
      assign wbank      = '0;
      assign rbank      = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign bank_we[b] = we_i && (wbank == BankWidth'(b));
      assign bank_re[b] = re_i && (rbank == BankWidth'(b));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Macro == 0) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (wclk),
              .wen_in   (bank_we[b]),
              .waddr_in (waddr_word),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_all[c*MacroWidth+:MacroWidth]),
              .rclk     (rclk),
              .ren_in   (bank_re[b]),
              .raddr_in (raddr_word),
              .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == 1) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (wclk),
              .wen_in   (bank_we[b]),
              .waddr_in (waddr_word),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_all[c*MacroWidth+:MacroWidth]),
              .rclk     (rclk),
              .ren_in   (bank_re[b]),
              .raddr_in (raddr_word),
              .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (wclk),
              .wen_in   (bank_we[b]),
              .waddr_in (waddr_word),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_all[c*MacroWidth+:MacroWidth]),
              .rclk     (rclk),
              .ren_in   (bank_re[b]),
              .raddr_in (raddr_word),
              .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // The bank register and the read flag follow the read into the macro's output cycle; the
    // hold register takes the word in that cycle, so rdata_o keeps it until the next read.
    // rd_done_q has no reset (the wrapper has none): before the first read it only selects
    // between two undefined words, and from the first rclk edge on it follows re_i.
    always_ff @(posedge rclk) begin
      rd_done_q <= re_i;
      if (re_i) begin
        rbank_q <= rbank;
      end
      if (rd_done_q) begin
        hold_q <= rdata_word;
      end
    end

    assign rdata_pad  = bank_rdata[rbank_q];
    assign rdata_word = rdata_pad[WIDTH-1:0];
    assign rdata_o    = rd_done_q ? rdata_word : hold_q;

    if (PadWidth > WIDTH) begin : g_pad
      logic [PadWidth-WIDTH-1:0] rdata_pad_unused;  // padding bits, never read
      assign rdata_pad_unused = rdata_pad[PadWidth-1:WIDTH];
    end

`ifndef SYNTHESIS
    // verilog_format: off  // keep each property on its own readable lines
    // At most one bank is accessed per port and cycle.
    a_one_bank_we :
    assert property (@(posedge wclk) $onehot0(bank_we));
    a_one_bank_re :
    assert property (@(posedge rclk) $onehot0(bank_re));
    // verilog_format: on
`endif
`endif
  end

  // Elaboration checks
  if (WIDTH < 1) begin : g_check_width
    $error("fa_ram_1r1w_2clk: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_check_depth
    $error("fa_ram_1r1w_2clk: DEPTH must be at least 2");
  end

`ifndef SYNTHESIS
  // The checks start at the second edge of their clock. A caller's flop whose asynchronous
  // reset is low from time zero sees no falling reset edge in simulation and keeps its random
  // initial value up to the first clock edge (in silicon the low reset level holds it from
  // power-up); a reset held low at that edge has reset every caller flop, so no access after
  // reset goes unchecked. The flags are simulation-only, with an initial value and no reset.
  // verilog_format: off  // keep each property on its own readable lines
  // Accesses stay inside the array (checked where DEPTH is not a power of two).
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_check_range
    /* verilator lint_off PROCASSINIT */
    bit wchk_armed = 1'b0;  // a wclk edge has passed
    always @(posedge wclk) wchk_armed <= 1'b1;
    bit rchk_armed = 1'b0;  // a rclk edge has passed
    always @(posedge rclk) rchk_armed <= 1'b1;
    /* verilator lint_on PROCASSINIT */
    a_waddr_in_range :
    assert property (@(posedge wclk) wchk_armed && we_i |-> 32'(waddr_i) < DEPTH);
    a_raddr_in_range :
    assert property (@(posedge rclk) rchk_armed && re_i |-> 32'(raddr_i) < DEPTH);
  end
  // verilog_format: on
`endif

endmodule
