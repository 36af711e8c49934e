// Single-port synchronous RAM wrapper.
//
// Function: DEPTH words of WIDTH bits behind one port. With en_i high, we_i high writes wdata_i
// at addr_i; we_i low reads addr_i.
// Latency: read data on rdata_o one clk edge after the read; rdata_o then holds until the next
// access. After a write rdata_o is undefined (X in simulation), as in the one-port macros.
// Handshake: none; an access is accepted in every cycle.
// Reset: none; the array and rdata_o are not reset and start unknown.
// Implementation: the single point where a one-port array maps to a technology macro. Without
// FA_RAM_MACROS, and with it for arrays of at most 4,096 bits, a behavioural array. With
// FA_RAM_MACROS, a larger array is tiled onto ASAP7 fakeram7 macros (one port, no write mask,
// read data one edge after the read): width slices side by side, the last one padded; depth
// banks selected by the upper address bits, the read bank registered with the read so that
// the read-data mux follows the macro outputs in the next cycle. The macros keep no output
// after the read cycle, so a hold register keeps rdata_o until the next access; the latency
// stays one edge. A shape that needs more than MaxBanks banks stops elaboration.
module fa_ram_1p #(
    parameter int unsigned WIDTH,
    parameter int unsigned DEPTH
) (
    // Clock
    input  logic                     clk,
    // Access port
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef FA_RAM_MACROS
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam bit UseMacros = (WIDTH * DEPTH > fa_ram_pkg::FA_RAM_FLOW_MAX_BITS);
  // The macro of fa_ram_pkg::FA_RAM_FAKERAM7 for this shape (fa_ram_pkg::fa_ram_pick_macro).
  localparam int unsigned NumMacros = fa_ram_pkg::FA_RAM_FAKERAM7_NUM;
  localparam int unsigned MaxBanks = fa_ram_pkg::FA_RAM_MAX_BANKS;
  localparam int unsigned Picked = fa_ram_pkg::fa_ram_pick_macro(
      fa_ram_pkg::FA_RAM_FAKERAM7, NumMacros, WIDTH, DEPTH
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

    always_ff @(posedge clk) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // A write leaves rdata_o undefined; the model makes it X so that a caller relying on it
    // fails in simulation.
    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
`ifndef SYNTHESIS
      if (en_i && we_i) begin
        rdata_q <= 'x;
      end
`endif
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
`ifdef FA_RAM_MACROS
    // -------------------------------------------------------------------------------------------
    // Tiling onto fakeram7 macros
    // -------------------------------------------------------------------------------------------
    localparam int unsigned Macro = (Picked < NumMacros) ? Picked : 0;
    localparam int unsigned MacroWidth = fa_ram_pkg::FA_RAM_FAKERAM7[Macro].width;
    localparam int unsigned MacroDepth = fa_ram_pkg::FA_RAM_FAKERAM7[Macro].depth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Cols = fa_ram_pkg::fa_ram_cols(
        fa_ram_pkg::FA_RAM_FAKERAM7[Macro], WIDTH
    );
    localparam int unsigned Banks = fa_ram_pkg::fa_ram_banks(
        fa_ram_pkg::FA_RAM_FAKERAM7[Macro], DEPTH
    );
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    typedef logic [PadWidth-1:0] pad_t;  // one word across all width slices

    pad_t                      wdata_pad;
    logic [MacroAddrWidth-1:0] addr_word;
    logic [     BankWidth-1:0] bank;
    logic                      rd;  // read access this cycle
    logic [         Banks-1:0] bank_ce;
    pad_t [         Banks-1:0] bank_rdata;
    logic [     BankWidth-1:0] rbank_q;  // bank of the last read
    logic                      rd_done_q;  // the macros show a read word in this cycle
    pad_t                      rdata_pad;
    logic [         WIDTH-1:0] rdata_word;
    logic [         WIDTH-1:0] hold_q;  // last read word, kept after its read cycle

    if (Picked >= NumMacros) begin : g_check_map
      $error(
          "fa_ram_1p: no macro mapping for a %0d x %0d array (over %0d banks)",
          DEPTH,
          WIDTH,
          MaxBanks
      );
    end

    // Padding bits of the last slice are written as zero and never read.
    assign wdata_pad = pad_t'(wdata_i);
    assign rd        = en_i && !we_i;

    if (Banks > 1) begin : g_bank_addr
      assign addr_word = addr_i[MacroAddrWidth-1:0];
      assign bank      = addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : g_one_bank
      assign addr_word = MacroAddrWidth'(addr_i);
      assign bank      = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign bank_ce[b] = en_i && (bank == BankWidth'(b));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Macro)
          0: begin : g_ram_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_ram_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          2: begin : g_ram_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          3: begin : g_ram_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          4: begin : g_ram_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          5: begin : g_ram_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          6: begin : g_ram_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          7: begin : g_ram_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_ram_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce[b]),
                .we_in  (we_i),
                .addr_in(addr_word),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (bank_rdata[b][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // The bank register and the read flag follow the read into the macro's output cycle; the
    // hold register takes the word in that cycle, so rdata_o keeps it until the next access.
    // rd_done_q has no reset (the wrapper has none): before the first read it only selects
    // between two undefined words, and from the first clk edge on it follows the reads.
    always_ff @(posedge clk) begin
      rd_done_q <= rd;
      if (rd) begin
        rbank_q <= bank;
      end
      if (rd_done_q) begin
        hold_q <= rdata_word;
      end
`ifndef SYNTHESIS
      // As in the behavioural model, a write leaves rdata_o X in simulation.
      if (en_i && we_i) begin
        hold_q <= 'x;
      end
`endif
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
    // At most one bank is enabled per cycle.
    a_one_bank_ce :
    assert property (@(posedge clk) $onehot0(bank_ce));
    // verilog_format: on
`endif
`endif
  end

  // Elaboration checks
  if (WIDTH < 1) begin : g_check_width
    $error("fa_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_check_depth
    $error("fa_ram_1p: DEPTH must be at least 2");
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
    bit chk_armed = 1'b0;  // a clk edge has passed
    always @(posedge clk) chk_armed <= 1'b1;
    /* verilator lint_on PROCASSINIT */
    a_addr_in_range :
    assert property (@(posedge clk) chk_armed && en_i |-> 32'(addr_i) < DEPTH);
  end
  // verilog_format: on
`endif

endmodule
