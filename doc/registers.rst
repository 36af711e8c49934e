Registers
=========

This chapter is the software view of the register unit ``fa_regs``: every register, global and
per port, with each field's bits, access type, reset value and hardware behaviour. Offsets and
bit positions are those of the package ``fa_pkg`` (constants ``FA_REG_*``, ``FA_PREG_*``,
``FA_CAP_*``, ``FA_GHC_*``, ``FA_BOHC_*``, ``FA_CCC_*``, ``FA_PXIS_*``, ``FA_PXCMD_*``,
``FA_SSTS_*``, ``FA_SCTL_*``, ``FA_SERR_*``, ``FA_FBS_*``, ``FA_QOS_*``, ``FA_TB_*``); the C
header ``sw/fa_ahci_regs.h`` carries the same names. Semantics follow the Serial ATA AHCI
specification, revision 1.3.1, section 3 ("HBA Memory Registers"), except where this chapter
says otherwise. The microarchitecture is in doc/regs.rst.

Notation: ``NP`` is ``CFG.num_ports`` (the number of ports, 1..8), ``NS`` is ``CFG.num_slots``
(1..32), ``NC`` is ``CFG.num_ctx``. "Bit *p*" with a port number counts from 0.

Access and general rules
------------------------

The register space is an AXI4-Lite subordinate with 32-bit data. Addresses are byte
addresses; ``addr[1:0]`` is ignored (every access is to the aligned 32-bit word), WSTRB is
honoured per byte: a byte whose strobe is 0 is not written, and for write-1 bits it is the
same as writing 0 there. Every response is OKAY. There are no read side effects.

============ ==================================================================================
access       meaning
============ ==================================================================================
RO           read-only constant (writes ignored)
RO-HW        read-only; the value comes from hardware (a level, or loaded by a hardware strobe)
RW           read-write
RW1C         hardware sets the bit; software writing 1 clears it; writing 0 has no effect
RW1S         software writing 1 sets the bit; writing 0 has no effect; hardware clears it
RW1          software writing 1 sets the bit, writing 0 has no effect; the bit stays 1 until
             hardware clears it (self-clearing); software cannot clear it
============ ==================================================================================

* **Reserved and unimplemented addresses** read 0, ignore writes and answer OKAY. This covers
  every address not listed below, every bit not listed (reads 0, writes ignored), the whole
  register window of a port number at or above NP, and every address at or above 0x1000.
* **Collision rule.** When a software write and a hardware update hit the same bit in the same
  cycle, the software write wins, bit by bit. A software write of 0 to a RW1C, RW1S or RW1 bit
  (or a byte with strobe 0) is no write and does not block the hardware update. Consequences:
  a hardware set of a RW1C bit in the cycle software writes 1 to it is lost (the bit reads 0);
  a hardware clear of a RW1S bit in the cycle software writes 1 to it is lost (the bit reads
  1). Hardware clears PxCI/PxSACT no later than it sets the PxIS bit that reports the
  completion, so a status set lost to a software clear is found at the next PxCI/PxSACT read.
* **Ordering.** A write has taken effect before its write response is sent: a read issued
  after a write's B response returns the written value. One transaction is served at a time.
* **During GHC.HR** (from the write of HR = 1 until HR reads 0 again) every software write is
  ignored (answered OKAY); reads return the current values.
* "Written as 1" below means: the byte's strobe is 1 and the data bit is 1.

Global registers
----------------

Offsets from the register base. Reset values are given for the two shipped configurations
where they differ (storage-server / boot-drive).

====== ============ =======================================================================
offset name         reset value
====== ============ =======================================================================
0x000  CAP          0x81349F07 / 0x81348701 (RO)
0x004  GHC          0x80000000
0x008  IS           0x00000000
0x00C  PI           0x000000FF / 0x00000003 (RO)
0x010  VS           0x00010301 (RO)
0x014  CCC_CTL      0x00010140 / 0x00010110
0x018  CCC_PORTS    0x00000000
0x01C  EM_LOC       0x00000000 (RO)
0x020  EM_CTL       0x00000000 (RO)
0x024  CAP2         0x00000001 (RO)
0x028  BOHC         0x00000000
0x0A0  QOS_TICK     0x00000040 (vendor)
0x0A4  AXI_ATTR     0x00000003 (vendor)
0x0A8  URG_IDS      0x00000404 / 0x00000101 (vendor)
0x0AC  CFG0         0x0000C208 / 0x00000882 (vendor, RO)
0x0B0  CFG1         0x00BD2020 / 0x00990404 (vendor, RO)
0x0B4  CCC_TICK     0x0007A120 / 0x0007A120 (vendor; ``CFG.cycles_per_ms``)
====== ============ =======================================================================

CAP (0x000), HBA capabilities, RO
  ======= ====== ===============================================================================
  bits    name   value
  ======= ====== ===============================================================================
  4:0     NP     NP - 1 (number of ports - 1)
  5       SXS    0: no external SATA
  6       EMS    0: no enclosure management
  7       CCCS   0: **not yet shown at the top level** (coalescing is built but reads as not
                 supported until top-level tests pass; CCC_CTL and CCC_PORTS work regardless)
  12:8    NCS    NS - 1 (command slots - 1)
  13      PSC    0: no partial state
  14      SSC    0: no slumber state
  15      PMD    1: PIO multiple DRQ block
  16      FBSS   0: **not yet built** (FIS-based switching)
  17      SPM    0: **not yet built** (port multiplier)
  18      SAM    1: AHCI only
  19      --     reserved, 0
  23:20   ISS    3: Gen3 (6 Gbps)
  24      SCLO   1: command list override supported
  25      SAL    0: no activity LED
  26      SALP   0: no aggressive link power management
  27      SSS    HwInit: the strap input ``cap_sss_i`` (doc/integration.rst). 0: every
                 port starts a COMRESET out of reset; 1: ports listen until PxCMD.SUD is
                 set (doc/oob.rst)
  28      SMPS   0: no mechanical presence switch
  29      SSNTF  0: PxSNTF is built but no top-level row has shown it yet
  30      SNCQ   0: queued commands are built (doc/xport.rst, Native Command Queuing) but no
                 top-level row has shown them passing in both configurations yet
  31      S64A   1: 64-bit addressing
  ======= ====== ===============================================================================

  These two and the three "not yet built" capabilities are named constants at the top of the
  register unit and become 1 when the feature is built and tested. The register behaviour described below
  (PxSACT, PxSNTF, PxFBS, CCC) does not depend on these bits except where stated.

GHC (0x004), global HBA control
  ===== ====== ====== =====================================================================
  bits  name   access behaviour
  ===== ====== ====== =====================================================================
  0     HR     RW1    HBA reset, see "GHC.HR sequence". Reads 1 while the reset is in
                      progress; hardware clears it when done.
  1     IE     RW     interrupt enable for ``irq_o`` and every ``irq_port_o``. Reset 0.
  2     MRSM   RO     0: MSI not used.
  31    AE     RO     1: AHCI enable, always set (CAP.SAM = 1).
  ===== ====== ====== =====================================================================

IS (0x008), interrupt status, RW1C
  Bit *p* (p < NP) is set by hardware in every cycle in which port *p* has an interrupt
  pending, that is ``(PxIS & PxIE & ~coalesced) != 0`` where ``coalesced`` is defined under
  "Command completion coalescing" (it is 0 unless coalescing is on for the port). Writing 1
  clears the bit; it is set again in the next cycle if the condition still holds, so software
  clears PxIS first and IS afterwards, as the AHCI specification describes. Bit NP (the bit
  named by CCC_CTL.INT) is set by the coalescing logic. Bits above NP read 0. Reset 0.

PI (0x00C), ports implemented, RO
  ``(1 << NP) - 1``: ports 0 to NP - 1.

VS (0x010), version, RO
  ``FA_AHCI_VERSION`` = 0x00010301 (AHCI 1.3.1).

CCC_CTL (0x014), command completion coalescing control
  ======= ==== ====== ======= ===========================================================
  bits    name access reset   behaviour
  ======= ==== ====== ======= ===========================================================
  0       EN   RW     0       coalescing on. While 0, the completion count and the timer
                              are held at 0.
  2:1     --   RO     0       reserved
  7:3     INT  RO     NP      IS bit used for the coalescing interrupt (the first bit not in
                              PI): 8 / 2 in the shipped configurations.
  15:8    CC   RW     0x01    completions that raise the interrupt; 0 = count never raises it
                              (timeout only).
  31:16   TV   RW     0x0001  timeout in milliseconds (``CFG.cycles_per_ms`` core cycles
                              each); 0 = no timeout. Read when the timer starts.
  ======= ==== ====== ======= ===========================================================

CCC_PORTS (0x018), ports in coalescing, RW
  Bit *p* for p < NP: port *p* takes part in coalescing. Bits at and above NP read 0. Reset 0.

EM_LOC (0x01C), EM_CTL (0x020): RO 0 (no enclosure management).

CAP2 (0x024), extended capabilities, RO
  Bit 0 BOH = 1 (BIOS/OS handoff supported); all other bits 0 (no NVMHCI, no automatic
  partial-to-slumber, no DevSleep).

BOHC (0x028), BIOS/OS handoff control and status
  ===== ==== ====== ============================================================================
  bits  name access behaviour
  ===== ==== ====== ============================================================================
  0     BOS  RW     BIOS owned semaphore
  1     OOS  RW     OS owned semaphore
  2     SOOE RW     SMI on OS ownership change enable (no SMI exists; stored only)
  3     OOC  RW1C   OS ownership change: set by hardware by every write that changes OOS from 0
                    to 1 (whatever that write carries in bit 3); cleared by writing 1 when OOS
                    does not change 0 -> 1 in the same write
  4     BB   RW     BIOS busy
  ===== ==== ====== ============================================================================

  Reset 0. The register has no other effect on the hardware.

QOS_TICK (0x0A0), vendor: token-bucket tick, RW
  Bits 15:0: core cycles per token-bucket tick of every port (``glb_o.qos_tick``);
  0 = buckets never refill. Reset 64.

AXI_ATTR (0x0A4), vendor: AXI attributes, RW
  Bits 3:0 AxCACHE of every AXI4 burst (reset 4'b0011: bufferable, modifiable); bits 6:4
  AxPROT (reset 0). Field names ``FA_AXI_ATTR_CACHE``, ``FA_AXI_ATTR_PROT`` in the C header.

URG_IDS (0x0A8), vendor: AXI IDs reserved for urgent ports, RW
  Bits 4:0: read IDs reserved for urgent ports; reset ``max(CFG.max_rd_out / 8, 1)``
  (4 / 1). Bits 12:8: write IDs reserved for urgent ports; reset ``max(CFG.max_wr_out / 8,
  1)`` (4 / 1). Both fields are WARL: a written value above the pool size less one is stored
  as the pool size less one (``CFG.max_rd_out - 1`` for bits 4:0, ``CFG.max_wr_out - 1`` for
  bits 12:8: 31 / 3), so at least one ID of each pool stays open to non-urgent ports. Smaller
  values are stored as written; bytes without their strobe keep their field. Bits 7:5 and
  31:13 read 0.

CCC_TICK (0x0B4), vendor: coalescing millisecond prescaler, RW
  Bits 23:0: core cycles per CCC_CTL.TV millisecond. Reset ``CFG.cycles_per_ms`` (500,000 at
  the shipped 500 MHz core clock: 0x0007A120). WARL: a write of 0 stores 1. Bytes 0 to 2
  written by their strobes; bits 31:24 read 0. Software (and a test) may shorten the
  millisecond; a new value is used from the next millisecond tick on (the prescaler reloads
  from this register at each tick and whenever the timer starts). GHC.HR restores the reset
  value.

CFG0 (0x0AC), vendor: build configuration, RO
  Bits 3:0 NP (number of ports, 8 / 2); bits 9:4 NS (32 / 8); bits 14:10 NC (16 / 2); bit 15
  set when ``CFG.axi_data_w`` is 128.

CFG1 (0x0B0), vendor: build configuration, RO
  Bits 5:0 ``CFG.max_rd_out`` (32 / 4); bits 13:8 ``CFG.max_wr_out`` (32 / 4); bits 19:16
  log2 of ``CFG.rx_fifo_bytes`` (13 / 9); bits 23:20 log2 of ``CFG.tx_fifo_bytes`` (11 / 9).

Port registers
--------------

Port *p* (p < NP) occupies ``FA_PORT_BASE + p * FA_PORT_STRIDE`` = 0x100 + p * 0x80; offsets
below are within the port window (``FA_PREG_*``).

====== ========= =================================
offset name      reset value
====== ========= =================================
0x00   PxCLB     0x00000000
0x04   PxCLBU    0x00000000
0x08   PxFB      0x00000000
0x0C   PxFBU     0x00000000
0x10   PxIS      0x00000000
0x14   PxIE      0x00000000
0x18   PxCMD     0x00000006 plus hardware fields
0x20   PxTFD     0x0000007F
0x24   PxSIG     0xFFFFFFFF
0x28   PxSSTS    from hardware
0x2C   PxSCTL    0x00000000
0x30   PxSERR    0x00000000
0x34   PxSACT    0x00000000
0x38   PxCI      0x00000000
0x3C   PxSNTF    0x00000000
0x40   PxFBS     0x0000F000 / 0x00002000
0x44   PxDEVSLP  0x00000000 (RO)
0x70   PxQOS     0x00000001 (vendor)
0x74   PxTB      0x00000000 (vendor)
0x78   PxSCLS0   0x00000000 (vendor)
0x7C   PxSCLS1   0x00000000 (vendor)
====== ========= =================================

Offsets 0x1C, 0x48 to 0x6F are reserved.

PxCLB (0x00), PxCLBU (0x04): command list base
  PxCLB bits 31:10 RW (the 1 KB-aligned base), bits 9:0 RO 0. PxCLBU bits 31:0 RW (upper 32
  address bits). Writes to either are ignored while PxCMD.CR = 1. ``reg2hw.clb`` =
  {PxCLBU, PxCLB}.

PxFB (0x08), PxFBU (0x0C): received-FIS base
  PxFB bits 31:8 RW (the 256-byte-aligned base; with FIS-based switching software must give
  a 4 KB-aligned base), bits 7:0 RO 0. PxFBU bits 31:0 RW. Writes to either are ignored while
  PxCMD.FR = 1. ``reg2hw.fb`` = {PxFBU, PxFB}.

PxIS (0x10): port interrupt status
  ====== ===== ====== ======================================================================
  bit    name  access behaviour
  ====== ===== ====== ======================================================================
  0      DHRS  RW1C   D2H Register FIS interrupt
  1      PSS   RW1C   PIO Setup FIS interrupt
  2      DSS   RW1C   DMA Setup FIS interrupt
  3      SDBS  RW1C   Set Device Bits interrupt
  4      UFS   RO-HW  unknown FIS: reads PxSERR.DIAG.F; cleared by clearing PxSERR.DIAG.F
  5      DPS   RW1C   descriptor processed (PRD with I bit)
  6      PCS   RO-HW  port connect change: reads PxSERR.DIAG.X; cleared by clearing DIAG.X
  7      DMPS  RO     0: no mechanical presence switch (CAP.SMPS = 0)
  22     PRCS  RO-HW  PhyRdy change: reads PxSERR.DIAG.N; cleared by clearing DIAG.N
  23     IPMS  RW1C   incorrect port multiplier status
  24     OFS   RW1C   overflow
  26     INFS  RW1C   interface non-fatal error
  27     IFS   RW1C   interface fatal error
  28     HBDS  RW1C   host bus data error
  29     HBFS  RW1C   host bus fatal error
  30     TFES  RW1C   task file error
  31     CPDS  RO     0: no cold presence detection
  ====== ===== ====== ======================================================================

  Hardware sets bits through ``hw2reg.is_set``. For the three RO-HW bits (UFS, PCS, PRCS), as
  the AHCI specification defines them, a hardware ``is_set`` of the bit sets the PxSERR bit
  it mirrors (DIAG.F, DIAG.X, DIAG.N); software clears them through PxSERR. ``is_set`` of
  bits 7, 8-21, 25 and 31 has no effect. Readable bits: mask 0x7DC0007F; RW1C bits: mask
  0x7D80002F. Reset 0.

PxIE (0x14): port interrupt enable, RW
  One enable per PxIS bit for bits 0-6, 22-24 and 26-30 (mask 0x7DC0007F), same positions
  and names with "E" for "S" (DHRE, PSE, DSE, SDBE, UFE, DPE, PCE, PRCE, IPME, OFE, INFE,
  IFE, HBDE, HBFE, TFEE). Bits 7 and 31 (DMPE, CPDE) read 0. Reset 0.

PxCMD (0x18): command and status
  ====== ====== ====== ======================================================================
  bits   name   access behaviour
  ====== ====== ====== ======================================================================
  0      ST     RW     start: the port processes the command list. Reset 0. Forced to 0 by
                       GHC.HR. Clearing it starts the port's stop sequence (doc/err.rst),
                       which ends with PxCI, PxSACT and CR cleared by hardware.
  1      SUD    RO/RW  spin-up device. CAP.SSS = 0: RO 1. CAP.SSS = 1: RW, reset 0 (also after
                       GHC.HR); a 0 to 1 write starts a COMRESET, with SUD = 0 and PxSCTL.DET
                       = 0 the port is in listen mode (doc/oob.rst)
  2      POD    RO     1: power on device (no cold presence detection is offered, CPD = 0)
  3      CLO    RW1    command list override: writing 1 sets it; it stays 1 until hardware
                       has applied the override (``hw2reg.cmd_clo_clr``). Reset 0.
  4      FRE    RW     FIS receive enable. Reset 0. Forced to 0 by GHC.HR.
  12:8   CCS    RO-HW  current command slot (``hw2reg.cmd_ccs``)
  13     MPSS   RO     0
  14     FR     RO-HW  FIS receive running (``hw2reg.cmd_fr``)
  15     CR     RO-HW  command list running (``hw2reg.cmd_cr``)
  16     CPS    RO-HW  cold presence state: device signal detected (``hw2reg.cmd_cps``)
  17     PMA    RO     0 (CAP.SPM = 0)
  18     HPCP   RO     0
  19     MPSP   RO     0
  20     CPD    RO     0
  21     ESP    RO     0
  22     FBSCP  RO     CAP.FBSS (0 until FIS-based switching is built)
  23     APSTE  RO     0
  24     ATAPI  RW     device is ATAPI (drives the activity LED in the AHCI specification;
                       stored only). Reset 0.
  25     DLAE   RW     drive LED on ATAPI enable (stored only). Reset 0.
  26     ALPE   RO     0 (CAP.SALP = 0)
  27     ASP    RO     0
  31:28  ICC    RW     interface communication control: any value is accepted and reads back
                       as 0 at once (no power management: the request completes immediately
                       and has no effect).
  ====== ====== ====== ======================================================================

  The hardware fields read the value the register unit sampled one cycle earlier.

PxTFD (0x20): task file data, RO-HW
  Bits 7:0 STS (ATA status: BSY bit 7, DRQ bit 3, ERR bit 0), bits 15:8 ERR (ATA error).
  Loaded from ``hw2reg.tfd_sts``/``tfd_err`` on ``hw2reg.tfd_we``. Reset 0x0000007F.

PxSIG (0x24): signature, RO-HW
  Loaded from ``hw2reg.sig`` on ``hw2reg.sig_we`` (the first D2H Register FIS after a
  COMRESET). Reset 0xFFFFFFFF.

PxSSTS (0x28): SATA status, RO-HW
  Bits 3:0 DET, 7:4 SPD, 11:8 IPM, from the link (``hw2reg.ssts_*``, doc/oob.rst): DET 0 = no
  device, 1 = device present without Phy communication, 3 = communication established, 4 =
  Phy offline; SPD 0 = no speed, 1/2/3 = Gen1/Gen2/Gen3; IPM 0 = no device or no
  communication, 1 = active.

PxSCTL (0x2C): SATA control
  Bits 3:0 DET RW (0 = no action, 1 = COMRESET while 1, 4 = Phy offline; other values act as
  0), bits 7:4 SPD RW (0 = no limit, 1 = Gen1, 2 = Gen2, 3 = Gen3; others act as 0), bits 11:8
  IPM RW (stored; no power management is built), bits 15:12 SPM RO 0, bits 19:16 PMP RO 0.
  Reset 0. The link acts on DET and SPD as doc/oob.rst describes (SPD at the next COMRESET).

PxSERR (0x30): SATA error, RW1C
  Bits set by hardware through ``hw2reg.serr_set`` (and through ``hw2reg.is_set`` of PxIS
  UFS, PCS, PRCS, see PxIS), cleared by writing 1. Implemented bits (mask 0x07FF0F03):

  ====== ======== ===================================== ====== ======== =======================
  bit    name     meaning                               bit    name     meaning
  ====== ======== ===================================== ====== ======== =======================
  0      ERR.I    recovered data integrity error        19     DIAG.B   10b to 8b decode error
  1      ERR.M    recovered communications error        20     DIAG.D   disparity error
  8      ERR.T    transient data integrity error        21     DIAG.C   CRC error
  9      ERR.C    persistent communication error        22     DIAG.H   handshake error
  10     ERR.P    protocol error                        23     DIAG.S   link sequence error
  11     ERR.E    internal error                        24     DIAG.T   transport transition
  16     DIAG.N   PhyRdy change                         25     DIAG.F   unknown FIS type
  17     DIAG.I   Phy internal error                    26     DIAG.X   exchanged (COMINIT)
  18     DIAG.W   COMWAKE detected
  ====== ======== ===================================== ====== ======== =======================

  Reset 0.

PxSACT (0x34): SATA active (NCQ tags), RW1S
  Bit *s* for s < NS. While PxCMD.ST = 1, writing 1 sets the bit; while ST = 0 writes are
  ignored. Hardware clears bits (``hw2reg.sact_clr``): on a Set Device Bits FIS, for the
  SActive bits of commands sent to that device and not yet completed, after the SDB's write
  fence (doc/xport.rst, Native Command Queuing), and in the stop sequence. Software writes a
  slot's PxSACT bit before its PxCI bit; the slot is queued when PxSACT reads 1 by the cycle
  PxCI is set. Bits at and above NS read 0. ``reg2hw.sact_set`` pulses for the bits that a write
  set, see PxCI. Reset 0.

PxCI (0x38): command issue, RW1S
  Bit *s* for s < NS. While PxCMD.ST = 1, writing 1 sets the bit; while ST = 0 writes are
  ignored. Hardware clears bits (``hw2reg.ci_clr``) when a non-queued command completes, when
  the D2H Register FIS that accepts a queued command (BSY = 0, DRQ = 0, ERR = 0) has passed
  its write fence, and in the stop sequence. Bits at and above NS read 0. ``reg2hw.ci_set`` pulses once, in the cycle the bits
  first read 1, with the bits the write issued: written as 1 while ST = 1, below NS, and either
  0 before the write or cleared by hardware in the same cycle (that slot's old command
  completed and the write issued a new one; by the collision rule the bit reads 1). Writing 1
  to a bit that is already 1 and not being cleared issues nothing. Reset 0.

PxSNTF (0x3C): SNotification, RW1C
  Bits 15:0 PMN: hardware sets bit *n* (``hw2reg.sntf_set``) when a Set Device Bits FIS with
  the N bit arrives from port-multiplier port *n* (PMP 0 without a port multiplier), after
  that SDB's write fence; writing 1 clears (a set in the cycle of a clearing write is lost, by
  the collision rule). No interrupt of its own. Reset 0.

PxFBS (0x40): FIS-based switching control
  ====== ===== ====== =======================================================================
  bits   name  access behaviour
  ====== ===== ====== =======================================================================
  0      EN    RW     enable. Writes ignored while PxCMD.ST = 1. **RO 0 while CAP.FBSS = 0**
                      (now). Reset 0.
  1      DEC   RW1    device error clear: writing 1 while EN = 1 and SDE = 1 sets it and
                      pulses ``reg2hw.fbs_dec``; otherwise the write of 1 is ignored. Stays 1
                      until hardware has cleared the device's error (``hw2reg.fbs_dec_clr``).
  2      SDE   RO-HW  single device error: set by ``hw2reg.fbs_sde_set``; cleared by
                      ``hw2reg.fbs_dec_clr``, by a write that clears PxCMD.ST (1 -> 0) and by
                      GHC.HR. A set and a clear in the same cycle: set wins.
  7:3    --    RO     0
  11:8   DEV   RW     device to issue (PMP of the next command's device). Reset 0.
  15:12  ADO   RO     active device optimization: NC clipped to 2..15 (15 / 2)
  19:16  DWE   RO-HW  device with error: loaded from ``hw2reg.fbs_dwe`` with ``fbs_sde_set``
  31:20  --    RO     0
  ====== ===== ====== =======================================================================

  ``reg2hw.fbs_dev`` carries DWE (the device whose error DEC clears, as the AHCI specification
  defines DEC), valid with the ``fbs_dec`` pulse.

PxDEVSLP (0x44): RO 0 (no DevSleep).

PxQOS (0x70), vendor: QoS control, RW (``reg2hw.qos``)
  ====== ========== ===== =================================================================
  bits   name       reset behaviour
  ====== ========== ===== =================================================================
  7:0    WEIGHT     1     deficit-weighted round-robin weight; 0 = no share
  11:8   AXQOS      0     AxQOS of this port's bursts
  12     URG        0     urgent port
  13     TBE        0     token bucket enable
  15:14  --         0     reserved, RO 0
  20:16  RDCAP      0     outstanding read cap, 0 = pool limit
  25:21  WRCAP      0     outstanding write cap, 0 = pool limit
  31:26  AGE        0     slot aging threshold in picks, 0 = off
  ====== ========== ===== =================================================================

PxTB (0x74), vendor: token bucket, RW (``reg2hw.qos``)
  Bits 15:0 RATE: tokens (16 bytes each) added per tick; bits 31:16 DEPTH: bucket size in
  tokens. Reset 0.

PxSCLS0 (0x78), PxSCLS1 (0x7C), vendor: slot classes, RW (``reg2hw.slot_class``)
  Two bits per slot: PxSCLS0 bits 2s+1:2s hold the class of slot s (s = 0..15), PxSCLS1 bits
  2(s-16)+1:2(s-16) the class of slot s (s = 16..31). Class 0 low, 1 normal, 2 high, 3 top.
  The fields of slots at and above NS read 0. Reset 0.

Interrupts
----------

* ``irq_port_o[p]`` = GHC.IE & ``|(PxIS & PxIE & ~coalesced)`` of port *p*.
* ``irq_o`` = GHC.IE & ``|IS``.
* Both are levels driven from flops. ``irq_o`` equals GHC.IE & ``|IS`` of the same cycle;
  ``irq_port_o[p]`` equals its expression evaluated on the register contents of the previous
  cycle. Latency: a ``hw2reg.is_set`` pulse at the register unit's input in cycle *t* shows in
  PxIS from cycle *t* + 2 and raises ``irq_port_o[p]``, IS bit *p* and ``irq_o`` in cycle
  *t* + 3. A software write takes effect in the cycle its write response is first
  offered (B valid); a PxIS or GHC.IE write that removes the last pending interrupt takes
  ``irq_port_o`` low one cycle after that.

Command completion coalescing
-----------------------------

Built as the AHCI specification, sections 3.1.5 and 11, describes, with these definitions.

* Coalescing is **on for port p** while CCC_CTL.EN = 1 and CCC_PORTS bit *p* = 1. Then that
  port's PxIS.DHRS, PxIS.SDBS and PxIS.DPS still set as usual but do not count toward IS bit
  *p* or ``irq_port_o[p]``: ``coalesced`` = (1 << DHRS) | (1 << SDBS) | (1 << DPS) for such a
  port, 0 otherwise. Every other PxIS bit interrupts as usual.
* A **command completion** on port *p* is a hardware clear of a PxCI bit that reads 1 while
  that slot's PxSACT bit reads 0 (a non-queued command), or a hardware clear of a PxSACT bit
  that reads 1 (a queued command); each command counts once. Clears while the port's PxCMD.ST
  reads 0 (the stop sequence) are not completions. Several completions in one cycle (one SDB
  FIS, several ports) all count.
* Completions on ports where coalescing is on add to an internal count. When the count
  reaches CC (CC != 0), IS bit INT is set and the count restarts at 0 (completions beyond CC
  in the same cycle are covered by this interrupt and discarded).
* The timer starts at the first completion counted after the last coalescing interrupt (or
  after EN was set), loaded with TV. It expires TV x CCC_TICK core cycles after it started
  (CCC_TICK as it reads when the timer starts and at each tick); then IS bit INT is set and the count restarts at 0. TV = 0 never expires. Any
  coalescing interrupt (count or timeout) stops the timer; the next completion starts it
  again.
* CC lowered below the current count takes effect at once: the next cycle compares the count
  with the new CC. TV changes take effect the next time the timer starts.
* EN = 0 holds the count at 0 and stops the timer. IS bit INT is RW1C like the port bits.
* The AHCI specification (section 3.1.5, TV) decrements its timer only while commands are
  outstanding on the selected ports. This block runs it from the first unreported completion
  instead: a completion is then reported at most TV milliseconds after it happened even when
  it was the last outstanding command (under the specification's wording such a completion,
  with the count below CC, would wait for the next command). With commands outstanding the
  two agree as long as completions keep arriving.
* Software changes CC and TV only while EN = 0, as the AHCI specification requires; a change
  while EN = 1 acts as stated above.
* Latency: IS bit INT is set at most 7 cycles after the ``hw2reg`` clear pulse of the
  completion that reaches CC.

GHC.HR sequence
---------------

1. Software writes GHC with bit 0 = 1 (byte 0 strobe). In the same cycle every port's
   PxCMD.ST and PxCMD.FRE become 0 (as if software had cleared them; PxFBS.SDE clears with
   ST). GHC.HR reads 1 and ``glb_o.hr`` is 1 from then on; software writes are ignored.
2. The unit waits at least 16 cycles, then until every port reports PxCMD.CR = 0 and PxCMD.FR
   = 0 and ``glb_i.axi_idle`` = 1, all in the same cycle.
3. In one cycle every register returns to its reset value (global, vendor and port registers
   alike, the coalescing count and timer too), every implemented port gets a
   ``reg2hw.port_reset`` pulse (the port's link performs a COMRESET), and GHC.HR and
   ``glb_o.hr`` return to 0.

Hardware levels (PxSSTS, PxCMD.CR/FR/CCS/CPS) are not stored and keep following the hardware.

Not yet built
-------------

* CAP.SNCQ, CAP.SSNTF, CAP.SPM, CAP.FBSS and CAP.CCCS read 0 (see CAP). With FBSS = 0 the
  register bit PxFBS.EN reads 0, so PxFBS.DEC can never be set.
* No power management: PxCMD.ICC reads 0, PxSCTL.IPM is stored only, CAP.PSC/SSC/SALP = 0,
  PxDEVSLP reads 0.
* No enclosure management (EM_LOC/EM_CTL read 0), no mechanical presence switch, no cold
  presence detection, no MSI, no SMI for the BIOS/OS handoff.
