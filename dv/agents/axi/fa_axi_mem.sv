// AXI4 subordinate memory model (testbench only).
//
// Sparse byte-addressed memory behind plain AXI4 signals. Latency is drawn per transaction in
// [lat_min, lat_max] and counts from the AR or AW handshake to the first R beat or to the B
// handshake (B never before the cycle after WLAST). AWREADY, WREADY and ARREADY are random
// with a per-channel percentage. R beats can return out of order across IDs (rd_reorder) and
// interleaved between IDs (rd_interleave); B responses out of order across IDs (wr_reorder).
// Within one ID, order is always kept. Address windows give SLVERR or DECERR: an erroring read
// still returns all its beats, an erroring write consumes its data and leaves memory alone.
// Half-throughput mode 1 moves at most one data beat (R or W) every second cycle overall;
// mode 2 does so per channel. An R beat once valid is held until RREADY, a B until BREADY.
// W beats may come before their AW and are buffered; with aw_after_w (+axi_aw_after_w) AWREADY
// rises only once the first W beat of the next write has been accepted, as a subordinate may
// do under the AXI4 write dependency rules. Read data is taken from memory when the beat is
// presented. Protocol checks live in the embedded monitor u_mon (see fa_axi_mon).
// Statistics count bytes per ID, per AxQOS and per statistics window, and beats per cycle.
// B hold windows (add_b_hold_window): the B of a write to such a window is not sent until the
// window is released; the B responses of other writes pass it (a stalled target for one port).
// R hold windows (add_r_hold_window) do the same for the R beats of reads from a window.
// Reset drops every open transaction and keeps memory contents, knobs and statistics.
// Cycle numbers count rising edges of clk from time 0, as in fa_axi_mon.
module fa_axi_mem #(
    parameter int ADDR_W = 64,
    parameter int DATA_W = 128,
    parameter int ID_W = 6,
    parameter int MAX_BURST_BYTES = 256
) (
    input  logic                clk,
    input  logic                rst_n,
    // AW channel
    input  logic [    ID_W-1:0] s_awid,
    input  logic [  ADDR_W-1:0] s_awaddr,
    input  logic [         7:0] s_awlen,
    input  logic [         2:0] s_awsize,
    input  logic [         1:0] s_awburst,
    input  logic [         3:0] s_awcache,
    input  logic [         2:0] s_awprot,
    input  logic [         3:0] s_awqos,
    input  logic                s_awvalid,
    output logic                s_awready,
    // W channel
    input  logic [  DATA_W-1:0] s_wdata,
    input  logic [DATA_W/8-1:0] s_wstrb,
    input  logic                s_wlast,
    input  logic                s_wvalid,
    output logic                s_wready,
    // B channel
    output logic [    ID_W-1:0] s_bid,
    output logic [         1:0] s_bresp,
    output logic                s_bvalid,
    input  logic                s_bready,
    // AR channel
    input  logic [    ID_W-1:0] s_arid,
    input  logic [  ADDR_W-1:0] s_araddr,
    input  logic [         7:0] s_arlen,
    input  logic [         2:0] s_arsize,
    input  logic [         1:0] s_arburst,
    input  logic [         3:0] s_arcache,
    input  logic [         2:0] s_arprot,
    input  logic [         3:0] s_arqos,
    input  logic                s_arvalid,
    output logic                s_arready,
    // R channel
    output logic [    ID_W-1:0] s_rid,
    output logic [  DATA_W-1:0] s_rdata,
    output logic [         1:0] s_rresp,
    output logic                s_rlast,
    output logic                s_rvalid,
    input  logic                s_rready
);

  localparam int NB = DATA_W / 8;
  localparam int NID = 1 << ID_W;
  localparam int OFS_W = $clog2(NB);
  localparam int NQOS = 16;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Error-window kinds.
  localparam int WIN_READ = 1;
  localparam int WIN_WRITE = 2;

  // Half-throughput modes.
  localparam int HALF_OFF = 0;
  localparam int HALF_OVERALL = 1;
  localparam int HALF_PER_CHANNEL = 2;

  if (DATA_W < 32 || DATA_W > 1024 || (DATA_W & (DATA_W - 1)) != 0) begin : g_bad_data_w
    $error("fa_axi_mem: DATA_W must be a power of two in [32, 1024]");
  end
  if (ID_W < 1 || ID_W > 10) begin : g_bad_id_w
    $error("fa_axi_mem: ID_W must be in [1, 10]");
  end

  typedef bit [ADDR_W-1:0] addr_t;
  typedef bit [7:0] byte_q_t[$];

  // An accepted read or write burst.
  typedef struct {
    bit [ID_W-1:0]   id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    bit [3:0]        qos;
    longint unsigned ready_cyc;
    bit [1:0]        resp;
  } txn_t;

  // A W beat waiting for its AW.
  typedef struct {
    bit [DATA_W-1:0]   data;
    bit [DATA_W/8-1:0] strb;
  } wbeat_t;

  // A B response waiting to be sent.
  typedef struct {
    bit [ID_W-1:0]   id;
    bit [1:0]        resp;
    longint unsigned ready_cyc;
    addr_t           addr;
  } bresp_t;

  typedef struct {
    addr_t       base;
    addr_t       size;
    bit [1:0]    resp;
    int unsigned kind;
  } err_win_t;

  typedef struct {
    addr_t base;
    addr_t size;
  } stat_win_t;

  // ---------------------------------------------------------------------------------------
  // Knobs: set directly or through the set_* functions, at any time.
  // ---------------------------------------------------------------------------------------
  int unsigned lat_min = 10;
  int unsigned lat_max = 40;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned ar_ready_pct = 100;
  bit rd_reorder = 1'b0;
  bit rd_interleave = 1'b0;
  bit wr_reorder = 1'b0;
  int unsigned half_tput = HALF_OFF;
  bit uninit_pattern = 1'b0;  // unwritten bytes read as an address hash, not 0
  bit aw_after_w = 1'b0;  // AWREADY only after the first W beat of that write was accepted
  err_win_t err_wins[$];
  stat_win_t stat_wins[$];
  stat_win_t b_hold_wins[$];
  stat_win_t r_hold_wins[$];

  // ---------------------------------------------------------------------------------------
  // State.
  // ---------------------------------------------------------------------------------------
  bit [7:0] mem[addr_t];
  bit [31:0] rng = 32'h2545_f491;
  longint unsigned cyc = 0;
  txn_t rd_q[$];
  txn_t aw_q[$];
  wbeat_t wb_q[$];
  bresp_t b_q[$];
  int rd_cur = -1;  // index in rd_q of the burst on R when not interleaving
  bit r_prio = 1'b0;  // half mode 1: R goes first on the next free beat slot

  // Statistics, cleared by stats_clear().
  longint unsigned st_cycles = 0;
  longint unsigned st_r_beats = 0;
  longint unsigned st_w_beats = 0;
  longint unsigned st_cyc_beats[3];  // cycles with 0, 1 and 2 data beats
  longint unsigned st_r_bytes_id[NID];
  longint unsigned st_w_bytes_id[NID];
  longint unsigned st_r_bytes_qos[NQOS];
  longint unsigned st_w_bytes_qos[NQOS];
  longint unsigned st_r_bytes_win[$];
  longint unsigned st_w_bytes_win[$];
  longint unsigned st_r_err = 0;
  longint unsigned st_b_err = 0;

  // ---------------------------------------------------------------------------------------
  // Random numbers: xorshift32, private to this model so other random calls do not shift it.
  // ---------------------------------------------------------------------------------------
  function automatic bit [31:0] rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  function automatic bit rand_pct(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Knob setters.
  // ---------------------------------------------------------------------------------------
  function automatic void set_seed(int unsigned seed);
    rng = (seed == 0) ? 32'h2545_f491 : seed;
  endfunction

  function automatic void set_latency(int unsigned min_cyc, int unsigned max_cyc);
    lat_min = (min_cyc < 1) ? 1 : min_cyc;
    lat_max = (max_cyc < lat_min) ? lat_min : max_cyc;
  endfunction

  function automatic void set_ready_pct(int unsigned ar_pct, int unsigned aw_pct,
                                        int unsigned w_pct);
    ar_ready_pct = ar_pct;
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
  endfunction

  function automatic void set_reorder(bit rd_ooo, bit rd_ilv, bit wr_ooo);
    rd_reorder = rd_ooo;
    rd_interleave = rd_ilv;
    wr_reorder = wr_ooo;
  endfunction

  function automatic void set_half_tput(int unsigned mode);
    half_tput = mode;
  endfunction

  function automatic void set_aw_after_w(bit on);
    aw_after_w = on;
  endfunction

  initial begin
    if ($test$plusargs("axi_aw_after_w")) aw_after_w = 1'b1;
  end

  // Unique-ID check and RREADY/BREADY check of the embedded monitor.
  function automatic void set_checks(bit unique_id, bit ready_high);
    u_mon.chk_unique_id  = unique_id;
    u_mon.chk_ready_high = ready_high;
  endfunction

  // kind: 1 reads, 2 writes, 3 both. A burst that touches any byte of the window errs.
  function automatic void add_err_window(addr_t base, addr_t size, bit [1:0] resp,
                                         int unsigned kind);
    err_wins.push_back('{base: base, size: size, resp: resp, kind: kind});
  endfunction

  function automatic void clear_err_windows();
    err_wins.delete();
  endfunction

  // B responses of writes to [base, base + size) wait until clear_b_hold_windows().
  function automatic void add_b_hold_window(addr_t base, addr_t size);
    b_hold_wins.push_back('{base: base, size: size});
  endfunction

  function automatic void clear_b_hold_windows();
    b_hold_wins.delete();
  endfunction

  function automatic bit b_held(addr_t a);
    foreach (b_hold_wins[w]) begin
      if (a >= b_hold_wins[w].base && a - b_hold_wins[w].base < b_hold_wins[w].size) return 1'b1;
    end
    return 1'b0;
  endfunction

  // R beats of reads from [base, base + size) wait until clear_r_hold_windows(); a burst
  // already on R finishes first.
  function automatic void add_r_hold_window(addr_t base, addr_t size);
    r_hold_wins.push_back('{base: base, size: size});
  endfunction

  function automatic void clear_r_hold_windows();
    r_hold_wins.delete();
  endfunction

  function automatic bit r_held(addr_t a);
    foreach (r_hold_wins[w]) begin
      if (a >= r_hold_wins[w].base && a - r_hold_wins[w].base < r_hold_wins[w].size) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Returns the index of the new window for stats_win_bytes().
  function automatic int add_stat_window(addr_t base, addr_t size);
    stat_wins.push_back('{base: base, size: size});
    st_r_bytes_win.push_back(0);
    st_w_bytes_win.push_back(0);
    return stat_wins.size() - 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Backdoor access. Multi-byte values are little-endian.
  // ---------------------------------------------------------------------------------------
  function automatic bit [7:0] uninit_byte(addr_t a);
    bit [31:0] h;
    if (!uninit_pattern) return 8'h00;
    h = a[31:0] ^ 32'(a >> 32);
    h = h * 32'h9e37_79b1;
    return h[31:24];
  endfunction

  function automatic void bd_write_byte(addr_t a, bit [7:0] b);
    mem[a] = b;
  endfunction

  function automatic bit [7:0] bd_read_byte(addr_t a);
    if (mem.exists(a)) return mem[a];
    return uninit_byte(a);
  endfunction

  function automatic bit bd_written(addr_t a);
    return mem.exists(a) != 0;
  endfunction

  function automatic void bd_write(addr_t a, byte_q_t data);
    foreach (data[i]) mem[a+addr_t'(i)] = data[i];
  endfunction

  function automatic byte_q_t bd_read(addr_t a, int unsigned len);
    byte_q_t q;
    for (int unsigned i = 0; i < len; i++) q.push_back(bd_read_byte(a + addr_t'(i)));
    return q;
  endfunction

  function automatic void bd_write32(addr_t a, bit [31:0] v);
    for (int i = 0; i < 4; i++) mem[a+addr_t'(i)] = v[8*i+:8];
  endfunction

  function automatic bit [31:0] bd_read32(addr_t a);
    bit [31:0] v;
    for (int i = 0; i < 4; i++) v[8*i+:8] = bd_read_byte(a + addr_t'(i));
    return v;
  endfunction

  function automatic void bd_write64(addr_t a, bit [63:0] v);
    for (int i = 0; i < 8; i++) mem[a+addr_t'(i)] = v[8*i+:8];
  endfunction

  function automatic bit [63:0] bd_read64(addr_t a);
    bit [63:0] v;
    for (int i = 0; i < 8; i++) v[8*i+:8] = bd_read_byte(a + addr_t'(i));
    return v;
  endfunction

  function automatic void bd_fill(addr_t a, int unsigned len, bit [7:0] value);
    for (int unsigned i = 0; i < len; i++) mem[a+addr_t'(i)] = value;
  endfunction

  // Fills with a byte stream from xorshift32 seeded by seed (its own generator, not rng).
  function automatic void bd_fill_random(addr_t a, int unsigned len, int unsigned seed);
    bit [31:0] s = (seed == 0) ? 32'h1 : seed;
    for (int unsigned i = 0; i < len; i++) begin
      s ^= s << 13;
      s ^= s >> 17;
      s ^= s << 5;
      mem[a+addr_t'(i)] = s[7:0];
    end
  endfunction

  // Returns the number of mismatching bytes and prints the first max_print of them.
  function automatic int unsigned bd_compare(addr_t a, byte_q_t expected,
                                             int unsigned max_print = 8);
    int unsigned n = 0;
    foreach (expected[i]) begin
      bit [7:0] got = bd_read_byte(a + addr_t'(i));
      if (got != expected[i]) begin
        if (n < max_print) begin
          $display("%m: byte 0x%0h is 0x%02h, expected 0x%02h", a + addr_t'(i), got, expected[i]);
        end
        n++;
      end
    end
    return n;
  endfunction

  function automatic void bd_clear();
    mem.delete();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Statistics.
  // ---------------------------------------------------------------------------------------
  function automatic void stats_clear();
    st_cycles  = 0;
    st_r_beats = 0;
    st_w_beats = 0;
    st_r_err   = 0;
    st_b_err   = 0;
    foreach (st_cyc_beats[i]) st_cyc_beats[i] = 0;
    foreach (st_r_bytes_id[i]) st_r_bytes_id[i] = 0;
    foreach (st_w_bytes_id[i]) st_w_bytes_id[i] = 0;
    foreach (st_r_bytes_qos[i]) st_r_bytes_qos[i] = 0;
    foreach (st_w_bytes_qos[i]) st_w_bytes_qos[i] = 0;
    foreach (st_r_bytes_win[i]) st_r_bytes_win[i] = 0;
    foreach (st_w_bytes_win[i]) st_w_bytes_win[i] = 0;
  endfunction

  // Bytes moved inside statistics window w: reads (is_write 0) or writes (1).
  function automatic longint unsigned stats_win_bytes(int w, bit is_write);
    return is_write ? st_w_bytes_win[w] : st_r_bytes_win[w];
  endfunction

  function automatic void stats_count_bytes(bit is_write, bit [ID_W-1:0] id, bit [3:0] qos,
                                            addr_t a, bit [NB-1:0] lanes);
    int unsigned n = $countones(lanes);
    if (is_write) begin
      st_w_bytes_id[id] += 64'(n);
      st_w_bytes_qos[qos] += 64'(n);
    end else begin
      st_r_bytes_id[id] += 64'(n);
      st_r_bytes_qos[qos] += 64'(n);
    end
    foreach (stat_wins[w]) begin
      for (int l = 0; l < NB; l++) begin
        addr_t b = a + addr_t'(l);
        if (lanes[l] && b >= stat_wins[w].base && b - stat_wins[w].base < stat_wins[w].size) begin
          if (is_write) st_w_bytes_win[w]++;
          else st_r_bytes_win[w]++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Burst helpers.
  // ---------------------------------------------------------------------------------------
  function automatic addr_t beat_base(addr_t a, int unsigned beat);
    addr_t aligned = a & ~(addr_t'(NB) - 1);
    return aligned + addr_t'(beat) * addr_t'(NB);
  endfunction

  // Byte lanes addressed by a beat: all but those below the start address on beat 0.
  function automatic bit [NB-1:0] beat_lanes(bit [OFS_W-1:0] ofs, int unsigned beat);
    bit [NB-1:0] lanes = '1;
    if (beat == 0) lanes = lanes << ofs;
    return lanes;
  endfunction

  function automatic bit [1:0] window_resp(addr_t a, int unsigned len, int unsigned kind);
    addr_t first = a;
    addr_t last = beat_base(a, len) + addr_t'(NB) - 1;
    foreach (err_wins[w]) begin
      if ((err_wins[w].kind & kind) != 0 && first < err_wins[w].base + err_wins[w].size &&
          last >= err_wins[w].base) begin
        return err_wins[w].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit [DATA_W-1:0] read_beat(addr_t a, int unsigned beat);
    bit [DATA_W-1:0] d;
    addr_t base = beat_base(a, beat);
    for (int l = 0; l < NB; l++) d[8*l+:8] = bd_read_byte(base + addr_t'(l));
    return d;
  endfunction

  function automatic void write_beat(txn_t t, wbeat_t wb);
    addr_t base = beat_base(t.addr, t.beat);
    bit [NB-1:0] lanes = wb.strb & beat_lanes(t.addr[OFS_W-1:0], t.beat);
    if (t.resp == RESP_OKAY) begin
      for (int l = 0; l < NB; l++) begin
        if (lanes[l]) mem[base+addr_t'(l)] = wb.data[8*l+:8];
      end
    end
    stats_count_bytes(1'b1, t.id, t.qos, base, lanes);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Channel processes, called once per rising edge in this order.
  // ---------------------------------------------------------------------------------------
  function automatic void accept_addr();
    txn_t t;
    if (s_awvalid && s_awready) begin
      t = '{
          id: s_awid,
          addr: s_awaddr,
          len: 32'(s_awlen),
          beat: 0,
          qos: s_awqos,
          ready_cyc: cyc + longint'(rand_range(lat_min, lat_max)),
          resp: RESP_OKAY
      };
      t.resp = window_resp(t.addr, t.len, WIN_WRITE);
      aw_q.push_back(t);
    end
    if (s_arvalid && s_arready) begin
      t = '{
          id: s_arid,
          addr: s_araddr,
          len: 32'(s_arlen),
          beat: 0,
          qos: s_arqos,
          ready_cyc: cyc + longint'(rand_range(lat_min, lat_max)),
          resp: RESP_OKAY
      };
      t.resp = window_resp(t.addr, t.len, WIN_READ);
      rd_q.push_back(t);
    end
  endfunction

  // Pairs buffered W beats with accepted AWs in order; a complete burst queues its B.
  function automatic void retire_w();
    if (s_wvalid && s_wready) wb_q.push_back('{data: s_wdata, strb: s_wstrb});
    while (aw_q.size() != 0 && wb_q.size() != 0) begin
      write_beat(aw_q[0], wb_q.pop_front());
      aw_q[0].beat++;
      if (aw_q[0].beat == aw_q[0].len + 1) begin
        b_q.push_back('{id: aw_q[0].id, resp: aw_q[0].resp,
                      ready_cyc: (aw_q[0].ready_cyc > cyc) ? aw_q[0].ready_cyc : cyc + 1,
                      addr: aw_q[0].addr});
        void'(aw_q.pop_front());
      end
    end
  endfunction

  // Index of a queue entry that may go next, or -1. An entry is a candidate when it is ready
  // by the next cycle and is the oldest entry of its ID. Without reorder only the head counts.
  function automatic int pick_rd();
    int cand[$];
    bit [NID-1:0] seen = '0;
    foreach (rd_q[i]) begin
      // A held read is skipped; with holds the oldest ready read of another ID goes.
      if (r_hold_wins.size() != 0 && r_held(rd_q[i].addr)) begin
        seen[rd_q[i].id] = 1'b1;
        continue;
      end
      if (!seen[rd_q[i].id] && rd_q[i].ready_cyc <= cyc + 1) cand.push_back(i);
      seen[rd_q[i].id] = 1'b1;
      if (!rd_reorder) break;
    end
    if (cand.size() == 0) return -1;
    return cand[rand_range(0, cand.size()-1)];
  endfunction

  function automatic int pick_b();
    int cand[$];
    bit [NID-1:0] seen = '0;
    foreach (b_q[i]) begin
      // A held response is skipped; with holds the oldest ready response of another ID goes.
      if (b_hold_wins.size() != 0 && b_held(b_q[i].addr)) begin
        seen[b_q[i].id] = 1'b1;
        continue;
      end
      if (!seen[b_q[i].id] && b_q[i].ready_cyc <= cyc + 1) cand.push_back(i);
      seen[b_q[i].id] = 1'b1;
      if (!wr_reorder) break;
    end
    if (cand.size() == 0) return -1;
    return cand[rand_range(0, cand.size()-1)];
  endfunction

  // Called after an R handshake: advance the burst, drop it after its last beat.
  function automatic void retire_r();
    int i = rd_cur;
    stats_count_bytes(1'b0, rd_q[i].id, rd_q[i].qos, beat_base(rd_q[i].addr, rd_q[i].beat),
                      beat_lanes(rd_q[i].addr[OFS_W-1:0], rd_q[i].beat));
    if (rd_q[i].resp != RESP_OKAY) st_r_err++;
    rd_q[i].beat++;
    if (rd_q[i].beat == rd_q[i].len + 1) begin
      rd_q.delete(i);
      rd_cur = -1;
    end
  endfunction

  function automatic void present_r(int i);
    rd_cur = i;
    s_rvalid <= 1'b1;
    s_rid    <= rd_q[i].id;
    s_rdata  <= read_beat(rd_q[i].addr, rd_q[i].beat);
    s_rresp  <= rd_q[i].resp;
    s_rlast  <= (rd_q[i].beat == rd_q[i].len);
  endfunction

  // Drives R and WREADY for the next cycle. rd_cur stays on a burst in progress unless
  // interleaving is on.
  function automatic void drive_data(bit r_hs, bit w_hs);
    int i;
    bit r_busy = s_rvalid && !s_rready;
    bit r_ok = 1'b1;
    bit w_ok = 1'b1;
    bit r_go = 1'b0;
    if (half_tput == HALF_OVERALL) begin
      r_ok = !(r_hs || w_hs);
      w_ok = !(r_hs || w_hs) && !r_busy;
    end else if (half_tput == HALF_PER_CHANNEL) begin
      r_ok = !r_hs;
      w_ok = !w_hs;
    end
    s_wready <= w_ok && rand_pct(w_ready_pct);
    if (r_busy) return;
    s_rvalid <= 1'b0;
    if (!r_ok) return;
    if (rd_cur >= 0 && !rd_interleave) i = rd_cur;
    else i = pick_rd();
    if (i < 0) return;
    if (half_tput == HALF_OVERALL) begin
      // One beat slot: give it to R unless W is waiting and it is W's turn.
      r_go = r_prio || !s_wvalid;
      if (!r_go) return;
      s_wready <= 1'b0;
    end
    present_r(i);
  endfunction

  function automatic void drive_b(bit b_hs);
    int i;
    if (s_bvalid && !b_hs) return;
    s_bvalid <= 1'b0;
    i = pick_b();
    if (i < 0) return;
    s_bvalid <= 1'b1;
    s_bid    <= b_q[i].id;
    s_bresp  <= b_q[i].resp;
    if (b_q[i].resp != RESP_OKAY) st_b_err++;
    b_q.delete(i);
  endfunction

  function automatic void reset_state();
    rd_q.delete();
    aw_q.delete();
    wb_q.delete();
    b_q.delete();
    rd_cur = -1;
    r_prio = 1'b0;
    s_awready <= 1'b0;
    s_wready  <= 1'b0;
    s_arready <= 1'b0;
    s_bvalid  <= 1'b0;
    s_bid     <= '0;
    s_bresp   <= RESP_OKAY;
    s_rvalid  <= 1'b0;
    s_rid     <= '0;
    s_rdata   <= '0;
    s_rresp   <= RESP_OKAY;
    s_rlast   <= 1'b0;
  endfunction

  // Counts falling edges of rst_n, so that a reset pulse between two clock edges is seen.
  int unsigned rst_events = 0;
  initial begin
    forever begin
      @(negedge rst_n);
      rst_events++;
    end
  end

  // One pass per rising edge, also during reset so that cycle numbers stay aligned with other
  // models. All decisions read the values sampled at the edge; outputs for the next cycle are
  // written with nonblocking assignments. Reset takes effect at the first rising edge with
  // rst_n low (or after a shorter pulse); the design under reset ignores the outputs anyway.
  initial begin
    bit r_hs;
    bit w_hs;
    bit b_hs;
    int unsigned rst_seen;
    rst_seen = 0;
    stats_clear();
    reset_state();
    forever begin
      @(posedge clk);
      cyc++;
      if (!rst_n || rst_events != rst_seen) begin
        rst_seen = rst_events;
        reset_state();
      end else begin
        r_hs = s_rvalid && s_rready;
        w_hs = s_wvalid && s_wready;
        b_hs = s_bvalid && s_bready;
        st_cycles++;
        st_cyc_beats[32'(r_hs)+32'(w_hs)]++;
        if (r_hs) st_r_beats++;
        if (w_hs) st_w_beats++;
        if (r_hs) r_prio = 1'b0;
        else if (w_hs) r_prio = 1'b1;
        accept_addr();
        retire_w();
        if (r_hs) retire_r();
        drive_data(r_hs, w_hs);
        drive_b(b_hs);
        // After retire_w() either no AW waits for data or no W beat waits for an AW: beats
        // left in wb_q belong to the next AW, so its first beat has been accepted. The random
        // draw comes first so that the knob leaves the random sequence unchanged.
        s_awready <= rand_pct(aw_ready_pct) && (!aw_after_w || wb_q.size() != 0);
        s_arready <= rand_pct(ar_ready_pct);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Protocol checker and open-transaction tracker on the same signals.
  // ---------------------------------------------------------------------------------------
  fa_axi_mon #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .MAX_BURST_BYTES(MAX_BURST_BYTES)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .awid(s_awid),
      .awaddr(s_awaddr),
      .awlen(s_awlen),
      .awsize(s_awsize),
      .awburst(s_awburst),
      .awcache(s_awcache),
      .awprot(s_awprot),
      .awqos(s_awqos),
      .awvalid(s_awvalid),
      .awready(s_awready),
      .wdata(s_wdata),
      .wstrb(s_wstrb),
      .wlast(s_wlast),
      .wvalid(s_wvalid),
      .wready(s_wready),
      .bid(s_bid),
      .bresp(s_bresp),
      .bvalid(s_bvalid),
      .bready(s_bready),
      .arid(s_arid),
      .araddr(s_araddr),
      .arlen(s_arlen),
      .arsize(s_arsize),
      .arburst(s_arburst),
      .arcache(s_arcache),
      .arprot(s_arprot),
      .arqos(s_arqos),
      .arvalid(s_arvalid),
      .arready(s_arready),
      .rid(s_rid),
      .rdata(s_rdata),
      .rresp(s_rresp),
      .rlast(s_rlast),
      .rvalid(s_rvalid),
      .rready(s_rready)
  );

endmodule
