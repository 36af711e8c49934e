// Shared helpers of the RAM wrapper unit tests: random numbers, the reference array, the
// expected macro tiling and its check, and the coverage check of reads per depth bank.
//
// The expected tiling is computed here on its own from the rule of the common-cells
// specification (RAM wrappers): among the platform macros of the wrapper's kind, the one whose
// tiles (width slices times depth banks, each macro footprint grown by the 2 um placement
// halo on every side) cover the least area, among those needing at most eight depth banks.
// Macro shapes and LEF sizes (um) are typed in from the platform's LEF views.
package fa_ram_tb_pkg;

  // One macro of the platform: words, bits, LEF width and height in um.
  typedef struct {
    int  depth;
    int  width;
    real size_x;
    real size_y;
  } macro_t;

  // A tiling: macro shape, width slices, depth banks.
  typedef struct {
    int depth;
    int width;
    int cols;
    int banks;
  } tiling_t;

  localparam real HaloUm = 2.0;
  localparam int MaxBanks = 8;
  localparam int NumRegfiles = 3;
  localparam int NumFakerams = 9;

  // fakeregfile macros (one write port, one read port, two clocks, write mask).
  function automatic macro_t regfile(int i);
    case (i)
      0: return '{depth: 32, width: 46, size_x: 6.080, size_y: 16.800};
      1: return '{depth: 64, width: 64, size_x: 8.360, size_y: 28.000};
      default: return '{depth: 128, width: 64, size_x: 8.360, size_y: 33.600};
    endcase
  endfunction

  // fakeram7 macros (one port, no write mask).
  function automatic macro_t fakeram(int i);
    case (i)
      0: return '{depth: 64, width: 21, size_x: 5.510, size_y: 11.200};
      1: return '{depth: 64, width: 25, size_x: 13.110, size_y: 6.000};
      2: return '{depth: 64, width: 28, size_x: 14.630, size_y: 6.000};
      3: return '{depth: 64, width: 256, size_x: 33.250, size_y: 46.800};
      4: return '{depth: 128, width: 64, size_x: 16.720, size_y: 21.600};
      5: return '{depth: 256, width: 32, size_x: 8.360, size_y: 42.000};
      6: return '{depth: 256, width: 34, size_x: 8.930, size_y: 42.000};
      7: return '{depth: 256, width: 256, size_x: 33.250, size_y: 84.000};
      default: return '{depth: 2048, width: 39, size_x: 20.330, size_y: 166.600};
    endcase
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Expected tiling of a depth x width array; banks = 0 when no macro fits.
  function automatic tiling_t expect_tiling(bit one_port, int depth, int width);
    tiling_t best;
    real     best_area;
    macro_t  m;
    int      n;
    best      = '{depth: 0, width: 0, cols: 0, banks: 0};
    best_area = 0.0;
    n         = one_port ? NumFakerams : NumRegfiles;
    for (int i = 0; i < n; i++) begin
      int  cols;
      int  banks;
      real area;
      m     = one_port ? fakeram(i) : regfile(i);
      cols  = ceil_div(width, m.width);
      banks = ceil_div(depth, m.depth);
      area  = real'(cols * banks) * (m.size_x + 2.0 * HaloUm) * (m.size_y + 2.0 * HaloUm);
      if (banks <= MaxBanks && (best.banks == 0 || area < best_area)) begin
        best      = '{depth: m.depth, width: m.width, cols: cols, banks: banks};
        best_area = area;
      end
    end
    return best;
  endfunction

  // xorshift32 step
  function automatic bit [31:0] xs32(bit [31:0] s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  // Widest word the random stream fills.
  localparam int MaxWidth = 1024;

  // Next address of a DEPTH-word array, wrapping at its end.
  function automatic int unsigned next_addr(int unsigned a, int unsigned depth);
    return (a == depth - 1) ? 0 : a + 1;
  endfunction

  // Tiling of the wrapper under test against the expected one: "" when they agree, else the
  // failure text.
  function automatic string tiling_mismatch(tiling_t exp, int macro_depth, int macro_width,
                                            int cols, int banks);
    if (exp.banks == 0) return "no macro tiling expected for this shape";
    if (macro_depth == exp.depth && macro_width == exp.width && cols == exp.cols &&
        banks == exp.banks)
      return "";
    return $sformatf(
        "tiling %0d x (%0dx%0d) x %0d banks, expected %0d x (%0dx%0d) x %0d banks",
        cols,
        macro_depth,
        macro_width,
        banks,
        exp.cols,
        exp.depth,
        exp.width,
        exp.banks
    );
  endfunction

  // Coverage of the reads: "" when every bank had at least min_reads, else the failure text.
  function automatic string bank_reads_short(int unsigned bank_reads[], int unsigned min_reads);
    foreach (bank_reads[b]) begin
      if (bank_reads[b] < min_reads)
        return $sformatf("only %0d reads checked in bank %0d", bank_reads[b], b);
    end
    return "";
  endfunction

  // One xorshift32 random stream, seeded from the test seed and a per-stream salt.
  class rng_c;
    bit [31:0] state;

    function new(int unsigned seed, bit [31:0] salt, bit [31:0] mult);
      state = salt ^ (seed * mult);
      if (state == 0) state = 1;
    endfunction

    function int unsigned below(int unsigned n);
      state = xs32(state);
      return state % n;
    endfunction

    // A word of random bits: one draw per 32 bits, the first draw in the highest bits; the
    // caller keeps the low bits of its width.
    function bit [MaxWidth-1:0] bits(int unsigned width);
      bit [MaxWidth-1:0] w = '0;
      for (int unsigned i = 0; i < width; i += 32) begin
        state = xs32(state);
        w     = {w[MaxWidth-33:0], state};
      end
      return w;
    endfunction
  endclass

  // Reference array: the word, whether it was ever written, and the time of its last write.
  class ref_mem_c #(
      int unsigned WIDTH = 8,
      int unsigned DEPTH = 2
  );
    logic    [WIDTH-1:0] mem  [DEPTH];
    bit                  set  [DEPTH];
    realtime             wtime[DEPTH];

    function new();
      foreach (set[i]) set[i] = 1'b0;
    endfunction

    function void write(int unsigned a, logic [WIDTH-1:0] w, realtime t);
      mem[a]   = w;
      set[a]   = 1'b1;
      wtime[a] = t;
    endfunction
  endclass

endpackage
