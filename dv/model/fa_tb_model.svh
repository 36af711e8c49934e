// Transaction-level reference model of the host bus adapter, written from doc/registers.rst,
// doc/architecture.rst and the Serial ATA and AHCI specifications (not from the RTL). From
// the commands the software layer builds and the drive's media image it predicts:
// - host memory: READ and IDENTIFY data scattered over the PRD ranges, every other watched
//   byte (guards around buffers, write buffers) unchanged;
// - the media after a WRITE: the host bytes gathered from the PRD ranges;
// - the received-FIS region of each port (FBS off, 256 bytes): the signature D2H Register FIS
//   after link up, the D2H Register FIS at 0x40 that ends a DMA command, the PIO Setup FIS at
//   0x20 of IDENTIFY DEVICE; the rest of the region keeps its initial pattern;
// - the command header after completion (PRDBC = bytes transferred);
// - PxCI, PxIS, PxTFD, PxSIG, PxSSTS and the interrupt lines.
// What the drive sends follows its documented ATA behaviour: status 0x50 with I = 1 and zero
// LBA/count fields for a good DMA command; PIO Setup (D = 1, I = 1, status 0x58, E_Status
// 0x50, 512 bytes) for IDENTIFY DEVICE; signature status 0x50, error 0x01, LBA low 1,
// count 1 (a disk) after every reset, I = 0.
// PxIS and PxSERR bits of the error predictions (AHCI 1.3.1, sections 3.3.5 and 3.3.12), the
// unknown-FIS area of the received-FIS region (section 4.2.1) and ATA error bits.
localparam int unsigned FA_TB_PXIS_UFS = 4;
localparam int unsigned FA_TB_PXIS_INFS = 26;
localparam int unsigned FA_TB_PXIS_IFS = 27;
localparam int unsigned FA_TB_PXIS_HBDS = 28;
localparam int unsigned FA_TB_PXIS_HBFS = 29;
localparam int unsigned FA_TB_SERR_ERR_T = 8;
localparam int unsigned FA_TB_SERR_ERR_E = 11;
localparam int unsigned FA_TB_SERR_DIAG_B = 19;
localparam int unsigned FA_TB_SERR_DIAG_C = 21;
localparam int unsigned FA_TB_SERR_DIAG_H = 22;
localparam int unsigned FA_TB_SERR_DIAG_F = 25;
localparam int unsigned FA_TB_RFIS_UFIS_OFS = 'h60;
localparam bit [7:0] FA_TB_ATA_ERR_ICRC = 8'h80;
localparam bit [7:0] FA_TB_FIS_DATA = 8'h46;

class fa_tb_model;
  int unsigned np;
  int unsigned ns;
  // Host memory the tests placed or expect: byte address -> byte.
  bit [7:0] mem_exp[longint unsigned];
  // Media of each port's drive: key LBA * 128 + dword -> dword.
  bit [31:0] media_exp[FA_TB_MAX_PORTS][longint unsigned];
  // Received-FIS region of each port.
  bit [7:0] fis_img[FA_TB_MAX_PORTS][256];
  longint unsigned fb[FA_TB_MAX_PORTS];
  longint unsigned clb[FA_TB_MAX_PORTS];
  // Command headers: 8 dwords per slot.
  bit [31:0] hdr_exp[FA_TB_MAX_PORTS][FA_TB_MAX_SLOTS][8];
  // Registers.
  bit [31:0] exp_ci[FA_TB_MAX_PORTS];
  bit [31:0] exp_is[FA_TB_MAX_PORTS];
  bit [31:0] exp_ie[FA_TB_MAX_PORTS];
  bit [31:0] exp_tfd[FA_TB_MAX_PORTS];
  bit [31:0] exp_sig[FA_TB_MAX_PORTS];
  // PxSERR bits of the error predictions (predict_serr); the other tests expect 0 or the
  // link start-up bits and do not use it.
  bit [31:0] exp_serr[FA_TB_MAX_PORTS];
  bit ghc_ie;
  // What each port's drive sends as its signature (drive knobs, set by the tests).
  bit [31:0] drv_sig[FA_TB_MAX_PORTS];
  bit drv_sig_irq[FA_TB_MAX_PORTS];

  function new(int unsigned n_ports, int unsigned n_slots);
    np = n_ports;
    ns = n_slots;
    ghc_ie = 1'b0;
    for (int p = 0; p < FA_TB_MAX_PORTS; p++) begin
      exp_ci[p]      = 0;
      exp_is[p]      = 0;
      exp_ie[p]      = 0;
      exp_tfd[p]     = FA_TB_TFD_RESET;
      exp_sig[p]     = FA_TB_SIG_RESET;
      drv_sig[p]     = FA_TB_SIG_DISK;
      drv_sig_irq[p] = 1'b0;
      fb[p]          = 0;
      clb[p]         = 0;
      foreach (fis_img[p][i]) fis_img[p][i] = 8'h00;
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Host memory
  // -----------------------------------------------------------------------------------------
  // The test wrote these bytes into memory (backdoor); they are expected to stay.
  function void mem_set(longint unsigned addr, const ref bit [7:0] q[$]);
    foreach (q[i]) mem_exp[addr+longint'(i)] = q[i];
  endfunction

  function void mem_get(longint unsigned addr, int unsigned len, output bit [7:0] q[$]);
    q.delete();
    for (int unsigned i = 0; i < len; i++) begin
      if (mem_exp.exists(addr + i)) q.push_back(mem_exp[addr+i]);
      else q.push_back(8'h00);
    end
  endfunction

  function void mem_forget(longint unsigned addr, int unsigned len);
    for (int unsigned i = 0; i < len; i++) mem_exp.delete(addr + i);
  endfunction

  // The bytes are what the test read back at a point after which nothing may write them
  // (a stopped port): from now on they are expected to stay.
  function void mem_freeze(longint unsigned addr, const ref bit [7:0] q[$]);
    mem_set(addr, q);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Media
  // -----------------------------------------------------------------------------------------
  function longint unsigned media_key(longint unsigned lba, int unsigned idx);
    return lba * FA_TB_SECTOR_DW + idx;
  endfunction

  function bit media_known(int unsigned p, longint unsigned lba, int unsigned idx);
    return media_exp[p].exists(media_key(lba, idx));
  endfunction

  // The media content at the time the test looked (drive API), for dwords not predicted yet.
  function void media_learn(int unsigned p, longint unsigned lba, int unsigned idx, bit [31:0] v);
    if (!media_known(p, lba, idx)) media_exp[p][media_key(lba, idx)] = v;
  endfunction

  function bit [31:0] media_get(int unsigned p, longint unsigned lba, int unsigned idx);
    return media_exp[p][media_key(lba, idx)];
  endfunction

  // Sectors whose content is unknown after an interrupted write: no longer predicted.
  function void media_forget(int unsigned p, longint unsigned lba, int unsigned sectors);
    for (longint unsigned k = 0; k < longint'(sectors) * FA_TB_SECTOR_DW; k++) begin
      media_exp[p].delete(media_key(lba, 0) + k);
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // FIS region
  // -----------------------------------------------------------------------------------------
  function void set_fis_base(int unsigned p, longint unsigned base, bit [7:0] fill);
    fb[p] = base;
    foreach (fis_img[p][i]) fis_img[p][i] = fill;
  endfunction

  function void fis_put(int unsigned p, int unsigned ofs, const ref bit [31:0] dw[$]);
    foreach (dw[i]) begin
      for (int b = 0; b < 4; b++) fis_img[p][ofs+4*i+b] = dw[i][8*b+:8];
    end
  endfunction

  function void fis_get(int unsigned p, output bit [7:0] q[$]);
    q.delete();
    foreach (fis_img[p][i]) q.push_back(fis_img[p][i]);
  endfunction

  // D2H Register FIS (Serial ATA specification, Register FIS device to host), PMP 0.
  function void d2h_fis(bit [7:0] status, bit [7:0] error, bit i, bit [47:0] lba, bit [15:0] count,
                        output bit [31:0] dw[$]);
    dw.delete();
    dw.push_back({error, status, 1'b0, i, 2'b00, 4'h0, FA_TB_FIS_D2H});
    dw.push_back({8'h00, lba[23:0]});
    dw.push_back({8'h00, lba[47:24]});
    dw.push_back({16'h0000, count});
    dw.push_back(32'h0000_0000);
  endfunction

  // PIO Setup FIS (Serial ATA specification), data from device to host, PMP 0.
  function void pio_setup_fis(bit [7:0] status, bit [7:0] error, bit i, bit [7:0] e_status,
                              bit [15:0] count, output bit [31:0] dw[$]);
    dw.delete();
    dw.push_back({error, status, 1'b0, i, 1'b1, 1'b0, 4'h0, FA_TB_FIS_PIO_SETUP});
    dw.push_back(32'h0000_0000);
    dw.push_back(32'h0000_0000);
    dw.push_back({e_status, 24'h00_0000});
    dw.push_back({16'h0000, count});
  endfunction

  // -----------------------------------------------------------------------------------------
  // Link bring-up: the drive's signature. posted = FIS reception was on when it arrived.
  // The signature D2H Register FIS carries {LBA high, LBA mid, LBA low, sector count}
  // (Serial ATA specification, software reset protocol; AHCI 1.3.1 PxSIG), status 0x50 and
  // error 0x01 (diagnostic code: no error); its I bit sets PxIS.DHRS.
  // -----------------------------------------------------------------------------------------
  function void set_drive_signature(int unsigned p, bit [31:0] sig, bit irq);
    drv_sig[p] = sig;
    drv_sig_irq[p] = irq;
  endfunction

  function void predict_signature(int unsigned p, bit posted);
    bit [31:0] dw[$];
    d2h_fis(FA_TB_ATA_STS_GOOD, 8'h01, drv_sig_irq[p], {24'h00_0000, drv_sig[p][31:8]}, {
            8'h00, drv_sig[p][7:0]}, dw);
    if (posted) fis_put(p, FA_TB_RFIS_D2H_OFS, dw);
    exp_tfd[p] = {16'h0000, 8'h01, FA_TB_ATA_STS_GOOD};
    exp_sig[p] = drv_sig[p];
    if (drv_sig_irq[p]) exp_is[p] |= 32'(1) << FA_TB_PXIS_DHRS;
  endfunction

  // PxSCTL.DET = 1 (COMRESET): PxTFD.STS reads 0x7F (AHCI 1.3.1, section 10.4.2) and PxSIG
  // is invalid until the next signature (doc/xport.rst, link reset).
  function void predict_comreset(int unsigned p);
    exp_tfd[p] = FA_TB_TFD_RESET;
    exp_sig[p] = FA_TB_SIG_RESET;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Commands
  // -----------------------------------------------------------------------------------------
  function void set_clb(int unsigned p, longint unsigned base);
    clb[p] = base;
  endfunction

  function void predict_issue(fa_tb_cmd c);
    bit [31:0] h;
    h = c.hdr_dw0();
    hdr_exp[c.port][c.slot][0] = h;
    hdr_exp[c.port][c.slot][1] = 32'h0;  // PRDBC: software clears it before issue
    hdr_exp[c.port][c.slot][2] = c.ctba[31:0];
    hdr_exp[c.port][c.slot][3] = c.ctba[63:32];
    for (int k = 4; k < 8; k++) hdr_exp[c.port][c.slot][k] = 32'h0;
    exp_ci[c.port] |= 32'(1) << c.slot;
  endfunction

  // Host bytes of a write command, gathered from the PRD ranges in order.
  function void gather(fa_tb_cmd c, output bit [7:0] q[$]);
    int unsigned left;
    q.delete();
    left = c.xfer_bytes;
    foreach (c.prds[k]) begin
      for (int unsigned b = 0; b < c.prds[k].bytes && left > 0; b++) begin
        q.push_back(mem_exp.exists(c.prds[k].addr + b) ? mem_exp[c.prds[k].addr+b] : 8'h00);
        left--;
      end
    end
  endfunction

  // Device-to-memory stream scattered over the PRD ranges in order.
  function void scatter(fa_tb_cmd c, const ref bit [7:0] q[$]);
    int unsigned pos;
    pos = 0;
    foreach (c.prds[k]) begin
      for (int unsigned b = 0; b < c.prds[k].bytes && pos < q.size(); b++) begin
        mem_exp[c.prds[k].addr+b] = q[pos];
        pos++;
      end
    end
  endfunction

  // A good completion of c. ident: the drive's IDENTIFY data (IDENTIFY DEVICE only).
  function void predict_done(fa_tb_cmd c, const ref bit [31:0] ident[$]);
    bit [ 7:0] q   [$];
    bit [31:0] dw  [$];
    bit [31:0] v;
    int unsigned p;
    p = c.port;
    if (c.is_pio) begin
      foreach (ident[i]) for (int b = 0; b < 4; b++) q.push_back(ident[i][8*b+:8]);
      scatter(c, q);
      pio_setup_fis(FA_TB_ATA_STS_GOOD | FA_TB_ATA_STS_DRQ, 8'h00, 1'b1, FA_TB_ATA_STS_GOOD,
                    16'(c.xfer_bytes), dw);
      fis_put(p, FA_TB_RFIS_PIO_OFS, dw);
      exp_is[p] |= 32'(1) << FA_TB_PXIS_PSS;
    end else if (c.is_write) begin
      gather(c, q);
      for (int unsigned i = 0; i < q.size() / 4; i++) begin
        v = {q[4*i+3], q[4*i+2], q[4*i+1], q[4*i]};
        media_exp[p][media_key(c.lba, 0)+i] = v;
      end
      d2h_fis(FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, '0, dw);
      fis_put(p, FA_TB_RFIS_D2H_OFS, dw);
      exp_is[p] |= 32'(1) << FA_TB_PXIS_DHRS;
    end else begin
      for (int unsigned i = 0; i < c.xfer_bytes / 4; i++) begin
        v = media_exp[p][media_key(c.lba, 0)+i];
        for (int b = 0; b < 4; b++) q.push_back(v[8*b+:8]);
      end
      scatter(c, q);
      d2h_fis(FA_TB_ATA_STS_GOOD, 8'h00, 1'b1, '0, '0, dw);
      fis_put(p, FA_TB_RFIS_D2H_OFS, dw);
      exp_is[p] |= 32'(1) << FA_TB_PXIS_DHRS;
    end
    if (c.irq_prd_done()) exp_is[p] |= 32'(1) << FA_TB_PXIS_DPS;
    hdr_exp[p][c.slot][1] = c.xfer_bytes;
    exp_tfd[p] = {16'h0000, 8'h00, FA_TB_ATA_STS_GOOD};
    exp_ci[p] &= ~(32'(1) << c.slot);
  endfunction

  // A command ended by the device with ERR in the D2H Register FIS (AHCI 1.3.1, sections
  // 5.3.8 and 6.2.2, doc/err.rst): the FIS is posted at 0x40, PxTFD takes its status and
  // error, PxIS.TFES sets, and the slot stays set in PxCI. PxIS.DHRS does not set although
  // the FIS has I = 1: RegFIS:Entry goes to ERR:FatalTaskfile when the status has ERR, before
  // the state that sets DHRS. A read first moved data_bytes of the stream into the PRD
  // ranges. The drive sends the command's LBA and a zero count in the FIS.
  function void predict_dev_error(fa_tb_cmd c, bit [7:0] status, bit [7:0] error,
                                  int unsigned data_bytes);
    bit [7:0] q[$];
    bit [31:0] dw[$];
    bit [31:0] v;
    int unsigned p;
    p = c.port;
    if (!c.is_write && !c.is_pio) begin
      for (int unsigned i = 0; i < data_bytes / 4; i++) begin
        v = media_exp[p][media_key(c.lba, 0)+i];
        for (int b = 0; b < 4; b++) q.push_back(v[8*b+:8]);
      end
      scatter(c, q);
    end
    d2h_fis(status, error, 1'b1, c.lba, '0, dw);
    fis_put(p, FA_TB_RFIS_D2H_OFS, dw);
    exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
    exp_tfd[p] = {16'h0000, error, status};
  endfunction

  // -----------------------------------------------------------------------------------------
  // Error predictions (doc/err.rst errors table, doc/xport.rst, doc/rfis.rst)
  // -----------------------------------------------------------------------------------------
  // An error event: the PxIS and PxSERR bits it sets.
  function void predict_serr(int unsigned p, bit [31:0] is_bits, bit [31:0] serr_bits);
    exp_is[p] |= is_bits;
    exp_serr[p] |= serr_bits;
  endfunction

  // Software cleared PxSERR (write 1 to clear); UFS reads PxSERR.DIAG.F.
  function void clear_serr(int unsigned p, bit [31:0] mask);
    exp_serr[p] &= ~mask;
    if (mask[FA_TB_SERR_DIAG_F]) exp_is[p] &= ~(32'(1) << FA_TB_PXIS_UFS);
  endfunction

  // A D2H Register FIS the device sends while its command cannot complete (the port is halted
  // after a fatal error, or a failed write removes the PxCI clear): register effects only.
  // posted: the FIS reaches the FIS region at 0x40 (its write did not fail). PxTFD takes
  // status and error; I without ERR sets PxIS.DHRS, ERR sets PxIS.TFES; PxCI keeps the slot.
  function void predict_d2h_no_completion(int unsigned p, bit [7:0] status, bit [7:0] error, bit i,
                                          bit [47:0] lba, bit posted);
    bit [31:0] dw[$];
    d2h_fis(status, error, i, lba, '0, dw);
    if (posted) fis_put(p, FA_TB_RFIS_D2H_OFS, dw);
    exp_tfd[p] = {16'h0000, error, status};
    if (status & FA_TB_ATA_STS_ERR) exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
    else if (i) exp_is[p] |= 32'(1) << FA_TB_PXIS_DHRS;
  endfunction

  // An unknown FIS type from the device: posted at 0x60 (at most 16 dwords), PxIS.UFS, which
  // reads PxSERR.DIAG.F.
  function void predict_ufis(int unsigned p, const ref bit [31:0] dw[$]);
    bit [31:0] q[$];
    foreach (dw[i]) if (i < 16) q.push_back(dw[i]);
    fis_put(p, FA_TB_RFIS_UFIS_OFS, q);
    exp_is[p] |= 32'(1) << FA_TB_PXIS_UFS;
    exp_serr[p] |= 32'(1) << FA_TB_SERR_DIAG_F;
  endfunction

  // The first n bytes of a read's stream reached the PRD ranges (data written through before
  // the frame's end status was known).
  function void predict_read_prefix(fa_tb_cmd c, int unsigned n);
    bit [ 7:0] q [$];
    bit [31:0] v;
    for (int unsigned i = 0; i < n / 4; i++) begin
      v = media_exp[c.port][media_key(c.lba, 0)+i];
      for (int b = 0; b < 4; b++) q.push_back(v[8*b+:8]);
    end
    scatter(c, q);
  endfunction

  // The first n bytes of c moved: a PRD entry with the I bit that lies wholly within them
  // sets PxIS.DPS (AHCI 1.3.1, section 4.2.3.3, PRD DW3.I, and section 3.3.5), whatever
  // happens to the command afterwards (a failed FIS-region write, an error after the entry).
  function void predict_prd_irq(fa_tb_cmd c, int unsigned n);
    int unsigned pos;
    pos = 0;
    foreach (c.prds[i]) begin
      pos += c.prds[i].bytes;
      if (pos > n) break;
      if (c.prds[i].irq) exp_is[c.port] |= 32'(1) << FA_TB_PXIS_DPS;
    end
  endfunction

  // PxCMD.ST cleared and CR read 0: the stop sequence cleared every PxCI and PxSACT bit.
  function void predict_stop(int unsigned p);
    exp_ci[p] = 0;
  endfunction

  // Software cleared PxIS bits (write 1 to clear).
  function void clear_is(int unsigned p, bit [31:0] mask);
    exp_is[p] &= ~mask;
  endfunction

  // IS bit p: an enabled PxIS bit is set (not gated by GHC.IE).
  function bit is_pending(int unsigned p);
    return (exp_is[p] & exp_ie[p]) != 0;
  endfunction

  // irq_port_o[p] = GHC.IE & |(PxIS & PxIE) (coalescing off).
  function bit irq_port(int unsigned p);
    return ghc_ie && is_pending(p);
  endfunction

  `include "fa_tb_model_ncq.svh"
endclass
