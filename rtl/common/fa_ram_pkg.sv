// fa_ram_pkg: the macro tables of the ASAP7 platform and the elaboration-time choice of a
// macro for a RAM wrapper's array.
//
// Function: FA_RAM_FAKERAM7 lists the one-port fakeram7 macros (fa_ram_1p), FA_RAM_REGFILE
// the one-read one-write fakeregfile macros (fa_ram_1r1w_2clk), each entry with its words,
// bits and LEF size. fa_ram_pick_macro returns the entry of a table that holds a WIDTH x DEPTH
// array in the least placement area (footprints with their halo) with at most
// FA_RAM_MAX_BANKS depth banks, or the table's length when none does. Constant functions
// only: the wrappers call them at elaboration; nothing here is hardware.
// The wrappers instantiate the macros by entry index, so an entry's position in its table is
// the index in that wrapper's instance case.
package fa_ram_pkg;
  /* verilator lint_off UNUSEDPARAM */  // each wrapper uses its own table only

  // Largest array the flow builds from flops; above it a wrapper maps onto macros.
  localparam int unsigned FA_RAM_FLOW_MAX_BITS = 4096;
  // Read-data mux after the macro outputs: at most this many banks, so that macro clock to
  // output, the bank mux and the hold mux fit well inside one 500 MHz cycle.
  localparam int unsigned FA_RAM_MAX_BANKS = 8;
  // Placement halo on each side of a macro, in units of 10 nm (2 um).
  localparam longint unsigned FA_RAM_MACRO_HALO = 200;
  // Longest macro table.
  localparam int unsigned FA_RAM_TABLE_MAX = 9;

  // One macro: words, bits, and LEF size in units of 10 nm.
  typedef struct packed {
    int unsigned     depth;
    int unsigned     width;
    longint unsigned size_x;
    longint unsigned size_y;
  } fa_ram_macro_t;

  // Tables are written positionally, highest entry first (slang misreads index keys in an
  // assignment pattern of a packed array).
  typedef fa_ram_macro_t [FA_RAM_TABLE_MAX-1:0] fa_ram_table_t;

  // fakeram7 one-port macros (no write mask); entry m is fakeram7_<depth>x<width>.
  localparam int unsigned FA_RAM_FAKERAM7_NUM = 9;
  localparam fa_ram_table_t FA_RAM_FAKERAM7 = '{
      '{depth: 2048, width: 39, size_x: 2033, size_y: 16660},
      '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
      '{depth: 256, width: 34, size_x: 893, size_y: 4200},
      '{depth: 256, width: 32, size_x: 836, size_y: 4200},
      '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
      '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
      '{depth: 64, width: 28, size_x: 1463, size_y: 600},
      '{depth: 64, width: 25, size_x: 1311, size_y: 600},
      '{depth: 64, width: 21, size_x: 551, size_y: 1120}
  };

  // fakeregfile one-read one-write macros (separate clocks, write mask); entry m is
  // fakeregfile_<depth>x<width>. Unused entries are zero and never looked at.
  localparam int unsigned FA_RAM_REGFILE_NUM = 3;
  localparam fa_ram_table_t FA_RAM_REGFILE = '{
      '0,
      '0,
      '0,
      '0,
      '0,
      '0,
      '{depth: 128, width: 64, size_x: 836, size_y: 3360},
      '{depth: 64, width: 64, size_x: 836, size_y: 2800},
      '{depth: 32, width: 46, size_x: 608, size_y: 1680}
  };

  // Width slices and depth banks of a WIDTH x DEPTH array on macro m.
  /* verilator lint_off UNUSEDSIGNAL */  // each takes the one field it needs
  function automatic int unsigned fa_ram_cols(fa_ram_macro_t m, int unsigned width);
    return (width + m.width - 1) / m.width;
  endfunction

  function automatic int unsigned fa_ram_banks(fa_ram_macro_t m, int unsigned depth);
    return (depth + m.depth - 1) / m.depth;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The entry of tbl[0 .. num-1] that holds the array in the least placement area with at
  // most FA_RAM_MAX_BANKS banks; num when none does.
  function automatic int unsigned fa_ram_pick_macro(fa_ram_table_t tbl, int unsigned num,
                                                    int unsigned width, int unsigned depth);
    int unsigned     best;
    longint unsigned best_area;
    int unsigned     cols;
    int unsigned     banks;
    longint unsigned area;
    best      = num;
    best_area = 0;
    for (int unsigned m = 0; m < num; m++) begin
      cols = fa_ram_cols(tbl[m], width);
      banks = fa_ram_banks(tbl[m], depth);
      area  = longint'(cols) * longint'(banks) * (tbl[m].size_x + 2 * FA_RAM_MACRO_HALO) *
          (tbl[m].size_y + 2 * FA_RAM_MACRO_HALO);
      if (banks <= FA_RAM_MAX_BANKS && (best == num || area < best_area)) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  /* verilator lint_on UNUSEDPARAM */
endpackage
