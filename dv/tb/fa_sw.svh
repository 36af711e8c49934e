// Software layer of the top-level testbench (included in fa_tb_tests): what an AHCI driver
// does, through the AXI4-Lite driver for registers and the memory model's backdoor for the
// in-memory structures (Serial ATA AHCI 1.3.1, sections 4 and 10).
//
// Memory map per port p (sw_port_base): command list at +0x0000 (1 KB), received-FIS region
// at +0x1000 (256 bytes used, 4 KB reserved), command table of slot s at +0x2000 + s * 0x1000
// (up to 248 PRD entries), data buffers from +0x40000 (bump allocator, reset per batch).
// Odd ports live above 4 GB so that PxCLBU, PxFBU and DBAU are exercised.
//
// Every buffer is surrounded by guard bytes of random content that the model expects to stay
// untouched.

localparam longint unsigned SW_PORT_SPAN = 64'h0100_0000;
localparam longint unsigned SW_CLB_OFS = 64'h0000;
localparam longint unsigned SW_FB_OFS = 64'h1000;
localparam longint unsigned SW_CT_OFS = 64'h2000;
localparam longint unsigned SW_CT_STRIDE = 64'h1000;
localparam longint unsigned SW_DATA_OFS = 64'h4_0000;
localparam int unsigned SW_CT_MAX_PRDS =
    32'((SW_CT_STRIDE - 64'(SW_CT_PRDT_OFS)) / 64'(SW_PRD_BYTES));
localparam int unsigned SW_GUARD = 32;
localparam bit [7:0] SW_FIS_FILL = 8'hEE;
localparam bit [3:0] SW_DET_ESTABLISHED = 4'h3;
localparam int unsigned SW_POLL_GAP = 32;

// In-memory structures and register fields, typed in from Serial ATA AHCI 1.3.1 (not taken
// from the design's package, so that a wrong design constant shows as a mismatch): command
// header 32 bytes with PRDBC in dword 1 (section 4.2.2), PRD table at CTBA + 0x80 with
// 16-byte entries (section 4.2.3), port registers at 0x100 + port * 0x80 (section 3),
// PxCMD.ST/FRE/FR/CR (section 3.3.7), GHC.IE/AE (section 3.1.2); ATA status BSY and DRQ.
localparam int unsigned SW_CMD_HDR_BYTES = 32;
localparam int unsigned SW_HDR_PRDBC_OFS = 4;
localparam int unsigned SW_CT_PRDT_OFS = 'h80;
localparam int unsigned SW_PRD_BYTES = 16;
localparam int unsigned SW_PORT_REG_BASE = 'h100;
localparam int unsigned SW_PORT_REG_STRIDE = 'h80;
localparam int unsigned SW_PXCMD_ST = 0;
localparam int unsigned SW_PXCMD_FRE = 4;
localparam int unsigned SW_PXCMD_FR = 14;
localparam int unsigned SW_PXCMD_CR = 15;
localparam int unsigned SW_GHC_IE = 1;
localparam int unsigned SW_GHC_AE = 31;
localparam int unsigned SW_ATA_STS_DRQ = 3;
localparam int unsigned SW_ATA_STS_BSY = 7;
// Received-FIS region size without FIS-based switching (section 4.2.1).
localparam int unsigned SW_FIS_BYTES = 256;

longint unsigned sw_alloc_ptr[NP];
bit sw_sig_checkable[NP];

// -----------------------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------------------
function automatic int unsigned preg(int unsigned p, bit [6:0] ofs);
  return SW_PORT_REG_BASE + p * SW_PORT_REG_STRIDE + int'(ofs);
endfunction

// Register accesses of concurrent test threads (one per port) are serialized here, before
// the AXI4-Lite driver: in Verilator 5.052 the variables an automatic task uses inside a
// fork...join are shared between concurrent calls of that task, so two callers inside the
// driver's write task at once would send one caller's address and data twice.
// The driver's tasks are called from one place only, the request server below: Verilator
// inlines a task into every call site, and the driver's tasks carry nonblocking assignments
// whose flags are all tested at every core clock edge; with a copy per reg_rd/reg_wr call
// site (several hundred) that test took a tenth of the run time.
bit sw_bus_busy = 1'b0;
bit sw_req_pending = 1'b0;
bit sw_req_write;
int unsigned sw_req_addr;
bit [31:0] sw_req_data;

task automatic sw_bus_lock();
  while (sw_bus_busy) @(posedge clk);
  sw_bus_busy = 1'b1;
endtask

initial begin
  logic [31:0] d;
  forever begin
    wait (sw_req_pending);
    if (sw_req_write) begin
      fa_tb_top.u_axil.write(LAW'(sw_req_addr), sw_req_data, 4'hf);
    end else begin
      fa_tb_top.u_axil.read(LAW'(sw_req_addr), d);
      sw_req_data = d;
    end
    sw_req_pending = 1'b0;
  end
end

task automatic sw_bus_access(input bit wr, input int unsigned addr, inout bit [31:0] data);
  sw_bus_lock();
  sw_req_write = wr;
  sw_req_addr = addr;
  sw_req_data = data;
  sw_req_pending = 1'b1;
  wait (!sw_req_pending);
  data = sw_req_data;
  sw_bus_busy = 1'b0;
endtask

task automatic reg_rd(input int unsigned addr, output bit [31:0] data);
  bit [31:0] d;
  d = '0;
  sw_bus_access(1'b0, addr, d);
  data = d;
endtask

task automatic reg_wr(input int unsigned addr, input bit [31:0] data);
  bit [31:0] d;
  d = data;
  sw_bus_access(1'b1, addr, d);
endtask

task automatic port_rd(input int unsigned p, input bit [6:0] ofs, output bit [31:0] data);
  reg_rd(preg(p, ofs), data);
endtask

task automatic port_wr(input int unsigned p, input bit [6:0] ofs, input bit [31:0] data);
  reg_wr(preg(p, ofs), data);
endtask

task automatic wait_cycles(int unsigned n);
  repeat (n) @(posedge clk);
endtask

// -----------------------------------------------------------------------------------------
// Memory layout
// -----------------------------------------------------------------------------------------
function automatic longint unsigned sw_port_base(int unsigned p);
  longint unsigned hi;
  hi = (p % 2 == 1) ? 64'h0000_0003_0000_0000 : 64'h0;
  return hi + 64'h1000_0000 + longint'(p) * SW_PORT_SPAN;
endfunction

function automatic longint unsigned sw_clb(int unsigned p);
  return sw_port_base(p) + SW_CLB_OFS;
endfunction

function automatic longint unsigned sw_fb(int unsigned p);
  return sw_port_base(p) + SW_FB_OFS;
endfunction

function automatic longint unsigned sw_ctba(int unsigned p, int unsigned slot);
  return sw_port_base(p) + SW_CT_OFS + longint'(slot) * SW_CT_STRIDE;
endfunction

function automatic void sw_alloc_reset(int unsigned p);
  sw_alloc_ptr[p] = sw_port_base(p) + SW_DATA_OFS;
endfunction

// A buffer of len bytes. ofs: its address modulo 4 KB is forced to 4096 - ofs (crosses the
// next 4 KB boundary when ofs < len) when near_4k, else ofs is added to a 64-byte aligned
// start. ofs must be even.
function automatic longint unsigned sw_alloc(int unsigned p, int unsigned len, int unsigned ofs,
                                             bit near_4k);
  longint unsigned a;
  a = ((sw_alloc_ptr[p] + SW_GUARD + 63) & ~64'd63);
  if (near_4k) begin
    a = ((a + 4095) & ~64'd4095) + 4096 - longint'(ofs);
  end else begin
    a = a + longint'(ofs);
  end
  sw_alloc_ptr[p] = a + longint'(len) + 2 * SW_GUARD;
  if (sw_alloc_ptr[p] >= sw_port_base(p) + SW_PORT_SPAN) begin
    fail($sformatf("port %0d data area exhausted", p));
  end
  return a;
endfunction

// Fill with random bytes through the backdoor and tell the model.
function automatic void sw_fill_random(longint unsigned addr, int unsigned len);
  bit [ 7:0] q [$];
  bit [31:0] r;
  for (int unsigned i = 0; i < len; i++) begin
    if (i % 4 == 0) r = rng.next();
    q.push_back(r[8*(i%4)+:8]);
  end
  fa_tb_top.u_mem.bd_write(addr, q);
  model.mem_set(addr, q);
endfunction

function automatic void sw_write32(longint unsigned addr, bit [31:0] v);
  fa_tb_top.u_mem.bd_write32(addr, v);
endfunction

// -----------------------------------------------------------------------------------------
// Port bring-up, as an AHCI driver: command list and FIS region, FIS receive on, wait for the
// link (PxSSTS.DET = 3) and for the device's signature (PxTFD BSY = DRQ = 0), PxSIG, clear
// PxSERR and PxIS, enable interrupts, start the command list.
// -----------------------------------------------------------------------------------------
task automatic sw_port_setup(int unsigned p);
  bit [31:0] v;
  longint unsigned clb;
  longint unsigned fb;
  clb = sw_clb(p);
  fb  = sw_fb(p);
  sw_alloc_reset(p);
  fa_tb_top.u_mem.bd_fill(clb, 1024, 8'h00);
  fa_tb_top.u_mem.bd_fill(fb, 256, SW_FIS_FILL);
  model.set_clb(p, clb);
  model.set_fis_base(p, fb, SW_FIS_FILL);
  fa_tb_top.u_order.set_fis_region(p, fb, SW_FIS_BYTES);
  port_wr(p, FA_PREG_CLB, clb[31:0]);
  port_wr(p, FA_PREG_CLBU, clb[63:32]);
  port_wr(p, FA_PREG_FB, fb[31:0]);
  port_wr(p, FA_PREG_FBU, fb[63:32]);
  // The signature lands in the FIS region only when FIS receive is on before it arrives.
  port_rd(p, FA_PREG_SSTS, v);
  sw_sig_checkable[p] = (v[3:0] != SW_DET_ESTABLISHED);
  port_wr(p, FA_PREG_CMD, 32'(1) << SW_PXCMD_FRE);
endtask

task automatic sw_wait_link(int unsigned p, int unsigned timeout);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    port_rd(p, FA_PREG_SSTS, v);
    if (v[3:0] == SW_DET_ESTABLISHED) break;
    if (t > timeout) begin
      fail($sformatf("port %0d: PxSSTS.DET = %0d after %0d cycles, link not up", p, v[3:0], timeout
           ));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
  t = 0;
  forever begin
    port_rd(p, FA_PREG_TFD, v);
    if (v[SW_ATA_STS_BSY] == 1'b0 && v[SW_ATA_STS_DRQ] == 1'b0) break;
    if (t > timeout) begin
      fail($sformatf(
           {
             "port %0d: PxTFD = %08h after %0d cycles, no signature (drive: %0d ",
             "signatures, link state %s, %0d frames sent, %0d R_OK, %0d R_ERR, %0d ",
             "SYNC)"
           },
           p,
           v,
           timeout,
           fa_tb_top.drv_sig_count[p],
           fa_tb_top.link_h[p].state.name(),
           fa_tb_top.link_h[p].tx_frames,
           fa_tb_top.link_h[p].tx_ok,
           fa_tb_top.link_h[p].tx_rerr,
           fa_tb_top.link_h[p].tx_sync
           ));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
  model.predict_signature(p, sw_sig_checkable[p]);
endtask

// Checks of the state after bring-up: PxSSTS, PxSIG, PxTFD, PxCMD.FR, the signature in the
// FIS region, PxSERR with the start-up events (COMINIT: DIAG.X, COMWAKE: DIAG.W, PhyRdy:
// DIAG.N) and their PxIS mirrors (PCS, PRCS), plus DHRS when the signature FIS had I = 1.
// The PHY model supports Gen3: with PxSCTL.SPD = 0 (no limit) the link runs at Gen3.
task automatic sw_check_link(int unsigned p);
  sw_check_link_spd(p, 4'd3, 1'b1);
endtask

// spd_exp: PxSSTS.SPD expected. errs_exact = 0: PxSERR and PxIS must hold the start-up bits
// but may hold others (events the caller does not predict, before the link reset).
task automatic sw_check_link_spd(int unsigned p, bit [3:0] spd_exp, bit errs_exact);
  bit [31:0] v;
  bit [31:0] serr_exp;
  bit [31:0] is_exp;
  port_rd(p, FA_PREG_SSTS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSSTS", p), {20'h0, 4'h1, spd_exp, 4'h3}, v, 32'hfff));
  port_rd(p, FA_PREG_SIG, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSIG", p), model.exp_sig[p], v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD", p), model.exp_tfd[p], v, 32'hffff));
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxCMD.FRE/FR", p
      ),
      (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_FR),
      v,
      (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_FR)
  ));
  serr_exp = (32'(1) << FA_TB_SERR_DIAG_X) | (32'(1) << FA_TB_SERR_DIAG_N) |
      (32'(1) << FA_TB_SERR_DIAG_W);
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxSERR after link start-up", p
      ),
      serr_exp,
      v,
      errs_exact ? 32'hffff_ffff : serr_exp
  ));
  is_exp = (32'(1) << FA_TB_PXIS_PCS) | (32'(1) << FA_TB_PXIS_PRCS) | model.exp_is[p];
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxIS after link start-up", p
      ),
      is_exp,
      v,
      errs_exact ? 32'hffff_ffff : is_exp
  ));
  sw_check_fis_region(p);
endtask

// Drive knobs of port p written in fa_tb_top.knob_* take effect (applied at a core edge).
task automatic sw_apply_knobs(int unsigned p);
  fa_tb_top.knob_seq[p]++;
  wait_cycles(2);
endtask

// Clear PxCMD.ST (FRE stays 1) and wait until PxCMD.CR reads 0; the model clears PxCI.
// waited: core cycles from the end of the write to the read that saw CR = 0.
longint unsigned sw_stop_cyc[NP];

task automatic sw_port_stop(int unsigned p, int unsigned timeout, output int unsigned waited);
  bit [31:0] v;
  longint unsigned t0;
  sw_stop_cyc[p] = fa_tb_top.now_cyc();
  port_wr(p, FA_PREG_CMD, 32'(1) << SW_PXCMD_FRE);
  t0 = fa_tb_top.cyc;
  forever begin
    port_rd(p, FA_PREG_CMD, v);
    waited = int'(fa_tb_top.cyc - t0);
    if (v[SW_PXCMD_CR] == 1'b0) break;
    if (waited > timeout) begin
      sw_diag(p);
      fail($sformatf("port %0d: PxCMD.CR still 1 %0d cycles after PxCMD.ST was cleared", p, waited
           ));
      return;
    end
  end
  void'(sb.cmp_int($sformatf("port %0d PxCMD.ST after the stop", p), 0, v[SW_PXCMD_ST]));
  model.predict_stop(p);
endtask

// Core cycles PxSCTL.DET = 1 is held. The design's COMRESET lasts at least its own length
// (480 link cycles, 1,600 core cycles) whatever the hold, so the hold only has to be seen.
localparam int unsigned SW_COMRESET_HOLD = 300;

// COMRESET of port p through PxSCTL.DET (AHCI 1.3.1, section 10.4.2) with speed limit spd
// (PxSCTL.SPD, 0 = none), FIS receive on: while DET = 1 PxSSTS.DET reads 1 (device present,
// no communication), PxTFD 0x7F and PxSIG 0xFFFFFFFF; after DET = 0 the link comes up and the
// drive's signature arrives (sw_wait_link). PxSERR and PxIS are left for the caller.
task automatic sw_comreset(int unsigned p, bit [3:0] spd);
  bit [31:0] v;
  port_wr(p, FA_PREG_SCTL, {24'h0, spd, FA_TB_SCTL_DET_COMRESET});
  wait_cycles(SW_COMRESET_HOLD);
  model.predict_comreset(p);
  port_rd(p, FA_PREG_SSTS, v);
  void'(sb.cmp_reg(
      $sformatf("port %0d PxSSTS.DET during COMRESET", p), {28'h0, FA_TB_DET_PRESENT}, v, 32'hf
  ));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD during COMRESET", p), model.exp_tfd[p], v, 32'hff));
  port_rd(p, FA_PREG_SIG, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSIG during COMRESET", p), model.exp_sig[p], v));
  port_wr(p, FA_PREG_SCTL, {24'h0, spd, FA_TB_SCTL_DET_NONE});
  sw_sig_checkable[p] = 1'b1;
  sw_wait_link(p, 200_000);
endtask

// Clear the start-up status, enable interrupts, PxCMD.ST = 1.
task automatic sw_port_start(int unsigned p);
  bit [31:0] v;
  port_wr(p, FA_PREG_SERR, 32'hffff_ffff);
  port_wr(p, FA_PREG_IS, 32'hffff_ffff);
  reg_wr(int'(FA_REG_IS), 32'(1) << p);
  port_wr(p, FA_PREG_IE, FA_TB_PXIE_ALL);
  model.exp_ie[p] = FA_TB_PXIE_ALL;
  model.clear_is(p, 32'hffff_ffff);
  port_wr(p, FA_PREG_CMD, (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_ST));
  port_rd(p, FA_PREG_CMD, v);
  void'(sb.cmp_reg(
      $sformatf(
          "port %0d PxCMD.ST/CR after start", p
      ),
      (32'(1) << SW_PXCMD_ST) | (32'(1) << SW_PXCMD_CR),
      v,
      (32'(1) << SW_PXCMD_ST) | (32'(1) << SW_PXCMD_CR)
  ));
  sb_check();
endtask

task automatic sw_enable_irq();
  reg_wr(int'(FA_REG_GHC), (32'(1) << SW_GHC_AE) | (32'(1) << SW_GHC_IE));
  model.ghc_ie = 1'b1;
endtask

// Bring up every port in parallel, check the link state, start them.
task automatic sw_bring_up_all(bit check);
  for (int unsigned p = 0; p < NP; p++) sw_port_setup(p);
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    fork
      sw_wait_link(pp, 200_000);
    join_none
  end
  wait fork;
  if (check) for (int unsigned p = 0; p < NP; p++) sw_check_link(p);
  sb_check();
  sw_enable_irq();
  for (int unsigned p = 0; p < NP; p++) sw_port_start(p);
endtask

// -----------------------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------------------
function automatic fa_tb_cmd sw_new_cmd(int unsigned p, int unsigned slot, bit [7:0] opcode,
                                        longint unsigned lba, int unsigned sectors);
  fa_tb_cmd c;
  c = new(p, slot);
  c.opcode = opcode;
  c.lba = 48'(lba);
  c.sectors = sectors;
  c.ctba = sw_ctba(p, slot);
  case (opcode)
    FA_TB_ATA_IDENTIFY: begin
      c.is_pio = 1'b1;
      c.device = 8'h00;
      c.xfer_bytes = FA_TB_SECTOR_BYTES;
    end
    FA_TB_ATA_WRITE_DMA_EXT: begin
      c.is_write   = 1'b1;
      c.xfer_bytes = sectors * FA_TB_SECTOR_BYTES;
    end
    default: c.xfer_bytes = sectors * FA_TB_SECTOR_BYTES;
  endcase
  return c;
endfunction

// PRD ranges of the given sizes (even), each in its own buffer; ofs and near_4k as sw_alloc.
function automatic void sw_add_prd(fa_tb_cmd c, int unsigned bytes, int unsigned ofs, bit near_4k,
                                   bit irq);
  fa_tb_prd_t e;
  e.addr  = sw_alloc(c.port, bytes, ofs, near_4k);
  e.bytes = bytes;
  e.irq   = irq;
  c.prds.push_back(e);
endfunction

// A PRD table for c from a list of entry sizes (even; 0 or the last entry: the rest of the
// transfer). Offsets, 4 KB placement and I bits rotate with the entry index and salt.
function automatic void sw_layout(fa_tb_cmd c, input int unsigned sizes[$], input int salt);
  int unsigned left;
  int unsigned n;
  left = c.xfer_bytes;
  foreach (sizes[i]) begin
    n = (sizes[i] == 0 || sizes[i] > left || i == sizes.size() - 1) ? left : sizes[i];
    sw_add_prd(c, n, 2 * ((i + salt) % 7) + ((i % 3 == 1) ? 30 : 0), (i + salt) % 3 == 2,
               (i + salt) % 4 == 3);
    left -= n;
    if (left == 0) break;
  end
endfunction

// Buffers: the PRD ranges and their guards get random content (for a write, the PRD ranges
// hold the data to be written); for a read, the media content of the range is learnt from
// the drive model (its API) unless the model has predicted it already.
function automatic void sw_prepare(fa_tb_cmd c);
  foreach (c.prds[i]) begin
    sw_fill_random(c.prds[i].addr - SW_GUARD, c.prds[i].bytes + 2 * SW_GUARD);
  end
  if (c.is_write) begin
    model.gather(c, c.wdata);
  end else if (!c.is_pio) begin
    for (int unsigned s = 0; s < c.sectors; s++) begin
      for (int unsigned i = 0; i < FA_TB_SECTOR_DW; i++) begin
        if (!model.media_known(c.port, c.lba + s, i)) begin
          model.media_learn(c.port, c.lba + s, i, fa_tb_top.media_h[c.port].read_dword(c.lba + s, i
                            ));
        end
      end
    end
  end
endfunction

// Command header, CFIS and PRD table into memory (backdoor); model told of the issue.
function automatic void sw_build(fa_tb_cmd c);
  bit [31:0] cf[5];
  longint unsigned h;
  if (c.prds.size() > SW_CT_MAX_PRDS) fail("too many PRD entries for the command table");
  h = sw_clb(c.port) + longint'(c.slot) * SW_CMD_HDR_BYTES;
  // The areas the design may write for this command: its PRD ranges and its PRDBC.
  fa_tb_top.u_order.cmd_begin(c.port, c.slot);
  foreach (c.prds[i]) begin
    fa_tb_top.u_order.cmd_area(c.port, c.slot, 1'b0, c.prds[i].addr, c.prds[i].bytes);
  end
  fa_tb_top.u_order.cmd_area(c.port, c.slot, 1'b1, h + SW_HDR_PRDBC_OFS, 4);
  sw_write32(h + 0, c.hdr_dw0());
  sw_write32(h + 4, 32'h0);
  sw_write32(h + 8, c.ctba[31:0]);
  sw_write32(h + 12, c.ctba[63:32]);
  for (int k = 16; k < 32; k += 4) sw_write32(h + longint'(k), 32'h0);
  fa_tb_top.u_mem.bd_fill(c.ctba, SW_CT_PRDT_OFS, 8'h00);
  c.cfis(cf);
  for (int k = 0; k < 5; k++) sw_write32(c.ctba + longint'(4 * k), cf[k]);
  foreach (c.prds[i]) begin
    longint unsigned e;
    e = c.ctba + SW_CT_PRDT_OFS + longint'(i) * SW_PRD_BYTES;
    sw_write32(e + 0, c.prds[i].addr[31:0]);
    sw_write32(e + 4, c.prds[i].addr[63:32]);
    sw_write32(e + 8, 32'h0);
    sw_write32(e + 12, {c.prds[i].irq, 9'h0, 22'(c.prds[i].bytes - 1)});
  end
  model.predict_issue(c);
endfunction

// Issue the slots of mask (one PxCI write).
task automatic sw_issue(int unsigned p, bit [31:0] mask);
  port_wr(p, FA_PREG_CI, mask);
endtask

// Wait until every slot of mask reads 0 in PxCI: by polling, or (use_irq) by waiting for the
// port's interrupt line and then reading PxCI.
task automatic sw_wait_ci(int unsigned p, bit [31:0] mask, bit use_irq, int unsigned timeout);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    if (use_irq) begin
      while (!fa_tb_top.irq_port[p] && t <= timeout) begin
        @(posedge clk);
        t++;
      end
    end
    port_rd(p, FA_PREG_CI, v);
    if ((v & mask) == 0) break;
    if (t > timeout) begin
      port_rd(p, FA_PREG_IS, v);
      fail($sformatf(
           "port %0d: PxCI slots %08h not done after %0d cycles (PxIS %08h)", p, mask, timeout, v));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
endtask

// Wait until some bit of mask reads 1 in PxIS (polling).
task automatic sw_wait_is(int unsigned p, bit [31:0] mask, int unsigned timeout);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    port_rd(p, FA_PREG_IS, v);
    if ((v & mask) != 0) break;
    if (t > timeout) begin
      sw_diag(p);
      fail($sformatf("port %0d: PxIS bits %08h not set after %0d cycles", p, mask, timeout));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
endtask

// Clear PxSERR, PxIS and the port's IS bit, as a driver does in its recovery.
task automatic sw_clear_status(int unsigned p);
  port_wr(p, FA_PREG_SERR, 32'hffff_ffff);
  port_wr(p, FA_PREG_IS, 32'hffff_ffff);
  reg_wr(int'(FA_REG_IS), 32'(1) << p);
  model.clear_is(p, 32'hffff_ffff);
endtask

// Recovery of a port stopped while its device was still in a command (BSY or DRQ set; AHCI
// 1.3.1, section 10.4.2): clear PxSERR and PxIS, COMRESET, wait for the signature, check the
// link state (PxSERR and PxIS must hold the start-up bits; events before the reset are not
// predicted), clear and start the port.
task automatic sw_recover_reset(int unsigned p);
  sw_clear_status(p);
  sw_comreset(p, 4'd0);
  sw_check_link_spd(p, 4'd3, 1'b0);
  sb_check();
  sw_port_start(p);
endtask

// A WRITE DMA EXT and a READ DMA EXT of the same sectors on port p, checked against the
// model, and the read-back against the written bytes.
task automatic sw_write_read_check(int unsigned p, int unsigned slot, longint unsigned lba,
                                   int unsigned sectors);
  fa_tb_cmd w;
  fa_tb_cmd r;
  fa_tb_cmd q[$];
  bit [7:0] got[$];
  sw_alloc_reset(p);
  w = sw_new_cmd(p, slot % NS, FA_TB_ATA_WRITE_DMA_EXT, lba, sectors);
  sw_layout(w, '{1534, 0}, slot);
  q.push_back(w);
  sw_run_batch(p, q, 1'b0, sw_cmd_timeout(w.xfer_bytes));
  r = sw_new_cmd(p, (slot + 1) % NS, FA_TB_ATA_READ_DMA_EXT, lba, sectors);
  sw_layout(r, '{4096, 0}, slot + 1);
  q.delete();
  q.push_back(r);
  sw_run_batch(p, q, 1'b1, sw_cmd_timeout(r.xfer_bytes));
  foreach (r.prds[j]) begin
    bit [7:0] b[$];
    b = fa_tb_top.u_mem.bd_read(r.prds[j].addr, r.prds[j].bytes);
    foreach (b[m]) got.push_back(b[m]);
  end
  void'(sb.cmp_bytes(
      $sformatf("port %0d read-back of %0d sectors at LBA %0d", p, sectors, lba), 0, w.wdata, got
  ));
  sb_check();
endtask

// A stopped port with nothing to receive starts no AXI transaction: the monitor's log of
// completed transactions stays empty and nothing is open for n cycles.
localparam int unsigned SW_QUIET_CYCLES = 3000;

task automatic sw_check_axi_quiet(string when);
  fa_tb_top.u_mem.u_mon.clear_log();
  wait_cycles(SW_QUIET_CYCLES);
  void'(sb.cmp_int(
      $sformatf(
          "AXI transactions completed in %0d cycles %s", SW_QUIET_CYCLES, when
      ),
      0,
      fa_tb_top.u_mem.u_mon.log_q.size()
  ));
  sw_check_axi_idle($sformatf("%0d cycles %s", SW_QUIET_CYCLES, when));
endtask

// No AXI transaction open on the manager port (the AXI monitor's count, which lists the
// open ones) and no address or write data offered.
function automatic void sw_check_axi_idle(string when);
  void'(sb.cmp_int(
      $sformatf("AXI transactions open %s", when), 1, fa_tb_top.u_mem.u_mon.check_idle()
  ));
  void'(sb.cmp_int($sformatf("AXI ARVALID %s", when), 0, fa_tb_top.axi_arvalid));
  void'(sb.cmp_int($sformatf("AXI AWVALID %s", when), 0, fa_tb_top.axi_awvalid));
  void'(sb.cmp_int($sformatf("AXI WVALID %s", when), 0, fa_tb_top.axi_wvalid));
endfunction

// In the cycle PxCMD.CR of port p fell (recorded by the ordering checker's probe; the fall
// must come after cycle since): no AXI transaction open and no address or write data offered
// (doc/err.rst, stop state machine: CR falls with the PxCI clear after the drain).
function automatic void sw_check_axi_idle_at_cr_fall(int unsigned p, longint unsigned since,
                                                     string when);
  void'(sb.cmp_int(
      $sformatf(
          "port %0d PxCMD.CR fell after cycle %0d %s", p, since, when
      ),
      1,
      fa_tb_top.u_order.cr_fall_cyc[p] > since
  ));
  void'(sb.cmp_int(
      $sformatf(
          "AXI reads open in the cycle PxCMD.CR fell %s", when
      ),
      0,
      fa_tb_top.u_order.cr_fall_rd[p]
  ));
  void'(sb.cmp_int(
      $sformatf(
          "AXI writes open in the cycle PxCMD.CR fell %s", when
      ),
      0,
      fa_tb_top.u_order.cr_fall_wr[p]
  ));
  void'(sb.cmp_int(
      $sformatf(
          "ARVALID/AWVALID/WVALID in the cycle PxCMD.CR fell %s", when
      ),
      0,
      fa_tb_top.u_order.cr_fall_vld[p]
  ));
endfunction

// -----------------------------------------------------------------------------------------
// Checks at completion
// -----------------------------------------------------------------------------------------
task automatic sb_check();
  if (!sb.ok()) fail(sb.first_error);
endtask

function automatic void sw_check_bytes(string what, longint unsigned addr, int unsigned len);
  bit [7:0] e[$];
  bit [7:0] a[$];
  model.mem_get(addr, len, e);
  a = fa_tb_top.u_mem.bd_read(addr, len);
  void'(sb.cmp_bytes(what, addr, e, a));
endfunction

task automatic sw_check_fis_region(int unsigned p);
  bit [7:0] e[$];
  bit [7:0] a[$];
  model.fis_get(p, e);
  if (!sw_sig_checkable[p]) begin
    // Reception was turned on after the link came up: the signature may or may not have been
    // posted; the D2H area is not compared until a command overwrites it.
    a = fa_tb_top.u_mem.bd_read(sw_fb(p), 256);
    for (int i = FA_TB_RFIS_D2H_OFS; i < FA_TB_RFIS_D2H_OFS + 20; i++) e[i] = a[i];
  end
  a = fa_tb_top.u_mem.bd_read(sw_fb(p), 256);
  void'(sb.cmp_bytes($sformatf("port %0d received-FIS region", p), sw_fb(p), e, a));
endtask

// Memory and media effects of one completed command, predicted by the model.
function automatic void sw_check_cmd(fa_tb_cmd c);
  bit [31:0] e[$];
  bit [31:0] a[$];
  longint unsigned h;
  dw_q_t ident;
  if (c.is_pio) ident = fa_tb_top.ident_q[c.port];
  model.predict_done(c, ident);
  if (!c.is_pio) sw_sig_checkable[c.port] = 1'b1;  // the D2H area now holds a predicted FIS
  cov.sample(c);
  // The ordering checker saw the slot's bit clear, and saw every byte of a read arrive in the
  // PRD ranges exactly once (none for a write: memory is only read).
  void'(sb.cmp_int(
      $sformatf(
          "port %0d slot %0d completion seen by the ordering checker", c.port, c.slot
      ),
      1,
      fa_tb_top.u_order.cmd_completed(
          c.port, c.slot)
  ));
  void'(sb.cmp_int(
      $sformatf(
          "port %0d slot %0d bytes written into its PRD ranges", c.port, c.slot
      ),
      c.is_write ? 0 : c.xfer_bytes,
      fa_tb_top.u_order.cmd_bytes(
          c.port, c.slot)
  ));
  foreach (c.prds[i]) begin
    sw_check_bytes($sformatf("port %0d slot %0d PRD %0d buffer (with guards)", c.port, c.slot, i),
                   c.prds[i].addr - SW_GUARD, c.prds[i].bytes + 2 * SW_GUARD);
  end
  if (c.is_write) begin
    for (int unsigned s = 0; s < c.sectors; s++) begin
      for (int unsigned i = 0; i < FA_TB_SECTOR_DW; i++) begin
        e.push_back(model.media_get(c.port, c.lba + s, i));
        a.push_back(fa_tb_top.media_h[c.port].read_dword(c.lba + s, i));
      end
    end
    void'(sb.cmp_dwords($sformatf("port %0d media after WRITE at LBA %0d", c.port, c.lba), e, a));
  end
  e.delete();
  a.delete();
  h = sw_clb(c.port) + longint'(c.slot) * SW_CMD_HDR_BYTES;
  for (int k = 0; k < 8; k++) begin
    e.push_back(model.hdr_exp[c.port][c.slot][k]);
    a.push_back(fa_tb_top.u_mem.bd_read32(h + longint'(4 * k)));
  end
  void'(sb.cmp_dwords(
      $sformatf("port %0d slot %0d command header (PRDBC in dword 1)", c.port, c.slot), e, a
  ));
endfunction

// End of a test: every host byte the model watches, every port's FIS region and every media
// dword it predicted are compared once more (late or stray writes after the per-command
// checks).
task automatic sw_final_check();
  longint unsigned a;
  int unsigned bad;
  bad = 0;
  if (model.mem_exp.first(a)) begin
    do begin
      if (fa_tb_top.u_mem.bd_read_byte(a) != model.mem_exp[a]) begin
        if (bad == 0) begin
          void'(sb.cmp_reg(
              $sformatf(
                  "final check of host memory at 0x%0h", a
              ),
              32'(model.mem_exp[a]),
              32'(fa_tb_top.u_mem.bd_read_byte(
                  a
              )),
              32'hff
          ));
        end
        bad++;
      end
    end while (model.mem_exp.next(
        a
    ));
  end
  for (int unsigned p = 0; p < NP; p++) begin
    if (model.fb[p] != 0) sw_check_fis_region(p);
    if (model.media_exp[p].first(a)) begin
      do begin
        void'(sb.cmp_reg(
            $sformatf(
                "final check of port %0d media at LBA %0d dword %0d",
                p,
                a / FA_TB_SECTOR_DW,
                a % FA_TB_SECTOR_DW
            ),
            model.media_exp[p][a],
            fa_tb_top.media_h[p].read_dword(
                a / FA_TB_SECTOR_DW, int'(a % FA_TB_SECTOR_DW))
        ));
        if (!sb.ok()) break;
      end while (model.media_exp[p].next(
          a
      ));
    end
  end
endtask

// Register and interrupt state of a port after its outstanding commands completed; then
// PxIS and IS are cleared and the interrupt line must fall.
task automatic sw_check_port(int unsigned p);
  bit [31:0] v;
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI", p), model.exp_ci[p], v));
  port_rd(p, FA_PREG_TFD, v);
  void'(sb.cmp_reg($sformatf("port %0d PxTFD", p), model.exp_tfd[p], v, 32'hffff));
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR", p), 32'h0, v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS", p), model.exp_is[p], v));
  wait_cycles(2);
  void'(sb.cmp_int($sformatf("port %0d irq_port_o", p), model.irq_port(p), fa_tb_top.irq_port[p]));
  reg_rd(int'(FA_REG_IS), v);
  void'(sb.cmp_reg(
      $sformatf("IS bit of port %0d", p), 32'(model.is_pending(p)) << p, v, 32'(1) << p
  ));
  sw_check_fis_region(p);
  port_wr(p, FA_PREG_IS, model.exp_is[p]);
  model.clear_is(p, 32'hffff_ffff);
  reg_wr(int'(FA_REG_IS), 32'(1) << p);
  wait_cycles(2);
  void'(sb.cmp_int(
      $sformatf("port %0d irq_port_o after clearing PxIS", p), 0, fa_tb_top.irq_port[p]
  ));
  sb_check();
endtask

// Register state of a port, printed before a failure to help the diagnosis.
task automatic sw_diag(int unsigned p);
  bit [31:0] v[6];
  port_rd(p, FA_PREG_CI, v[0]);
  port_rd(p, FA_PREG_IS, v[1]);
  port_rd(p, FA_PREG_TFD, v[2]);
  port_rd(p, FA_PREG_SERR, v[3]);
  port_rd(p, FA_PREG_CMD, v[4]);
  port_rd(p, FA_PREG_SACT, v[5]);
  $display("[sw] port %0d: PxCI %08h PxIS %08h PxTFD %08h PxSERR %08h PxCMD %08h PxSACT %08h", p,
           v[0], v[1], v[2], v[3], v[4], v[5]);
endtask

// One batch on one port: build and issue the commands (one PxCI write), wait, check each.
task automatic sw_run_batch(int unsigned p, fa_tb_cmd cmds[$], bit use_irq, int unsigned timeout);
  bit [31:0] mask;
  mask = 0;
  foreach (cmds[i]) begin
    sw_prepare(cmds[i]);
    sw_build(cmds[i]);
    mask |= 32'(1) << cmds[i].slot;
    cmds[i].issue_cyc = fa_tb_top.now_cyc();
  end
  sw_issue(p, mask);
  sw_wait_ci(p, mask, use_irq, timeout);
  foreach (cmds[i]) begin
    cmds[i].done_cyc = fa_tb_top.now_cyc();
    sw_check_cmd(cmds[i]);
  end
  if (!sb.ok()) sw_diag(p);
  sb_check();
  sw_check_port(p);
endtask

// Transfer time bound for the watchdogs of a command: link time at Gen3 (about 2 core cycles
// per payload byte at 150 MHz x 4 bytes, 500 MHz core) with generous margin.
function automatic int unsigned sw_cmd_timeout(int unsigned bytes);
  return 50_000 + 8 * bytes;
endfunction
