// Register reference model of the register and interrupt unit, written from the register
// chapter of the specification (doc/registers.rst) and the Serial ATA AHCI specification,
// revision 1.3.1, section 3. Offsets, bit positions and reset values are typed in here, not
// taken from the design's package, so that a wrong design constant shows as a mismatch.
//
// State: every global and port register, the registered hardware levels (PxSSTS, PxCMD.CR,
// FR, CCS, CPS), the interrupt flops, the issue strobes and the coalescing count.
// One call of cycle() is one rising clock edge of the core clock: it applies the software
// write that the unit applies at this edge (if any) and the hardware updates held in the
// input flops (the port_i values of the previous edge), software winning bit by bit, then
// loads the input flops with this edge's port_i values. Reads (read()) and outputs
// (irq(), irq_port(), the reg2hw accessors) give the state after the last edge.
// Transaction-level use (top-level tests): sw_write() applies one write and lets the derived
// state (IS, interrupt lines) settle; observe() loads the fields that hardware owns from a
// value read back; hw_mask() names the bits whose value hardware may change by itself.
// GHC.HR: a GHC write with bit 0 starts the sequence (ST, FRE, SDE cleared; HR reads 1;
// writes are dropped by the caller while hr_active()); the caller passes restore = 1 to the
// cycle() of the edge at which the unit restores the defaults (it checks that edge's timing).
class fa_reg_model;

  // ---------------------------------------------------------------------------------------
  // Register map of doc/registers.rst
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAXP = 8;
  localparam int unsigned PORT_BASE = 'h100;
  localparam int unsigned PORT_STRIDE = 'h80;
  localparam int unsigned SPACE_END = 'h1000;

  localparam int unsigned G_CAP = 'h000;
  localparam int unsigned G_GHC = 'h004;
  localparam int unsigned G_IS = 'h008;
  localparam int unsigned G_PI = 'h00C;
  localparam int unsigned G_VS = 'h010;
  localparam int unsigned G_CCC_CTL = 'h014;
  localparam int unsigned G_CCC_PORTS = 'h018;
  localparam int unsigned G_EM_LOC = 'h01C;
  localparam int unsigned G_EM_CTL = 'h020;
  localparam int unsigned G_CAP2 = 'h024;
  localparam int unsigned G_BOHC = 'h028;
  localparam int unsigned G_QOS_TICK = 'h0A0;
  localparam int unsigned G_AXI_ATTR = 'h0A4;
  localparam int unsigned G_URG_IDS = 'h0A8;
  localparam int unsigned G_CFG0 = 'h0AC;
  localparam int unsigned G_CFG1 = 'h0B0;
  localparam int unsigned G_CCC_TICK = 'h0B4;

  localparam int unsigned P_CLB = 'h00;
  localparam int unsigned P_CLBU = 'h04;
  localparam int unsigned P_FB = 'h08;
  localparam int unsigned P_FBU = 'h0C;
  localparam int unsigned P_IS = 'h10;
  localparam int unsigned P_IE = 'h14;
  localparam int unsigned P_CMD = 'h18;
  localparam int unsigned P_TFD = 'h20;
  localparam int unsigned P_SIG = 'h24;
  localparam int unsigned P_SSTS = 'h28;
  localparam int unsigned P_SCTL = 'h2C;
  localparam int unsigned P_SERR = 'h30;
  localparam int unsigned P_SACT = 'h34;
  localparam int unsigned P_CI = 'h38;
  localparam int unsigned P_SNTF = 'h3C;
  localparam int unsigned P_FBS = 'h40;
  localparam int unsigned P_DEVSLP = 'h44;
  localparam int unsigned P_QOS = 'h70;
  localparam int unsigned P_TB = 'h74;
  localparam int unsigned P_SCLS0 = 'h78;
  localparam int unsigned P_SCLS1 = 'h7C;

  // Capabilities the specification lists as "not yet built": CCCS, FBSS, SPM, SSNTF, SNCQ.
  localparam bit CAP_CCCS = 1'b0;
  localparam bit CAP_FBSS = 1'b0;
  localparam bit CAP_SPM = 1'b0;
  localparam bit CAP_SSNTF = 1'b0;
  localparam bit CAP_SNCQ = 1'b0;

  // Field masks.
  localparam bit [31:0] GHC_AE = 32'h8000_0000;
  localparam bit [31:0] CLB_RW = 32'hFFFF_FC00;
  localparam bit [31:0] FB_RW = 32'hFFFF_FF00;
  localparam bit [31:0] PXIS_READ = 32'h7DC0_007F;
  localparam bit [31:0] PXIS_W1C = 32'h7D80_002F;
  localparam bit [31:0] PXIE_RW = 32'h7DC0_007F;
  localparam bit [31:0] SERR_IMPL = 32'h07FF_0F03;
  localparam bit [31:0] QOS_RW = 32'hFFFF_3FFF;
  localparam bit [31:0] SCTL_RW = 32'h0000_0FFF;
  localparam bit [31:0] BOHC_RW = 32'h0000_0017;  // BOS, OOS, SOOE, BB
  localparam bit [31:0] CCC_CTL_RW = 32'hFFFF_FF01;  // EN, CC, TV

  // PxIS bits that mirror PxSERR bits (AHCI 1.3.1): UFS = DIAG.F, PCS = DIAG.X,
  // PRCS = DIAG.N.
  localparam int unsigned IS_UFS = 4;
  localparam int unsigned IS_PCS = 6;
  localparam int unsigned IS_PRCS = 22;
  localparam int unsigned SERR_DIAG_N = 16;
  localparam int unsigned SERR_DIAG_F = 25;
  localparam int unsigned SERR_DIAG_X = 26;
  // PxIS bits that coalescing takes out of the interrupt: DHRS, SDBS, DPS.
  localparam bit [31:0] PXIS_COALESCED = 32'h0000_0029;

  localparam int unsigned CMD_ST = 0;
  localparam int unsigned CMD_CLO = 3;
  localparam int unsigned CMD_FRE = 4;
  localparam int unsigned CMD_FR = 14;
  localparam int unsigned CMD_CR = 15;
  localparam int unsigned CMD_CPS = 16;
  localparam int unsigned CMD_ATAPI = 24;
  localparam int unsigned CMD_DLAE = 25;

  // Coalescing: pipeline stages from the completion to the count compare (doc/regs.rst: a
  // completion at port_i in cycle t sets IS bit INT in cycle t + 7).
  localparam int unsigned CCC_STAGES = 4;

  // ---------------------------------------------------------------------------------------
  // Hardware inputs of one port in one cycle (the hw2reg fields of doc/interfaces.rst)
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit [31:0] ci_clr;
    bit [31:0] sact_clr;
    bit [31:0] is_set;
    bit [31:0] serr_set;
    bit        tfd_we;
    bit [7:0]  tfd_sts;
    bit [7:0]  tfd_err;
    bit        sig_we;
    bit [31:0] sig;
    bit [15:0] sntf_set;
    bit [3:0]  ssts_det;
    bit [3:0]  ssts_spd;
    bit [3:0]  ssts_ipm;
    bit        cmd_cr;
    bit        cmd_fr;
    bit [4:0]  cmd_ccs;
    bit        cmd_cps;
    bit        cmd_clo_clr;
    bit        fbs_sde_set;
    bit [3:0]  fbs_dwe;
    bit        fbs_dec_clr;
  } hw_t;

  // Per-port register contents.
  typedef struct {
    bit [31:0] clb;
    bit [31:0] clbu;
    bit [31:0] fb;
    bit [31:0] fbu;
    bit [31:0] is;
    bit [31:0] ie;
    bit        st;
    bit        clo;
    bit        fre;
    bit        atapi;
    bit        dlae;
    bit [15:0] tfd;
    bit [31:0] sig;
    bit [11:0] sctl;
    bit [31:0] serr;
    bit [31:0] sact;
    bit [31:0] ci;
    bit [15:0] sntf;
    bit        fbs_dec;
    bit        fbs_sde;
    bit [3:0]  fbs_dev;
    bit [3:0]  fbs_dwe;
    bit [31:0] qos;
    bit [31:0] tb;
    bit [31:0] scls0;
    bit [31:0] scls1;
  } port_t;

  // ---------------------------------------------------------------------------------------
  // Configuration and state
  // ---------------------------------------------------------------------------------------
  int unsigned np;
  int unsigned ns;
  int unsigned nc;
  int unsigned axi_data_w;
  int unsigned max_rd_out;
  int unsigned max_wr_out;
  int unsigned rx_fifo_bytes;
  int unsigned tx_fifo_bytes;
  bit [31:0] slot_mask;

  // Global registers.
  bit ghc_ie;
  bit hr;
  bit [31:0] is_q;
  bit [31:0] ccc_ctl;  // EN, CC, TV as written (INT is a constant)
  bit [31:0] ccc_ports;
  bit [4:0] bohc;
  bit [15:0] qos_tick;
  bit [6:0] axi_attr;
  bit [31:0] urg_ids;
  bit [23:0] ccc_tick;  // core cycles per CCC_CTL.TV millisecond

  port_t prt[MAXP];
  hw_t hw_q[MAXP];  // input flops: the hardware values of the current cycle

  // Output flops.
  bit irq_q;
  bit irq_port_q[MAXP];
  bit [31:0] ci_set_q[MAXP];
  bit [31:0] sact_set_q[MAXP];
  bit fbs_dec_q[MAXP];

  // Coalescing: completion counts in the pipeline, accumulated count, event flop.
  int unsigned ccc_pipe[CCC_STAGES];
  int unsigned ccc_count;
  bit ccc_evt_q;
  // Coalescing timer: running, milliseconds left, core cycles left in this millisecond.
  bit ccc_tmr_on;
  int unsigned ccc_tmr_ms;
  int unsigned ccc_tmr_cyc;
  int unsigned ms_cycles;  // reset value of CCC_TICK (CFG.cycles_per_ms)

  // Bookkeeping for tests.
  int unsigned hr_starts;
  int unsigned completions;

  function new(int unsigned n_ports, int unsigned n_slots, int unsigned n_ctx, int unsigned data_w,
               int unsigned rd_out, int unsigned wr_out, int unsigned rx_bytes,
               int unsigned tx_bytes, int unsigned ms_cyc = 500_000);
    np = n_ports;
    ms_cycles = ms_cyc;
    ns = n_slots;
    nc = n_ctx;
    axi_data_w = data_w;
    max_rd_out = rd_out;
    max_wr_out = wr_out;
    rx_fifo_bytes = rx_bytes;
    tx_fifo_bytes = tx_bytes;
    slot_mask = (ns >= 32) ? 32'hFFFF_FFFF : ((32'h1 << ns) - 1);
    hr_starts = 0;
    completions = 0;
    for (int p = 0; p < MAXP; p++) hw_q[p] = hw_zero();
    reset();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  static function hw_t hw_zero();
    hw_t h;
    h.ci_clr = '0;
    h.sact_clr = '0;
    h.is_set = '0;
    h.serr_set = '0;
    h.tfd_we = 1'b0;
    h.tfd_sts = '0;
    h.tfd_err = '0;
    h.sig_we = 1'b0;
    h.sig = '0;
    h.sntf_set = '0;
    h.ssts_det = '0;
    h.ssts_spd = '0;
    h.ssts_ipm = '0;
    h.cmd_cr = 1'b0;
    h.cmd_fr = 1'b0;
    h.cmd_ccs = '0;
    h.cmd_cps = 1'b0;
    h.cmd_clo_clr = 1'b0;
    h.fbs_sde_set = 1'b0;
    h.fbs_dwe = '0;
    h.fbs_dec_clr = 1'b0;
    return h;
  endfunction

  static function bit [31:0] strb_mask(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  static function int unsigned log2(int unsigned v);
    int unsigned n;
    n = 0;
    while ((32'h1 << (n + 1)) <= v) n++;
    return n;
  endfunction

  // Address decode: global (port = -1), port window (port < np) or unimplemented (-2).
  function void decode(int unsigned addr, output int port, output int unsigned ofs);
    int unsigned a;
    a = addr & ~32'h3;
    if (a < PORT_BASE) begin
      port = -1;
      ofs  = a;
    end else if (a < SPACE_END && (a - PORT_BASE) / PORT_STRIDE < np) begin
      port = (a - PORT_BASE) / PORT_STRIDE;
      ofs  = (a - PORT_BASE) % PORT_STRIDE;
    end else begin
      port = -2;
      ofs  = 0;
    end
  endfunction

  function int unsigned port_addr(int unsigned p, int unsigned ofs);
    return PORT_BASE + p * PORT_STRIDE + ofs;
  endfunction

  function bit [31:0] pi_value();
    return (np >= 32) ? 32'hFFFF_FFFF : ((32'h1 << np) - 1);
  endfunction

  // IS bits that exist: one per port and the coalescing bit NP.
  function bit [31:0] is_impl();
    return (32'h1 << (np + 1)) - 1;
  endfunction

  function bit [31:0] scls_mask(int unsigned half);
    bit [31:0] m;
    m = '0;
    for (int s = 0; s < 16; s++) begin
      if (16 * half + s < ns) m[2*s+:2] = 2'b11;
    end
    return m;
  endfunction

  function bit [31:0] port_is_read(int unsigned p);
    bit [31:0] v;
    v = prt[p].is & PXIS_W1C;
    v[IS_UFS] = prt[p].serr[SERR_DIAG_F];
    v[IS_PCS] = prt[p].serr[SERR_DIAG_X];
    v[IS_PRCS] = prt[p].serr[SERR_DIAG_N];
    return v;
  endfunction

  function bit ccc_on(int unsigned p);
    return ccc_ctl[0] && ccc_ports[p];
  endfunction

  // Port p has an interrupt pending (the IS bit condition).
  function bit pend(int unsigned p);
    bit [31:0] m;
    m = ccc_on(p) ? ~PXIS_COALESCED : 32'hFFFF_FFFF;
    return (port_is_read(p) & prt[p].ie & m) != 0;
  endfunction

  function bit hr_active();
    return hr;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------------------
  function bit [31:0] cap_value();
    bit [31:0] v;
    v = '0;
    v[4:0] = 5'(np - 1);
    v[7] = CAP_CCCS;
    v[12:8] = 5'(ns - 1);
    v[15] = 1'b1;  // PMD
    v[16] = CAP_FBSS;
    v[17] = CAP_SPM;
    v[18] = 1'b1;  // SAM
    v[23:20] = 4'd3;  // ISS: Gen3
    v[24] = 1'b1;  // SCLO
    v[29] = CAP_SSNTF;
    v[30] = CAP_SNCQ;
    v[31] = 1'b1;  // S64A
    return v;
  endfunction

  function bit [31:0] cfg0_value();
    bit [31:0] v;
    v = '0;
    v[3:0] = 4'(np);
    v[9:4] = 6'(ns);
    v[14:10] = 5'(nc);
    v[15] = (axi_data_w == 128);
    return v;
  endfunction

  function bit [31:0] cfg1_value();
    bit [31:0] v;
    v = '0;
    v[5:0] = 6'(max_rd_out);
    v[13:8] = 6'(max_wr_out);
    v[19:16] = 4'(log2(rx_fifo_bytes));
    v[23:20] = 4'(log2(tx_fifo_bytes));
    return v;
  endfunction

  function bit [31:0] urg_ids_reset();
    bit [31:0] v;
    v = '0;
    v[4:0] = 5'((max_rd_out / 8 > 1) ? max_rd_out / 8 : 1);
    v[12:8] = 5'((max_wr_out / 8 > 1) ? max_wr_out / 8 : 1);
    return v;
  endfunction

  function bit [3:0] fbs_ado();
    if (nc < 2) return 4'd2;
    if (nc > 15) return 4'd15;
    return 4'(nc);
  endfunction

  function void port_reset_values(int unsigned p);
    prt[p].clb = '0;
    prt[p].clbu = '0;
    prt[p].fb = '0;
    prt[p].fbu = '0;
    prt[p].is = '0;
    prt[p].ie = '0;
    prt[p].st = 1'b0;
    prt[p].clo = 1'b0;
    prt[p].fre = 1'b0;
    prt[p].atapi = 1'b0;
    prt[p].dlae = 1'b0;
    prt[p].tfd = 16'h007F;
    prt[p].sig = 32'hFFFF_FFFF;
    prt[p].sctl = '0;
    prt[p].serr = '0;
    prt[p].sact = '0;
    prt[p].ci = '0;
    prt[p].sntf = '0;
    prt[p].fbs_dec = 1'b0;
    prt[p].fbs_sde = 1'b0;
    prt[p].fbs_dev = '0;
    prt[p].fbs_dwe = '0;
    prt[p].qos = 32'h0000_0001;
    prt[p].tb = '0;
    prt[p].scls0 = '0;
    prt[p].scls1 = '0;
  endfunction

  // Every register to its reset value (power-on reset and the GHC.HR restore). The input
  // flops and the hardware levels are not registers: they keep following the hardware.
  function void registers_to_reset();
    ghc_ie = 1'b0;
    hr = 1'b0;
    is_q = '0;
    ccc_ctl = 32'h0001_0100;
    ccc_ports = '0;
    bohc = '0;
    qos_tick = 16'd64;
    axi_attr = 7'h03;
    urg_ids = urg_ids_reset();
    ccc_tick = 24'(ms_cycles);
    for (int p = 0; p < MAXP; p++) port_reset_values(p);
    foreach (ccc_pipe[i]) ccc_pipe[i] = 0;
    ccc_count   = 0;
    ccc_evt_q   = 1'b0;
    ccc_tmr_on  = 1'b0;
    ccc_tmr_ms  = 0;
    ccc_tmr_cyc = 0;
  endfunction

  // Power-on reset: registers, input flops and output flops.
  function void reset();
    registers_to_reset();
    irq_q = 1'b0;
    for (int p = 0; p < MAXP; p++) begin
      hw_q[p] = hw_zero();
      irq_port_q[p] = 1'b0;
      ci_set_q[p] = '0;
      sact_set_q[p] = '0;
      fbs_dec_q[p] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------
  function bit [31:0] read_global(int unsigned ofs);
    case (ofs)
      G_CAP: return cap_value();
      G_GHC: return GHC_AE | (32'(ghc_ie) << 1) | 32'(hr);
      G_IS: return is_q & is_impl();
      G_PI: return pi_value();
      G_VS: return 32'h0001_0301;
      G_CCC_CTL: return (ccc_ctl & CCC_CTL_RW) | (32'(np) << 3);
      G_CCC_PORTS: return ccc_ports & pi_value();
      G_CAP2: return 32'h0000_0001;
      G_BOHC: return 32'(bohc);
      G_QOS_TICK: return 32'(qos_tick);
      G_AXI_ATTR: return 32'(axi_attr);
      G_URG_IDS: return urg_ids;
      G_CCC_TICK: return 32'(ccc_tick);
      G_CFG0: return cfg0_value();
      G_CFG1: return cfg1_value();
      default: return '0;  // EM_LOC, EM_CTL, reserved
    endcase
  endfunction

  function bit [31:0] read_cmd(int unsigned p);
    bit [31:0] v;
    v = '0;
    v[CMD_ST] = prt[p].st;
    v[1] = 1'b1;  // SUD
    v[2] = 1'b1;  // POD
    v[CMD_CLO] = prt[p].clo;
    v[CMD_FRE] = prt[p].fre;
    v[12:8] = hw_q[p].cmd_ccs;
    v[CMD_FR] = hw_q[p].cmd_fr;
    v[CMD_CR] = hw_q[p].cmd_cr;
    v[CMD_CPS] = hw_q[p].cmd_cps;
    v[22] = CAP_FBSS;  // FBSCP
    v[CMD_ATAPI] = prt[p].atapi;
    v[CMD_DLAE] = prt[p].dlae;
    return v;
  endfunction

  function bit [31:0] read_fbs(int unsigned p);
    bit [31:0] v;
    v = '0;
    v[1] = prt[p].fbs_dec;
    v[2] = prt[p].fbs_sde;
    v[11:8] = prt[p].fbs_dev;
    v[15:12] = fbs_ado();
    v[19:16] = prt[p].fbs_dwe;
    return v;
  endfunction

  function bit [31:0] read_port(int unsigned p, int unsigned ofs);
    case (ofs)
      P_CLB: return prt[p].clb & CLB_RW;
      P_CLBU: return prt[p].clbu;
      P_FB: return prt[p].fb & FB_RW;
      P_FBU: return prt[p].fbu;
      P_IS: return port_is_read(p);
      P_IE: return prt[p].ie & PXIE_RW;
      P_CMD: return read_cmd(p);
      P_TFD: return 32'(prt[p].tfd);
      P_SIG: return prt[p].sig;
      P_SSTS: return {20'h0, hw_q[p].ssts_ipm, hw_q[p].ssts_spd, hw_q[p].ssts_det};
      P_SCTL: return 32'(prt[p].sctl);
      P_SERR: return prt[p].serr & SERR_IMPL;
      P_SACT: return prt[p].sact & slot_mask;
      P_CI: return prt[p].ci & slot_mask;
      P_SNTF: return 32'(prt[p].sntf);
      P_FBS: return read_fbs(p);
      P_QOS: return prt[p].qos & QOS_RW;
      P_TB: return prt[p].tb;
      P_SCLS0: return prt[p].scls0 & scls_mask(0);
      P_SCLS1: return prt[p].scls1 & scls_mask(1);
      default: return '0;  // DEVSLP, reserved
    endcase
  endfunction

  function bit [31:0] read(int unsigned addr);
    int port;
    int unsigned ofs;
    decode(addr, port, ofs);
    if (port == -1) return read_global(ofs);
    if (port >= 0) return read_port(port, ofs);
    return '0;
  endfunction

  // Bits of a register that hardware may change on its own at the top level (levels, hardware
  // sets and loads); a top-level test compares them only after observe().
  function bit [31:0] hw_mask(int unsigned addr);
    int port;
    int unsigned ofs;
    decode(addr, port, ofs);
    if (port == -1) return (ofs == G_IS) ? is_impl() : 32'h0;
    if (port < 0) return 32'h0;
    case (ofs)
      P_IS: return PXIS_READ;
      P_CMD:
      return (32'h1 << CMD_CR) | (32'h1 << CMD_FR) | (32'h1 << CMD_CPS) | (32'h1 << CMD_CLO) |
          32'h0000_1F00;
      P_TFD: return 32'h0000_FFFF;
      P_SIG: return 32'hFFFF_FFFF;
      P_SSTS: return 32'h0000_0FFF;
      P_SERR: return SERR_IMPL;
      P_SNTF: return 32'h0000_FFFF;
      P_FBS: return 32'h000F_0004;
      P_CI: return slot_mask;
      P_SACT: return slot_mask;
      default: return 32'h0;
    endcase
  endfunction

  // Loads the hardware-owned fields of a register from a value read back (top level).
  function void observe(int unsigned addr, bit [31:0] v);
    int port;
    int unsigned ofs;
    decode(addr, port, ofs);
    if (port == -1 && ofs == G_IS) is_q = v & is_impl();
    if (port < 0) return;
    case (ofs)
      P_IS: begin
        prt[port].is = v & PXIS_W1C;
        prt[port].serr[SERR_DIAG_F] = v[IS_UFS];
        prt[port].serr[SERR_DIAG_X] = v[IS_PCS];
        prt[port].serr[SERR_DIAG_N] = v[IS_PRCS];
      end
      P_CMD: begin
        prt[port].clo = v[CMD_CLO];
        hw_q[port].cmd_ccs = v[12:8];
        hw_q[port].cmd_fr = v[CMD_FR];
        hw_q[port].cmd_cr = v[CMD_CR];
        hw_q[port].cmd_cps = v[CMD_CPS];
      end
      P_TFD: prt[port].tfd = v[15:0];
      P_SIG: prt[port].sig = v;
      P_SSTS: begin
        hw_q[port].ssts_det = v[3:0];
        hw_q[port].ssts_spd = v[7:4];
        hw_q[port].ssts_ipm = v[11:8];
      end
      P_SERR: prt[port].serr = v & SERR_IMPL;
      P_SNTF: prt[port].sntf = v[15:0];
      P_FBS: begin
        prt[port].fbs_sde = v[2];
        prt[port].fbs_dwe = v[19:16];
      end
      P_CI: prt[port].ci = v & slot_mask;
      P_SACT: prt[port].sact = v & slot_mask;
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // reg2hw and interrupt outputs (state after the last edge)
  // ---------------------------------------------------------------------------------------
  function bit irq();
    return irq_q;
  endfunction

  function bit irq_port(int unsigned p);
    return irq_port_q[p];
  endfunction

  function bit [63:0] clb64(int unsigned p);
    return {prt[p].clbu, prt[p].clb & CLB_RW};
  endfunction

  function bit [63:0] fb64(int unsigned p);
    return {prt[p].fbu, prt[p].fb & FB_RW};
  endfunction

  function bit [1:0] slot_class(int unsigned p, int unsigned s);
    bit [31:0] w;
    w = (s < 16) ? read_port(p, P_SCLS0) : read_port(p, P_SCLS1);
    return w[2*(s%16)+:2];
  endfunction

  // ---------------------------------------------------------------------------------------
  // One clock edge
  // ---------------------------------------------------------------------------------------
  // wr: a software write that the unit applies at this edge (already dropped by the caller
  // while HR is in progress). hw_in: the port_i values at this edge (they take effect at
  // the next edge). restore: the GHC.HR restore happens at this edge.
  function void cycle(bit wr, int unsigned addr, bit [31:0] data, bit [3:0] strb,
                      const ref hw_t hw_in[MAXP], input bit restore = 1'b0);
    int                 port;
    int unsigned        ofs;
    bit          [31:0] wm;
    bit          [31:0] w1;
    bit                 hr_start;
    bit                 pend_now    [MAXP];
    bit          [31:0] is_clr;
    bit          [31:0] is_next;
    bit                 ie_next;
    int unsigned        cpl_now;
    bit          [31:0] ccc_ctl_now;

    decode(addr, port, ofs);
    ccc_ctl_now = ccc_ctl;  // the coalescing logic sees the register before this edge's write
    wm = wr ? strb_mask(strb) : 32'h0;
    w1 = data & wm;  // bits written as 1
    hr_start = 1'b0;

    // Values of the current cycle that feed flops: pending flags, completions.
    for (int p = 0; p < np; p++) pend_now[p] = pend(p);
    cpl_now = 0;
    for (int p = 0; p < np; p++) begin
      bit [31:0] c;
      c = '0;
      if (prt[p].st) begin
        c = (hw_q[p].ci_clr & prt[p].ci & ~prt[p].sact) | (hw_q[p].sact_clr & prt[p].sact);
        c &= slot_mask;
      end
      completions += $countones(c);
      if (ccc_on(p)) cpl_now += $countones(c);
    end

    // Global bank.
    is_clr  = '0;
    ie_next = ghc_ie;
    if (wr && port == -1) begin
      case (ofs)
        G_GHC: begin
          if (strb[0]) begin
            ie_next = data[1];
            if (data[0] && !hr) hr_start = 1'b1;
          end
        end
        G_IS: is_clr = w1 & is_impl();
        G_CCC_CTL: ccc_ctl = (ccc_ctl & ~(wm & CCC_CTL_RW)) | (data & wm & CCC_CTL_RW);
        G_CCC_PORTS: ccc_ports = (ccc_ports & ~wm) | (data & wm & pi_value());
        G_BOHC: begin
          if (strb[0]) begin
            bit [4:0] old;
            old  = bohc;
            bohc = (bohc & ~5'(BOHC_RW)) | (data[4:0] & 5'(BOHC_RW));
            if (!old[1] && data[1]) bohc[3] = 1'b1;
            else if (data[3]) bohc[3] = 1'b0;
            else bohc[3] = old[3];
          end
        end
        G_QOS_TICK: qos_tick = (qos_tick & ~wm[15:0]) | (data[15:0] & wm[15:0]);
        G_AXI_ATTR: axi_attr = (axi_attr & ~wm[6:0]) | (data[6:0] & wm[6:0]);
        G_URG_IDS: begin
          // WARL: each field is clamped to its pool size less one (doc/registers.rst).
          if (strb[0]) urg_ids[4:0] = 5'((data[4:0] > max_rd_out - 1) ? max_rd_out - 1 : data[4:0]);
          if (strb[1]) begin
            urg_ids[12:8] = 5'((data[12:8] > max_wr_out - 1) ? max_wr_out - 1 : data[12:8]);
          end
        end
        G_CCC_TICK: begin
          bit [23:0] t;
          t = ccc_tick;
          for (int b = 0; b < 3; b++) if (strb[b]) t[8*b+:8] = data[8*b+:8];
          ccc_tick = (t == 0) ? 24'd1 : t;  // WARL: 0 stores 1
        end
        default: ;
      endcase
    end

    // Coalescing: the count compare sees the completions of CCC_STAGES edges ago. The timer
    // starts at the edge that counts the first completion after the last coalescing interrupt
    // (or after EN was set), loaded with TV; it counts TV x CCC_TICK edges (the millisecond
    // prescaler reloads from CCC_TICK at each tick and at the start); at expiry the coalescing
    // interrupt is raised as for the count and the count restarts. Any coalescing interrupt
    // stops it; TV = 0 never starts it (doc/registers.rst, "Command completion coalescing").
    begin
      int unsigned sum;
      bit evt;
      bit tmr_evt;
      evt = 1'b0;
      tmr_evt = 1'b0;
      if (ccc_ctl_now[0] && ccc_tmr_on) begin
        if (ccc_tmr_cyc > 1) ccc_tmr_cyc--;
        else begin
          ccc_tmr_cyc = ccc_tick;
          if (ccc_tmr_ms > 1) ccc_tmr_ms--;
          else tmr_evt = 1'b1;
        end
      end
      sum = ccc_count + ccc_pipe[CCC_STAGES-1];
      if (ccc_ctl_now[0] && !ccc_tmr_on && !tmr_evt && ccc_pipe[CCC_STAGES-1] != 0 &&
          ccc_ctl_now[31:16] != 0) begin
        ccc_tmr_on  = 1'b1;
        ccc_tmr_ms  = ccc_ctl_now[31:16];
        ccc_tmr_cyc = ccc_tick;
      end
      for (int i = CCC_STAGES - 1; i > 0; i--) ccc_pipe[i] = ccc_pipe[i-1];
      ccc_pipe[0] = ccc_ctl_now[0] ? cpl_now : 0;
      if (!ccc_ctl_now[0]) begin
        ccc_count  = 0;
        ccc_tmr_on = 1'b0;
      end else if ((ccc_ctl_now[15:8] != 0 && sum >= ccc_ctl_now[15:8]) || tmr_evt) begin
        evt = 1'b1;
        ccc_count = 0;
        ccc_tmr_on = 1'b0;
      end else begin
        ccc_count = sum;
      end
      // IS: software clear wins over the pending flag and the coalescing event.
      is_next = is_q;
      for (int p = 0; p < np; p++) is_next[p] = is_next[p] | pend_now[p];
      is_next[np] = is_next[np] | ccc_evt_q;
      is_next &= ~is_clr;
      ccc_evt_q = evt;
    end

    // Interrupt flops: irq_port from this cycle's contents, irq_o from the next IS and IE.
    for (int p = 0; p < np; p++) irq_port_q[p] = ghc_ie && pend_now[p];
    is_q   = is_next;
    ghc_ie = ie_next;
    irq_q  = ghc_ie && ((is_q & is_impl()) != 0);

    // Port banks.
    for (int p = 0; p < np; p++) begin
      bit [31:0] pw1;
      bit [31:0] pwm;
      bit [31:0] serr_set;
      bit [31:0] ci_set;
      bit [31:0] sact_set;
      bit        st_clear;
      bit        sel;
      sel = wr && port == p;
      pwm = sel ? wm : 32'h0;
      pw1 = sel ? w1 : 32'h0;
      st_clear = 1'b0;
      ci_set = '0;
      sact_set = '0;
      if (sel) begin
        case (ofs)
          P_CLB: if (!hw_q[p].cmd_cr) prt[p].clb = (prt[p].clb & ~pwm) | (data & pwm & CLB_RW);
          P_CLBU: if (!hw_q[p].cmd_cr) prt[p].clbu = (prt[p].clbu & ~pwm) | (data & pwm);
          P_FB: if (!hw_q[p].cmd_fr) prt[p].fb = (prt[p].fb & ~pwm) | (data & pwm & FB_RW);
          P_FBU: if (!hw_q[p].cmd_fr) prt[p].fbu = (prt[p].fbu & ~pwm) | (data & pwm);
          P_IE: prt[p].ie = (prt[p].ie & ~pwm) | (data & pwm & PXIE_RW);
          P_CMD: begin
            if (strb[0]) begin
              if (prt[p].st && !data[CMD_ST]) st_clear = 1'b1;
              prt[p].st  = data[CMD_ST];
              prt[p].fre = data[CMD_FRE];
            end
            if (strb[3]) begin
              prt[p].atapi = data[CMD_ATAPI];
              prt[p].dlae  = data[CMD_DLAE];
            end
          end
          P_SCTL: prt[p].sctl = 12'((32'(prt[p].sctl) & ~pwm) | (data & pwm & SCTL_RW));
          P_SACT: if (prt[p].st) sact_set = pw1 & slot_mask;
          P_CI: if (prt[p].st) ci_set = pw1 & slot_mask;
          P_FBS: begin
            if (strb[1]) prt[p].fbs_dev = data[11:8];
          end
          P_QOS: prt[p].qos = (prt[p].qos & ~pwm) | (data & pwm & QOS_RW);
          P_TB: prt[p].tb = (prt[p].tb & ~pwm) | (data & pwm);
          P_SCLS0: prt[p].scls0 = (prt[p].scls0 & ~pwm) | (data & pwm & scls_mask(0));
          P_SCLS1: prt[p].scls1 = (prt[p].scls1 & ~pwm) | (data & pwm & scls_mask(1));
          default: ;
        endcase
      end

      // Write-1-to-clear and write-1-to-set registers: hardware term first, software last.
      prt[p].is = (prt[p].is | (hw_q[p].is_set & PXIS_W1C)) &
          ~((sel && ofs == P_IS) ? (pw1 & PXIS_W1C) : 32'h0);
      serr_set = hw_q[p].serr_set;
      serr_set[SERR_DIAG_F] |= hw_q[p].is_set[IS_UFS];
      serr_set[SERR_DIAG_X] |= hw_q[p].is_set[IS_PCS];
      serr_set[SERR_DIAG_N] |= hw_q[p].is_set[IS_PRCS];
      prt[p].serr = (prt[p].serr | (serr_set & SERR_IMPL)) &
          ~((sel && ofs == P_SERR) ? (pw1 & SERR_IMPL) : 32'h0);
      prt[p].sntf = (prt[p].sntf | hw_q[p].sntf_set) &
          ~((sel && ofs == P_SNTF) ? pw1[15:0] : 16'h0);
      ci_set_q[p] = ci_set & (~prt[p].ci | hw_q[p].ci_clr);
      sact_set_q[p] = sact_set & (~prt[p].sact | hw_q[p].sact_clr);
      prt[p].ci = ((prt[p].ci & ~hw_q[p].ci_clr) | ci_set) & slot_mask;
      prt[p].sact = ((prt[p].sact & ~hw_q[p].sact_clr) | sact_set) & slot_mask;

      // PxCMD.CLO (write 1 to set, hardware clears; a set wins).
      if (sel && ofs == P_CMD && pw1[CMD_CLO]) prt[p].clo = 1'b1;
      else if (hw_q[p].cmd_clo_clr) prt[p].clo = 1'b0;

      // Loads from hardware.
      if (hw_q[p].tfd_we) prt[p].tfd = {hw_q[p].tfd_err, hw_q[p].tfd_sts};
      if (hw_q[p].sig_we) prt[p].sig = hw_q[p].sig;

      // PxFBS: DEC needs EN (read-only 0 while FBS is not built), so it never sets and
      // fbs_dec never pulses. SDE: a set wins over every clear.
      if (hw_q[p].fbs_dec_clr) prt[p].fbs_dec = 1'b0;
      fbs_dec_q[p] = 1'b0;
      if (hw_q[p].fbs_sde_set) begin
        prt[p].fbs_sde = 1'b1;
        prt[p].fbs_dwe = hw_q[p].fbs_dwe;
      end else if (hw_q[p].fbs_dec_clr || st_clear || hr_start) begin
        prt[p].fbs_sde = 1'b0;
      end

      // GHC.HR start: every port stops, as if software had cleared ST and FRE.
      if (hr_start) begin
        prt[p].st  = 1'b0;
        prt[p].fre = 1'b0;
      end
    end

    if (hr_start) begin
      hr = 1'b1;
      hr_starts++;
    end
    if (restore) begin
      registers_to_reset();
      irq_q = 1'b0;  // the flop loads GHC.IE & |IS of the restored contents
    end

    // Input flops.
    for (int p = 0; p < MAXP; p++) hw_q[p] = (p < np) ? hw_in[p] : hw_zero();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Transaction-level use
  // ---------------------------------------------------------------------------------------
  // Hardware inputs that keep the current levels and carry no pulses.
  function void hw_idle(output hw_t h[MAXP]);
    for (int p = 0; p < MAXP; p++) begin
      h[p] = hw_zero();
      h[p].ssts_det = hw_q[p].ssts_det;
      h[p].ssts_spd = hw_q[p].ssts_spd;
      h[p].ssts_ipm = hw_q[p].ssts_ipm;
      h[p].cmd_cr = hw_q[p].cmd_cr;
      h[p].cmd_fr = hw_q[p].cmd_fr;
      h[p].cmd_ccs = hw_q[p].cmd_ccs;
      h[p].cmd_cps = hw_q[p].cmd_cps;
    end
  endfunction

  // Lets IS and the interrupt lines follow the register contents.
  function void settle();
    hw_t h[MAXP];
    hw_idle(h);
    repeat (3) cycle(1'b0, 0, 32'h0, 4'h0, h);
  endfunction

  // One software write as the unit applies it (dropped while HR is in progress), then the
  // derived state settles.
  function void sw_write(int unsigned addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    hw_t h[MAXP];
    hw_idle(h);
    if (!hr) cycle(1'b1, addr, data, strb, h);
    settle();
  endfunction

  // The GHC.HR restore (top level: once HR reads 0 again).
  function void hr_restore();
    hw_t h[MAXP];
    hw_idle(h);
    cycle(1'b0, 0, 32'h0, 4'h0, h, 1'b1);
    settle();
  endfunction

  // The register list the tests walk: every implemented register offset of the global window
  // and of one port window.
  function void global_offsets(output int unsigned q[$]);
    q = '{
        G_CAP,
        G_GHC,
        G_IS,
        G_PI,
        G_VS,
        G_CCC_CTL,
        G_CCC_PORTS,
        G_EM_LOC,
        G_EM_CTL,
        G_CAP2,
        G_BOHC,
        G_QOS_TICK,
        G_AXI_ATTR,
        G_URG_IDS,
        G_CFG0,
        G_CFG1,
        G_CCC_TICK
    };
  endfunction

  function void port_offsets(output int unsigned q[$]);
    q = '{
        P_CLB,
        P_CLBU,
        P_FB,
        P_FBU,
        P_IS,
        P_IE,
        P_CMD,
        P_TFD,
        P_SIG,
        P_SSTS,
        P_SCTL,
        P_SERR,
        P_SACT,
        P_CI,
        P_SNTF,
        P_FBS,
        P_DEVSLP,
        P_QOS,
        P_TB,
        P_SCLS0,
        P_SCLS1
    };
  endfunction

  // An address that holds no register: reserved words, windows of absent ports, the space
  // after the last port.
  function bit is_reserved(int unsigned addr);
    int port;
    int unsigned ofs;
    int unsigned q[$];
    decode(addr, port, ofs);
    if (port == -2) return 1'b1;
    if (port == -1) global_offsets(q);
    else port_offsets(q);
    foreach (q[i]) if (q[i] == ofs) return 1'b0;
    return 1'b1;
  endfunction

  function string reg_name(int unsigned addr);
    int port;
    int unsigned ofs;
    string n;
    decode(addr, port, ofs);
    if (port == -2) return $sformatf("unimplemented 0x%03h", addr);
    if (port == -1) begin
      case (ofs)
        G_CAP: n = "CAP";
        G_GHC: n = "GHC";
        G_IS: n = "IS";
        G_PI: n = "PI";
        G_VS: n = "VS";
        G_CCC_CTL: n = "CCC_CTL";
        G_CCC_PORTS: n = "CCC_PORTS";
        G_EM_LOC: n = "EM_LOC";
        G_EM_CTL: n = "EM_CTL";
        G_CAP2: n = "CAP2";
        G_BOHC: n = "BOHC";
        G_QOS_TICK: n = "QOS_TICK";
        G_AXI_ATTR: n = "AXI_ATTR";
        G_URG_IDS: n = "URG_IDS";
        G_CCC_TICK: n = "CCC_TICK";
        G_CFG0: n = "CFG0";
        G_CFG1: n = "CFG1";
        default: n = $sformatf("reserved 0x%03h", ofs);
      endcase
      return n;
    end
    case (ofs)
      P_CLB: n = "CLB";
      P_CLBU: n = "CLBU";
      P_FB: n = "FB";
      P_FBU: n = "FBU";
      P_IS: n = "IS";
      P_IE: n = "IE";
      P_CMD: n = "CMD";
      P_TFD: n = "TFD";
      P_SIG: n = "SIG";
      P_SSTS: n = "SSTS";
      P_SCTL: n = "SCTL";
      P_SERR: n = "SERR";
      P_SACT: n = "SACT";
      P_CI: n = "CI";
      P_SNTF: n = "SNTF";
      P_FBS: n = "FBS";
      P_DEVSLP: n = "DEVSLP";
      P_QOS: n = "QOS";
      P_TB: n = "TB";
      P_SCLS0: n = "SCLS0";
      P_SCLS1: n = "SCLS1";
      default: n = $sformatf("reserved+0x%02h", ofs);
    endcase
    return $sformatf("P%0d%s", port, n);
  endfunction

endclass
