// AXI4 passive monitor and protocol checker (testbench only).
//
// Watches one AXI4 manager-to-subordinate link and samples every channel at the rising edge of
// clk. It counts handshakes, tracks open transactions per ID (address accepted, last R beat or
// B response not yet seen), logs completed transactions with their cycle numbers, and checks:
// - valid held until ready with a stable payload, on all five channels;
// - INCR bursts only, AxSIZE equal to the bus width, at most MAX_BURST_BYTES per burst
//   (counted as beats times bus bytes) and no burst crossing a 4 KB boundary;
// - WLAST on the last beat exactly, WSTRB only on addressed byte lanes of the first beat;
// - RLAST on the last beat exactly, no R beat or B response without an open transaction;
// - optionally, no two open transactions with the same ID on one direction (chk_unique_id);
// - optionally, RREADY high whenever RVALID is, and BREADY whenever BVALID is (chk_ready_high).
// W beats may precede their AW; they are matched to AW handshakes in order.
// Cycle numbers count rising edges of clk from time 0; the edge that samples an event gives
// its number. Reset (rst_n low) forgets every open transaction; counters and log are kept.
// A violation calls protocol_error(): $error when stop_on_error is set, else a message and
// err_count only. check_idle() tells tests whether any transaction is still open.
// AxQOS windows (add_qos_window): every AR or AW whose address lies in a window must carry
// that window's AxQOS; a mismatch is a protocol error, and qos_checked counts the bursts
// compared. open_in_range() counts the open transactions of one address range. Byte windows
// (add_byte_window) count, at each AR and AW handshake whose address lies in the window, the
// burst's bytes as (AxLEN + 1) x bus bytes: what the manager was granted, per direction.
module fa_axi_mon #(
    parameter int ADDR_W = 64,
    parameter int DATA_W = 128,
    parameter int ID_W = 6,
    parameter int MAX_BURST_BYTES = 256
) (
    input logic                clk,
    input logic                rst_n,
    // AW channel
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic                awvalid,
    input logic                awready,
    // W channel
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    // B channel
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    // AR channel
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic                arvalid,
    input logic                arready,
    // R channel
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int NB = DATA_W / 8;
  localparam int NID = 1 << ID_W;
  localparam int OFS_W = $clog2(NB);
  localparam logic [2:0] SIZE_FULL = 3'(OFS_W);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam longint unsigned NB_L = longint'(NB);
  localparam longint unsigned MAX_BYTES_L = longint'(MAX_BURST_BYTES);

  if (DATA_W < 32 || DATA_W > 1024 || (DATA_W & (DATA_W - 1)) != 0) begin : g_bad_data_w
    $error("fa_axi_mon: DATA_W must be a power of two in [32, 1024]");
  end
  if (ID_W < 1 || ID_W > 10) begin : g_bad_id_w
    $error("fa_axi_mon: ID_W must be in [1, 10]");
  end
  if (ADDR_W < 13 || ADDR_W > 64) begin : g_bad_addr_w
    $error("fa_axi_mon: ADDR_W must be in [13, 64]");
  end

  // One transaction, open or completed. data_cyc is the first data beat (W or R), last_cyc the
  // B handshake or the last R beat. resp is the worst response seen (highest code).
  typedef struct {
    bit              is_write;
    bit [ID_W-1:0]   id;
    bit [ADDR_W-1:0] addr;
    int unsigned     len;
    int unsigned     beats;
    bit [3:0]        qos;
    bit [3:0]        cache;
    bit [2:0]        prot;
    longint unsigned addr_cyc;
    longint unsigned data_cyc;
    longint unsigned last_cyc;
    bit [1:0]        resp;
  } txn_t;

  // A W beat that arrived before its AW.
  typedef struct {
    bit [DATA_W/8-1:0] strb;
    bit                last;
    longint unsigned   cyc;
  } wbeat_t;

  // Knobs.
  bit              stop_on_error = 1'b1;
  bit              chk_unique_id = 1'b1;
  bit              chk_ready_high = 1'b1;
  bit              log_en = 1'b1;
  int unsigned     log_max = 65536;

  // Counters (never reset).
  longint unsigned cyc = 0;
  int unsigned     err_count = 0;
  longint unsigned n_aw = 0;
  longint unsigned n_w = 0;
  longint unsigned n_b = 0;
  longint unsigned n_b_err = 0;
  longint unsigned n_ar = 0;
  longint unsigned n_r = 0;
  longint unsigned n_r_last = 0;
  longint unsigned n_r_err = 0;

  // Open transactions.
  txn_t            rd_open               [NID] [$];
  txn_t            aw_wait_w             [  $];
  wbeat_t          w_early               [  $];
  txn_t            wr_wait_b             [NID] [$];
  int unsigned     wr_open_cnt           [NID];

  // Completed transactions, oldest first.
  txn_t            log_q                 [  $];

  // AxQOS windows: bursts starting in [base, base + size) must carry qos.
  typedef struct {
    bit [ADDR_W-1:0] base;
    bit [ADDR_W-1:0] size;
    bit [3:0]        qos;
  } qos_win_t;
  qos_win_t        qos_wins        [$];
  longint unsigned qos_checked = 0;

  // Byte windows: burst bytes per window at the address handshakes.
  typedef struct {
    bit [ADDR_W-1:0] base;
    bit [ADDR_W-1:0] size;
  } byte_win_t;
  byte_win_t       byte_wins  [$];
  longint unsigned byte_win_rd[$];
  longint unsigned byte_win_wr[$];

  // Returns the index of the new window.
  function automatic int add_byte_window(bit [ADDR_W-1:0] base, bit [ADDR_W-1:0] size);
    byte_wins.push_back('{base: base, size: size});
    byte_win_rd.push_back(0);
    byte_win_wr.push_back(0);
    return byte_wins.size() - 1;
  endfunction

  function automatic void count_bytes(bit is_write, bit [ADDR_W-1:0] addr, bit [7:0] len);
    foreach (byte_wins[w]) begin
      if (addr - byte_wins[w].base < byte_wins[w].size) begin
        if (is_write) byte_win_wr[w] += (longint'(len) + 1) * NB_L;
        else byte_win_rd[w] += (longint'(len) + 1) * NB_L;
      end
    end
  endfunction

  function automatic void add_qos_window(bit [ADDR_W-1:0] base, bit [ADDR_W-1:0] size,
                                         bit [3:0] qos);
    qos_wins.push_back('{base: base, size: size, qos: qos});
  endfunction

  function automatic void clear_qos_windows();
    qos_wins.delete();
  endfunction

  function automatic void check_qos(string ch, bit [ADDR_W-1:0] addr, bit [3:0] qos);
    foreach (qos_wins[w]) begin
      if (addr >= qos_wins[w].base && addr - qos_wins[w].base < qos_wins[w].size) begin
        qos_checked++;
        if (qos != qos_wins[w].qos) begin
          protocol_error(
              $sformatf(
              "%s at 0x%0h with AxQOS %0d, the window expects %0d", ch, addr, qos, qos_wins[w].qos
              ));
        end
      end
    end
  endfunction

  function automatic void protocol_error(string msg);
    err_count++;
    if (stop_on_error) begin
      $error("%m cycle %0d: %s", cyc, msg);
    end else begin
      $display("%m cycle %0d: AXI protocol error: %s", cyc, msg);
    end
  endfunction

  function automatic void log_push(txn_t t);
    if (!log_en) return;
    if (log_q.size() >= log_max) void'(log_q.pop_front());
    log_q.push_back(t);
  endfunction

  function automatic void clear_log();
    log_q.delete();
  endfunction

  // Address-channel checks common to AR and AW.
  function automatic void check_addr(string ch, bit [ADDR_W-1:0] addr, bit [7:0] len,
                                     bit [2:0] size, bit [1:0] burst);
    longint unsigned span;
    longint unsigned page_ofs;
    span = (longint'(len) + 1) * NB_L;
    page_ofs = longint'(addr[11:0]) & ~(NB_L - 1);
    if (burst != BURST_INCR) protocol_error($sformatf("%s burst type %0d is not INCR", ch, burst));
    if (size != SIZE_FULL) protocol_error($sformatf("%s size %0d is not the bus width", ch, size));
    if (span > MAX_BYTES_L) begin
      protocol_error($sformatf("%s burst of %0d bytes exceeds %0d", ch, span, MAX_BURST_BYTES));
    end
    if (page_ofs + span > PAGE_BYTES) begin
      protocol_error($sformatf("%s burst at 0x%0h len %0d crosses 4 KB", ch, addr, len));
    end
  endfunction

  // Apply one W beat to the oldest AW that still waits for data.
  function automatic void w_apply(bit [DATA_W/8-1:0] strb, bit last, longint unsigned bcyc);
    bit [DATA_W/8-1:0] low_lanes;
    bit [OFS_W-1:0] ofs;
    if (aw_wait_w[0].beats == 0) begin
      aw_wait_w[0].data_cyc = bcyc;
      ofs = aw_wait_w[0].addr[OFS_W-1:0];
      low_lanes = (DATA_W / 8)'((1 << ofs) - 1);
      if ((strb & low_lanes) != 0) begin
        protocol_error($sformatf(
                       "WSTRB 0x%0h on lanes below start address 0x%0h", strb, aw_wait_w[0].addr));
      end
    end
    if (last != (aw_wait_w[0].beats == aw_wait_w[0].len)) begin
      protocol_error($sformatf(
                     "WLAST=%0d on beat %0d of AWLEN %0d (AWID %0d)",
                     last,
                     aw_wait_w[0].beats,
                     aw_wait_w[0].len,
                     aw_wait_w[0].id
                     ));
    end
    aw_wait_w[0].beats++;
    if (aw_wait_w[0].beats == aw_wait_w[0].len + 1) begin
      wr_wait_b[aw_wait_w[0].id].push_back(aw_wait_w[0]);
      void'(aw_wait_w.pop_front());
    end
  endfunction

  function automatic void on_aw();
    txn_t t;
    n_aw++;
    check_addr("AW", awaddr, awlen, awsize, awburst);
    check_qos("AW", awaddr, awqos);
    count_bytes(1'b1, awaddr, awlen);
    if (chk_unique_id && wr_open_cnt[awid] != 0) begin
      protocol_error($sformatf("AWID %0d reused while a write with that ID is open", awid));
    end
    t = '{
        is_write: 1'b1,
        id: awid,
        addr: awaddr,
        len: 32'(awlen),
        beats: 0,
        qos: awqos,
        cache: awcache,
        prot: awprot,
        addr_cyc: cyc,
        data_cyc: 0,
        last_cyc: 0,
        resp: RESP_OKAY
    };
    wr_open_cnt[awid]++;
    aw_wait_w.push_back(t);
  endfunction

  function automatic void on_w();
    n_w++;
    if (aw_wait_w.size() == 0) begin
      w_early.push_back('{strb: wstrb, last: wlast, cyc: cyc});
    end else begin
      w_apply(wstrb, wlast, cyc);
    end
  endfunction

  function automatic void on_b();
    txn_t t;
    n_b++;
    if (bresp != RESP_OKAY) n_b_err++;
    if (wr_wait_b[bid].size() == 0) begin
      protocol_error($sformatf("B for ID %0d without a write whose data is complete", bid));
      return;
    end
    t = wr_wait_b[bid].pop_front();
    t.resp = bresp;
    t.last_cyc = cyc;
    wr_open_cnt[bid]--;
    log_push(t);
  endfunction

  function automatic void on_ar();
    txn_t t;
    n_ar++;
    check_addr("AR", araddr, arlen, arsize, arburst);
    check_qos("AR", araddr, arqos);
    count_bytes(1'b0, araddr, arlen);
    if (chk_unique_id && rd_open[arid].size() != 0) begin
      protocol_error($sformatf("ARID %0d reused while a read with that ID is open", arid));
    end
    t = '{
        is_write: 1'b0,
        id: arid,
        addr: araddr,
        len: 32'(arlen),
        beats: 0,
        qos: arqos,
        cache: arcache,
        prot: arprot,
        addr_cyc: cyc,
        data_cyc: 0,
        last_cyc: 0,
        resp: RESP_OKAY
    };
    rd_open[arid].push_back(t);
  endfunction

  function automatic void on_r();
    n_r++;
    if (rlast) n_r_last++;
    if (rresp != RESP_OKAY) n_r_err++;
    if (rd_open[rid].size() == 0) begin
      protocol_error($sformatf("R beat for ID %0d without an open read", rid));
      return;
    end
    if (rd_open[rid][0].beats == 0) rd_open[rid][0].data_cyc = cyc;
    if (rresp > rd_open[rid][0].resp) rd_open[rid][0].resp = rresp;
    if (rlast != (rd_open[rid][0].beats == rd_open[rid][0].len)) begin
      protocol_error($sformatf(
                     "RLAST=%0d on beat %0d of ARLEN %0d (RID %0d)",
                     rlast,
                     rd_open[rid][0].beats,
                     rd_open[rid][0].len,
                     rid
                     ));
    end
    rd_open[rid][0].beats++;
    if (rd_open[rid][0].beats == rd_open[rid][0].len + 1 || rlast) begin
      rd_open[rid][0].last_cyc = cyc;
      log_push(rd_open[rid][0]);
      void'(rd_open[rid].pop_front());
    end
  endfunction

  function automatic void forget_open();
    for (int i = 0; i < NID; i++) begin
      rd_open[i].delete();
      wr_wait_b[i].delete();
      wr_open_cnt[i] = 0;
    end
    aw_wait_w.delete();
    w_early.delete();
  endfunction

  // Number of reads whose last R beat has not been seen.
  function automatic int unsigned open_reads();
    int unsigned n = 0;
    for (int i = 0; i < NID; i++) n += rd_open[i].size();
    return n;
  endfunction

  // Number of writes whose B has not been seen, plus W beats still waiting for their AW.
  function automatic int unsigned open_writes();
    int unsigned n = 0;
    for (int i = 0; i < NID; i++) n += wr_open_cnt[i];
    return n + w_early.size();
  endfunction

  // Open reads and writes (address accepted, last R beat or B not yet seen) whose address lies
  // in [base, base + size).
  function automatic int unsigned open_in_range(bit [ADDR_W-1:0] base, bit [ADDR_W-1:0] size);
    int unsigned n = 0;
    for (int i = 0; i < NID; i++) begin
      foreach (rd_open[i][k]) if (rd_open[i][k].addr - base < size) n++;
      foreach (wr_wait_b[i][k]) if (wr_wait_b[i][k].addr - base < size) n++;
    end
    foreach (aw_wait_w[k]) if (aw_wait_w[k].addr - base < size) n++;
    return n;
  endfunction

  // Returns 1 when no transaction is open; otherwise lists the open ones and returns 0.
  function automatic bit check_idle();
    bit idle = 1'b1;
    for (int i = 0; i < NID; i++) begin
      for (int k = 0; k < rd_open[i].size(); k++) begin
        idle = 1'b0;
        $display("%m: open read ID %0d addr 0x%0h len %0d, %0d beats seen, AR at cycle %0d", i,
                 rd_open[i][k].addr, rd_open[i][k].len, rd_open[i][k].beats,
                 rd_open[i][k].addr_cyc);
      end
      for (int k = 0; k < wr_wait_b[i].size(); k++) begin
        idle = 1'b0;
        $display("%m: open write ID %0d addr 0x%0h waits for B, AW at cycle %0d", i,
                 wr_wait_b[i][k].addr, wr_wait_b[i][k].addr_cyc);
      end
    end
    foreach (aw_wait_w[k]) begin
      idle = 1'b0;
      $display("%m: open write ID %0d addr 0x%0h has %0d of %0d W beats, AW at cycle %0d",
               aw_wait_w[k].id, aw_wait_w[k].addr, aw_wait_w[k].beats, aw_wait_w[k].len + 1,
               aw_wait_w[k].addr_cyc);
    end
    if (w_early.size() != 0) begin
      idle = 1'b0;
      $display("%m: %0d W beats without an AW", w_early.size());
    end
    return idle;
  endfunction

  // Reports a protocol error when a transaction is still open.
  function automatic void assert_idle();
    if (!check_idle()) protocol_error("AXI transactions left open");
  endfunction

  // Sampling process: one pass per rising edge, channels in a fixed order (AW before W so
  // that a W beat in the same cycle as its AW is matched to it).
  initial begin
    for (int i = 0; i < NID; i++) wr_open_cnt[i] = 0;
    forever begin
      @(posedge clk);
      cyc++;
      if (!rst_n) begin
        forget_open();
      end else begin
        if (awvalid && awready) on_aw();
        while (w_early.size() != 0 && aw_wait_w.size() != 0) begin
          w_apply(w_early[0].strb, w_early[0].last, w_early[0].cyc);
          void'(w_early.pop_front());
        end
        if (wvalid && wready) on_w();
        if (bvalid && bready) on_b();
        if (arvalid && arready) on_ar();
        if (rvalid && rready) on_r();
      end
    end
  end

`ifndef SYNTHESIS
  // Valid held until ready, payload stable while waiting.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awqos}
  ))
  else protocol_error("AW valid dropped or payload changed before AWREADY");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else protocol_error("W valid dropped or payload changed before WREADY");
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else protocol_error("B valid dropped or payload changed before BREADY");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot, arqos}
  ))
  else protocol_error("AR valid dropped or payload changed before ARREADY");
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else protocol_error("R valid dropped or payload changed before RREADY");
  // The manager promises never to hold off read data or write responses.
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_ready_high) rvalid |-> rready)
  else protocol_error("RREADY low while RVALID is high");
  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_ready_high) bvalid |-> bready)
  else protocol_error("BREADY low while BVALID is high");
`endif

endmodule
