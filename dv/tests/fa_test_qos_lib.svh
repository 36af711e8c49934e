// Common part of the QoS tests (fa_test_qos_*.svh, doc/testplan.rst, "Performance"): PxQOS
// and PxTB programming, the saturating streams, the byte counters and the weighted max-min
// fair-share reference.
//
// Streams: each port runs non-queued READ DMA EXT (drive to memory: AXI writes) or WRITE DMA
// EXT (memory to drive: AXI reads) commands of many 8 KB Data FISes, one command at a time.
// The drive model has no queued commands yet; qos_cmd() is the one place that chooses the
// command, so a queued stream (READ/WRITE FPDMA QUEUED on several slots) replaces it there.
//
// Byte counts: the AXI monitor's byte windows, one per port over the port's whole memory
// area (command list, FIS region, command tables, data), count (AxLEN + 1) x 16 bytes at each
// AR and AW handshake: the bytes the arbiter granted, per direction. AxQOS windows over the
// same areas check every burst's AxQOS against the port's programmed value.

localparam int unsigned QOS_FIS_BYTES = 8192;
localparam int unsigned QOS_PRD_BYTES = 65536;
// Queued commands (NCQ) are not in the drive model: the streams use non-queued commands.
localparam bit QOS_QUEUED = 1'b0;
// PxQOS fields, typed in from doc/registers.rst (PxQOS): WEIGHT 7:0, AXQOS 11:8, URG 12,
// TBE 13, RDCAP 20:16, WRCAP 25:21. PxTB: RATE 15:0, DEPTH 31:16.
localparam int unsigned QOS_F_AXQOS = 8;
localparam int unsigned QOS_F_URG = 12;
localparam int unsigned QOS_F_TBE = 13;
localparam int unsigned QOS_F_RDCAP = 16;
localparam int unsigned QOS_F_WRCAP = 21;
// Token size of the bucket in bytes and the memory-model half-throughput modes.
localparam int unsigned QOS_TOKEN_BYTES = 16;
localparam int unsigned QOS_HALF_OVERALL = 1;
localparam int unsigned QOS_HALF_PER_CHANNEL = 2;

int unsigned qos_bwin[NP];  // byte-window index of each port
bit [3:0] qos_axqos[NP];

function automatic bit [31:0] qos_ctl(int unsigned weight, int unsigned axqos, bit urg, bit tbe,
                                      int unsigned rd_cap, int unsigned wr_cap);
  return (32'(weight) & 32'hff) | ((32'(axqos) & 32'hf) << QOS_F_AXQOS) |
      (32'(urg) << QOS_F_URG) | (32'(tbe) << QOS_F_TBE) |
      ((32'(rd_cap) & 32'h1f) << QOS_F_RDCAP) | ((32'(wr_cap) & 32'h1f) << QOS_F_WRCAP);
endfunction

// Programs PxQOS and PxTB of port p; the port's AxQOS window follows (qos_windows()).
task automatic qos_set(int unsigned p, bit [31:0] ctl, bit [15:0] rate, bit [15:0] depth);
  port_wr(p, FA_PREG_QOS, ctl);
  port_wr(p, FA_PREG_TB, {depth, rate});
  qos_axqos[p] = ctl[QOS_F_AXQOS+:4];
endtask

// AxQOS check and byte counters over every port's memory area.
function automatic void qos_windows();
  fa_tb_top.u_mem.u_mon.clear_qos_windows();
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.u_mem.u_mon.add_qos_window(sw_port_base(p), SW_PORT_SPAN, qos_axqos[p]);
    qos_bwin[p] = fa_tb_top.u_mem.u_mon.add_byte_window(sw_port_base(p), SW_PORT_SPAN);
  end
endfunction

// Granted bytes of port p so far: reads (AXI AR) and writes (AXI AW).
function automatic longint unsigned qos_rd_bytes(int unsigned p);
  return fa_tb_top.u_mem.u_mon.byte_win_rd[qos_bwin[p]];
endfunction

function automatic longint unsigned qos_wr_bytes(int unsigned p);
  return fa_tb_top.u_mem.u_mon.byte_win_wr[qos_bwin[p]];
endfunction

// Bytes of the direction a stream of port p moves its data in: a READ DMA EXT stream's data
// are AXI writes, a WRITE DMA EXT stream's AXI reads.
function automatic longint unsigned qos_data_bytes(int unsigned p, bit is_write_cmd);
  return is_write_cmd ? qos_rd_bytes(p) : qos_wr_bytes(p);
endfunction

// The memory and drive set-up of every QoS test: 200-cycle latency, no random backpressure,
// in-order responses, the given half-throughput mode, 8 KB Data FISes, no drive HOLDp.
task automatic qos_env(int unsigned half_mode);
  fa_tb_top.u_mem.set_latency(200, 200);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  fa_tb_top.u_mem.set_reorder(1'b0, 1'b0, 1'b0);
  fa_tb_top.u_mem.set_half_tput(half_mode);
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.knob_data_fis_bytes[p] = QOS_FIS_BYTES;
    fa_tb_top.knob_rx_hold_every[p]  = 0;
    fa_tb_top.knob_tx_hold_every[p]  = 0;
    sw_apply_knobs(p);
  end
endtask

// One command of n_fis Data FISes of 8 KB on port p, slot slot, data in PRD entries of 64 KB.
function automatic fa_tb_cmd qos_cmd(int unsigned p, int unsigned slot, bit is_write,
                                     longint unsigned lba, int unsigned n_fis);
  fa_tb_cmd c;
  int unsigned left;
  int unsigned n;
  c = sw_new_cmd(
      p,
      slot,
      is_write ? FA_TB_ATA_WRITE_DMA_EXT : FA_TB_ATA_READ_DMA_EXT,
      lba,
      n_fis * QOS_FIS_BYTES / FA_TB_SECTOR_BYTES
  );
  left = c.xfer_bytes;
  while (left > 0) begin
    n = (left > QOS_PRD_BYTES) ? QOS_PRD_BYTES : left;
    sw_add_prd(c, n, 0, 1'b0, 1'b0);
    left -= n;
  end
  return c;
endfunction

// Runs one stream command on port p and checks it against the model.
task automatic qos_run(int unsigned p, bit is_write, int unsigned n_fis, longint unsigned lba);
  fa_tb_cmd q[$];
  sw_alloc_reset(p);
  q.push_back(qos_cmd(p, 0, is_write, lba, n_fis));
  sw_run_batch(p, q, 1'b0, 4 * sw_cmd_timeout(q[0].xfer_bytes));
endtask

// Weighted max-min fair shares (water filling) of total among the member ports, port p
// capped at cap[p]: a port whose weighted share of what is left exceeds its cap gets its cap,
// the others share the rest by weight. Returns the shares in e (0 for non-members).
function automatic void qos_maxmin(input real w[NP], input real cap[NP], input bit member[NP],
                                   input real total, output real e[NP]);
  bit fixed[NP];
  real left;
  real wsum;
  bit changed;
  left = total;
  for (int unsigned p = 0; p < NP; p++) begin
    fixed[p] = !member[p] || w[p] <= 0.0;
    e[p] = 0.0;
  end
  do begin
    changed = 1'b0;
    wsum = 0.0;
    for (int unsigned p = 0; p < NP; p++) if (!fixed[p]) wsum += w[p];
    if (wsum <= 0.0) break;
    for (int unsigned p = 0; p < NP; p++) begin
      if (!fixed[p] && w[p] / wsum * left > cap[p]) begin
        fixed[p] = 1'b1;
        e[p] = cap[p];
        changed = 1'b1;
      end
    end
    left = total;
    for (int unsigned p = 0; p < NP; p++) if (fixed[p] && member[p]) left -= e[p];
  end while (changed);
  for (int unsigned p = 0; p < NP; p++) if (!fixed[p]) e[p] = w[p] / wsum * left;
endfunction

// Parses a comma-separated list of NP integers (plusarg value); returns 0 when malformed.
function automatic bit qos_parse_list(string s, output int unsigned v[NP]);
  int unsigned n;
  int unsigned acc;
  bit digit;
  n = 0;
  acc = 0;
  digit = 1'b0;
  for (int i = 0; i <= s.len(); i++) begin
    if (i == s.len() || s[i] == ",") begin
      if (!digit || n >= NP) return 1'b0;
      v[n] = acc;
      n++;
      acc   = 0;
      digit = 1'b0;
    end else if (s[i] >= "0" && s[i] <= "9") begin
      acc   = acc * 10 + int'(s[i] - "0");
      digit = 1'b1;
    end else begin
      return 1'b0;
    end
  end
  return n == NP;
endfunction

// Waits until cond_bytes of every port in mask exceeds min_bytes, up to timeout cycles.
task automatic qos_wait_started(bit [NP-1:0] mask, bit is_write_cmd[NP], longint unsigned min_bytes,
                                int unsigned timeout, output bit ok);
  int unsigned t;
  bit all;
  t  = 0;
  ok = 1'b0;
  while (t < timeout) begin
    all = 1'b1;
    for (int unsigned p = 0; p < NP; p++) begin
      if (mask[p] && qos_data_bytes(p, is_write_cmd[p]) < min_bytes) all = 1'b0;
    end
    if (all) begin
      ok = 1'b1;
      return;
    end
    @(posedge clk);
    t++;
  end
endtask
