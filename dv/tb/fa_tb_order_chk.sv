// Completion-ordering and stray-write checker of the top-level testbench (checking only).
//
// Watches the AXI4 manager port of the design and probes of its register unit (PxCI, PxSACT,
// PxIS and PxCMD.CR of every port as software reads them, the interrupt lines). The software
// layer registers the areas the design may write: per port its received-FIS region, per
// issued command (port, slot) its PRD data buffers and its command header's PRDBC dword.
// Checks, each ending the test through fa_tb_top.tb_fail with address, slot and cycles:
// - completion order: when a PxCI or PxSACT bit of (p, s) clears, every write whose AW was
//   accepted before and whose span overlaps a data or header area of (p, s) or port p's FIS
//   region has had its B response (Serial ATA AHCI 1.3.1, section 5.3.x: the HBA clears the
//   bit only when the command's data and status are in memory);
// - when a FIS-reporting PxIS bit (DHRS, PSS, DSS, SDBS, TFES) rises on port p, every write
//   to port p's FIS region accepted before has had its B;
// - when irq_port_o[p] (or irq_o, then every port) rises, no write to an area of a completed
//   slot of p is open, and no FIS-region write accepted before a set FIS-reporting bit rose;
// - stray writes: every AW span overlaps a registered area and every byte with its WSTRB bit
//   set lies inside one.
// B responses are matched per ID in AW order (AXI IDs are reused). Events are taken at the
// rising clock edge that first shows them; the checks of an edge see the handshakes of the
// earlier edges only, so a B in the same edge as the clear it should precede counts as late.
// Also records per port the cycle PxCMD.CR fell and what the AXI port held open in that cycle.
module fa_tb_order_chk #(
    parameter int unsigned NP = 8,
    parameter int unsigned NS = 32,
    parameter int unsigned ADDR_W = 64,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    // AXI4 write address, write data and write response channels
    input logic [    ID_W-1:0]       awid,
    input logic [  ADDR_W-1:0]       awaddr,
    input logic [         7:0]       awlen,
    input logic                      awvalid,
    input logic                      awready,
    input logic [DATA_W/8-1:0]       wstrb,
    input logic                      wlast,
    input logic                      wvalid,
    input logic                      wready,
    input logic [    ID_W-1:0]       bid,
    input logic                      bvalid,
    input logic                      bready,
    // AXI4 read handshakes (open-read count only)
    input logic                      arvalid,
    input logic                      arready,
    input logic                      rlast,
    input logic                      rvalid,
    input logic                      rready,
    // Probes of the register unit, per port
    input logic [      NP-1:0][31:0] ci_i,        // PxCI
    input logic [      NP-1:0][31:0] sact_i,      // PxSACT
    input logic [      NP-1:0][31:0] is_i,        // PxIS (write-1-to-clear part)
    input logic [      NP-1:0]       cr_i,        // PxCMD.CR as read
    // Interrupt lines
    input logic [      NP-1:0]       irq_port_i,
    input logic                      irq_i
);

  // Behavioural checker: state is updated in program order at the clock edge.
  /* verilator lint_off BLKSEQ */

  localparam int unsigned DWB = DATA_W / 8;
  localparam int unsigned NID = 1 << ID_W;
  localparam longint unsigned BEAT_MASK = longint'(DWB - 1);
  // PxIS bits that report a received FIS (AHCI 1.3.1, section 3.3.5).
  localparam int unsigned PXIS_DHRS = 0;
  localparam int unsigned PXIS_PSS = 1;
  localparam int unsigned PXIS_DSS = 2;
  localparam int unsigned PXIS_SDBS = 3;
  localparam int unsigned PXIS_TFES = 30;
  localparam bit [31:0] FIS_BITS = (32'(1) << PXIS_DHRS) | (32'(1) << PXIS_PSS) |
      (32'(1) << PXIS_DSS) | (32'(1) << PXIS_SDBS) | (32'(1) << PXIS_TFES);

  // Area kinds.
  typedef enum int unsigned {
    AREA_DATA = 0,
    AREA_HDR  = 1,
    AREA_FIS  = 2
  } area_kind_e;

  // A writable area: bytes lo .. hi - 1.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     port;
    int unsigned     slot;
    area_kind_e      kind;
  } area_t;

  // A write from its AW handshake: AW span lo .. hi - 1 (beat aligned at the end).
  typedef struct {
    bit [ID_W-1:0]   id;
    longint unsigned addr;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     len;
    int unsigned     beats;
    longint unsigned aw_cyc;
  } wr_t;

  longint unsigned cyc = 0;
  area_t areas[$];
  wr_t wr_open[NID][$];  // AW accepted, B not yet, per ID in AW order
  wr_t w_wait[$];  // AW accepted, W beats not all seen, in AW order
  bit [DWB-1:0] w_early_strb[$];  // W beats that came before their AW
  bit w_early_last[$];
  int unsigned rd_open = 0;
  int unsigned wr_open_n = 0;
  int cache_idx = -1;  // area of the last strobe lookup

  // Per port and slot: command registered, its bit seen set, seen cleared again.
  bit cmd_reg[NP][NS];
  bit cmd_issued[NP][NS];
  bit cmd_done[NP][NS];
  longint unsigned cmd_done_cyc[NP][NS];
  int unsigned cmd_wbytes[NP][NS];  // bytes written into its data areas
  longint unsigned is_rise_cyc[NP][32];

  // Probe values of the previous edge.
  bit [31:0] ci_q[NP];
  bit [31:0] sact_q[NP];
  bit [31:0] is_q[NP];
  bit cr_q[NP];
  bit irqp_q[NP];
  bit irq_q = 1'b0;

  // PxCMD.CR falls: cycle, open reads and writes and AxVALID/WVALID levels in that cycle.
  longint unsigned cr_fall_cyc[NP];
  int unsigned cr_fall_rd[NP];
  int unsigned cr_fall_wr[NP];
  bit [2:0] cr_fall_vld[NP];  // {ARVALID, AWVALID, WVALID}

  // Statistics.
  longint unsigned n_aw = 0;
  longint unsigned n_bytes = 0;
  longint unsigned n_clear = 0;
  longint unsigned n_is = 0;
  longint unsigned n_irq = 0;
  int unsigned err_count = 0;

  initial begin
    for (int p = 0; p < NP; p++) begin
      ci_q[p] = '0;
      sact_q[p] = '0;
      is_q[p] = '0;
      cr_q[p] = 1'b0;
      irqp_q[p] = 1'b0;
      cr_fall_cyc[p] = 0;
      cr_fall_rd[p] = 0;
      cr_fall_wr[p] = 0;
      cr_fall_vld[p] = '0;
      for (int s = 0; s < NS; s++) begin
        cmd_reg[p][s] = 1'b0;
        cmd_issued[p][s] = 1'b0;
        cmd_done[p][s] = 1'b0;
        cmd_done_cyc[p][s] = 0;
        cmd_wbytes[p][s] = 0;
      end
      for (int b = 0; b < 32; b++) is_rise_cyc[p][b] = 0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Software layer interface
  // ---------------------------------------------------------------------------------------
  function automatic string kind_name(area_kind_e k);
    case (k)
      AREA_DATA: return "PRD data buffer";
      AREA_HDR:  return "command header PRDBC";
      default:   return "received-FIS region";
    endcase
  endfunction

  function automatic void drop_areas(int unsigned p, int unsigned s, bit fis);
    /* verilator unroll_disable */
    for (int i = areas.size() - 1; i >= 0; i--) begin
      if (areas[i].port != p) continue;
      if (fis ? (areas[i].kind == AREA_FIS) : (areas[i].kind != AREA_FIS && areas[i].slot == s))
        areas.delete(i);
    end
    cache_idx = -1;
  endfunction

  // Port p's received-FIS region (replaces the earlier one).
  function automatic void set_fis_region(int unsigned p, longint unsigned addr, int unsigned len);
    drop_areas(p, 0, 1'b1);
    areas.push_back('{lo: addr, hi: addr + longint'(len), port: p, slot: 0, kind: AREA_FIS});
  endfunction

  // A command in (p, s) is about to be issued: the areas of the previous command of that slot
  // and of every completed command of the port are dropped (software reuses their memory).
  function automatic void cmd_begin(int unsigned p, int unsigned s);
    /* verilator unroll_disable */
    for (int unsigned k = 0; k < NS; k++) begin
      if (k == s || cmd_done[p][k]) begin
        drop_areas(p, k, 1'b0);
        cmd_reg[p][k] = 1'b0;
        cmd_issued[p][k] = 1'b0;
        cmd_done[p][k] = 1'b0;
      end
    end
    cmd_reg[p][s] = 1'b1;
    cmd_wbytes[p][s] = 0;
  endfunction

  // An area of the command in (p, s): hdr = 0 a PRD data buffer, 1 its header's PRDBC.
  function automatic void cmd_area(int unsigned p, int unsigned s, bit hdr, longint unsigned addr,
                                   int unsigned len);
    areas.push_back('{lo: addr, hi: addr + longint'(len), port: p, slot: s,
                    kind: hdr ? AREA_HDR : AREA_DATA});
    cache_idx = -1;
  endfunction

  function automatic bit cmd_completed(int unsigned p, int unsigned s);
    return cmd_done[p][s];
  endfunction

  function automatic int unsigned cmd_bytes(int unsigned p, int unsigned s);
    return cmd_wbytes[p][s];
  endfunction

  function automatic void report();
    $display("[order] %0d writes, %0d bytes checked; %0d PxCI/PxSACT clears, %0d PxIS %s", n_aw,
             n_bytes, n_clear, n_is, $sformatf("rises, %0d interrupt rises checked", n_irq));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  function automatic void violation(string msg);
    err_count++;
    $display("[order] cycle %0d: %s", cyc, msg);
    fa_tb_top.tb_fail({"completion-order checker: ", msg});
  endfunction

  function automatic bit overlaps(wr_t w, area_t a);
    return w.lo < a.hi && a.lo < w.hi;
  endfunction

  function automatic string wr_text(wr_t w);
    return $sformatf("write to 0x%0h (ID %0d, AW at cycle %0d, %0d beats)", w.addr, w.id, w.aw_cyc,
                     w.len + 1);
  endfunction

  // Open writes of port p's areas that must have had their B: kind data/header of slot s
  // (or of every completed slot when s < 0), the FIS region when fis_before is above 0 (AW
  // accepted before that cycle).
  function automatic void check_open(int unsigned p, int s, bit data, longint unsigned fis_before,
                                     string event_text);
    /* verilator unroll_disable */
    for (int id = 0; id < NID; id++) begin
      foreach (wr_open[id][i]) begin
        foreach (areas[k]) begin
          if (areas[k].port != p || !overlaps(wr_open[id][i], areas[k])) continue;
          if (areas[k].kind == AREA_FIS) begin
            if (wr_open[id][i].aw_cyc >= fis_before) continue;
          end else begin
            if (!data) continue;
            if (s >= 0 ? (areas[k].slot != s) : !cmd_done[p][areas[k].slot]) continue;
          end
          violation($sformatf(
                    "port %0d: %s while the %s (%s of slot %0d, 0x%0h..0x%0h) has no B response",
                    p,
                    event_text,
                    wr_text(
                        wr_open[id][i]
                    ),
                    kind_name(
                        areas[k].kind
                    ),
                    areas[k].slot,
                    areas[k].lo,
                    areas[k].hi - 1
                    ));
          return;
        end
      end
    end
  endfunction

  // At an interrupt rise of port p: completed slots and the FIS region before its set bits.
  function automatic void check_irq(int unsigned p, string line);
    longint unsigned fis_cut;
    fis_cut = 0;
    for (int b = 0; b < 32; b++) begin
      if (FIS_BITS[b] && is_q[p][b] && is_rise_cyc[p][b] > fis_cut) fis_cut = is_rise_cyc[p][b];
    end
    check_open(p, -1, 1'b1, fis_cut, $sformatf("%s rose at cycle %0d", line, cyc));
  endfunction

  function automatic int find_area(longint unsigned a);
    if (cache_idx >= 0 && cache_idx < areas.size()) begin
      if (areas[cache_idx].lo <= a && a < areas[cache_idx].hi) return cache_idx;
    end
    // Newest first: the command being served is the last one registered for its memory.
    for (int i = areas.size() - 1; i >= 0; i--) begin
      if (areas[i].lo <= a && a < areas[i].hi) begin
        cache_idx = i;
        return i;
      end
    end
    return -1;
  endfunction

  // One W beat of write w (beat index w.beats): every strobed byte inside a registered area.
  function automatic void check_beat(wr_t w, bit [DWB-1:0] strb);
    longint unsigned base;
    base = (w.lo & ~BEAT_MASK) + longint'(w.beats) * longint'(DWB);
    for (int j = 0; j < DWB; j++) begin
      int k;
      if (!strb[j]) continue;
      k = find_area(base + longint'(j));
      if (k < 0) begin
        violation($sformatf(
                  "stray write: byte 0x%0h (beat %0d of the %s) is in no registered area",
                  base + longint'(j),
                  w.beats,
                  wr_text(
                      w
                  )
                  ));
        return;
      end
      n_bytes++;
      if (areas[k].kind == AREA_DATA) cmd_wbytes[areas[k].port][areas[k].slot]++;
    end
  endfunction

  function automatic void on_aw();
    wr_t w;
    bit  hit;
    n_aw++;
    w.id = awid;
    w.addr = longint'(awaddr);
    w.lo = longint'(awaddr);
    w.hi = (longint'(awaddr) & ~BEAT_MASK) + (longint'(awlen) + 1) * longint'(DWB);
    w.len = 32'(awlen);
    w.beats = 0;
    w.aw_cyc = cyc;
    hit = 1'b0;
    foreach (areas[k]) if (overlaps(w, areas[k])) hit = 1'b1;
    if (!hit) begin
      violation($sformatf(
                "stray write: the %s (span 0x%0h..0x%0h) overlaps no registered area",
                wr_text(
                    w
                ),
                w.lo,
                w.hi - 1
                ));
    end
    wr_open[awid].push_back(w);
    wr_open_n++;
    w_wait.push_back(w);
  endfunction

  function automatic void on_w(bit [DWB-1:0] strb, bit last);
    check_beat(w_wait[0], strb);
    w_wait[0].beats++;
    if (last || w_wait[0].beats > w_wait[0].len) void'(w_wait.pop_front());
  endfunction

  function automatic void on_b();
    if (wr_open[bid].size() == 0) return;  // reported by the protocol monitor
    void'(wr_open[bid].pop_front());
    wr_open_n--;
  endfunction

  function automatic void forget_open();
    for (int id = 0; id < NID; id++) wr_open[id].delete();
    w_wait.delete();
    w_early_strb.delete();
    w_early_last.delete();
    rd_open   = 0;
    wr_open_n = 0;
  endfunction

  // Probe events of this edge, before its AXI handshakes.
  // The loops over ports, slots and IDs stay loops: unrolled with check_open inlined into
  // each (port, slot) copy they made one C++ function of over 100,000 lines, which took gcc
  // minutes to compile and filled the instruction cache at run time.
  function automatic void on_probes();
    /* verilator unroll_disable */
    for (int unsigned p = 0; p < NP; p++) begin
      bit [31:0] fell;
      bit [31:0] rose;
      bit [31:0] is_rose;
      fell = (ci_q[p] & ~ci_i[p]) | (sact_q[p] & ~sact_i[p]);
      rose = (ci_i[p] & ~ci_q[p]) | (sact_i[p] & ~sact_q[p]);
      is_rose = is_i[p] & ~is_q[p];
      /* verilator unroll_disable */
      for (int unsigned s = 0; s < NS; s++) begin
        if (rose[s] && cmd_reg[p][s]) cmd_issued[p][s] = 1'b1;
        if (fell[s]) begin
          n_clear++;
          check_open(p, s, 1'b1, cyc + 1, $sformatf(
                     "PxCI/PxSACT bit of slot %0d cleared at cycle %0d", s, cyc));
          if (cmd_issued[p][s] && !ci_i[p][s] && !sact_i[p][s]) begin
            cmd_done[p][s] = 1'b1;
            cmd_done_cyc[p][s] = cyc;
          end
        end
      end
      for (int b = 0; b < 32; b++) begin
        if (is_rose[b]) is_rise_cyc[p][b] = cyc;
      end
      if ((is_rose & FIS_BITS) != 0) begin
        n_is++;
        check_open(p, 0, 1'b0, cyc + 1, $sformatf("PxIS %08h rose at cycle %0d", is_rose, cyc));
      end
      ci_q[p]   = ci_i[p];
      sact_q[p] = sact_i[p];
      is_q[p]   = is_i[p];
      if (cr_q[p] && !cr_i[p]) begin
        cr_fall_cyc[p] = cyc;
        cr_fall_rd[p]  = rd_open;
        cr_fall_wr[p]  = wr_open_n + 32'(w_early_strb.size() != 0);
        cr_fall_vld[p] = {arvalid, awvalid, wvalid};
      end
      cr_q[p] = cr_i[p];
      if (irq_port_i[p] && !irqp_q[p]) begin
        n_irq++;
        check_irq(p, $sformatf("irq_port_o[%0d]", p));
      end
      irqp_q[p] = irq_port_i[p];
    end
    if (irq_i && !irq_q) begin
      n_irq++;
      /* verilator unroll_disable */
      for (int unsigned p = 0; p < NP; p++) check_irq(p, "irq_o");
    end
    irq_q = irq_i;
  endfunction

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      forget_open();
      for (int unsigned p = 0; p < NP; p++) begin
        ci_q[p]   = '0;
        sact_q[p] = '0;
        is_q[p]   = '0;
        cr_q[p]   = 1'b0;
        irqp_q[p] = 1'b0;
      end
      irq_q = 1'b0;
    end else begin
      on_probes();
      if (awvalid && awready) on_aw();
      // W beats that came first go to the oldest AW waiting for data.
      while (w_early_strb.size() != 0 && w_wait.size() != 0) begin
        on_w(w_early_strb.pop_front(), w_early_last.pop_front());
      end
      if (wvalid && wready) begin
        if (w_wait.size() == 0) begin
          w_early_strb.push_back(wstrb);
          w_early_last.push_back(wlast);
        end else begin
          on_w(wstrb, wlast);
        end
      end
      if (bvalid && bready) on_b();
      if (arvalid && arready) rd_open++;
      if (rvalid && rready && rlast && rd_open != 0) rd_open--;
    end
  end

  final report();

  /* verilator lint_on BLKSEQ */

endmodule
