// Fife-AHCI shared package.
//
// Function: the one configuration struct and its two shipped values, the Serial ATA primitive
// and FIS encodings, FIS field positions, the AHCI in-memory structure layouts, the register
// map with field positions, the register-to-hardware structs (reg2hw, hw2reg), the
// port-to-arbiter memory interface, the transport FIFO entry format, the link-to-core status
// types and the structs that pass between the units of one port.
//
// Fixed widths: internal byte addresses are 64 bits (CAP.S64A = 1) and are truncated to the
// configured AXI address width at the top level. Slot masks are always 32 bits wide (the
// register width); bits at and above the configured slot count are zero.
//
// No logic lives here. Derived sizes are functions of the configuration so that every unit
// computes them the same way.

package fa_pkg;

  // Not every constant is used in every configuration or by every unit.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------------------
  // Fixed architectural widths
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FA_ADDR_W = 64;  // internal byte address
  localparam int unsigned FA_MAX_PORTS = 8;
  localparam int unsigned FA_MAX_SLOTS = 32;
  localparam int unsigned FA_MAX_CTX = 16;  // FBS device contexts (PMP values)
  localparam int unsigned FA_SLOT_W = 5;  // slot index
  localparam int unsigned FA_PORT_W = 3;  // port index
  localparam int unsigned FA_PMP_W = 4;  // port multiplier port field
  localparam int unsigned FA_LEN_W = 8;  // AXI burst length field (beats - 1)
  localparam int unsigned FA_MAX_BURST_BYTES = 256;  // no burst covers more, none crosses it
  localparam int unsigned FA_PAGE_BYTES = 4096;  // AXI 4 KB rule (implied by the 256 B rule)
  localparam int unsigned FA_DWORD_W = 32;
  localparam int unsigned FA_NDW_W = 3;  // dword count of one FIFO entry (0..4)
  localparam int unsigned FA_WSEQ_W = 8;  // per-port write sequence numbers (modulo)
  localparam int unsigned FA_CFIS_MAX_DW = 16;  // CFL maximum
  localparam int unsigned FA_UFIS_MAX_DW = 16;  // unknown FIS bytes kept: 64
  localparam int unsigned FA_DATA_FIS_MAX_BYTES = 8192;
  localparam int unsigned FA_PRD_DBC_W = 22;  // PRD byte count field (bytes - 1)
  localparam int unsigned FA_PRDTL_W = 16;
  localparam int unsigned FA_CCC_TICK_W = 24;  // CCC_TICK: core cycles per millisecond

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ports;        // 1..8
    int unsigned num_slots;        // 1..32 command slots per port
    int unsigned num_ctx;          // 1..16 FBS device contexts per port
    int unsigned axi_data_w;       // 64 or 128
    int unsigned axi_addr_w;       // 32..64
    int unsigned axi_id_w;         // >= clog2(max(max_rd_out, max_wr_out))
    int unsigned axil_addr_w;      // >= address bits of the last port's registers
    int unsigned max_rd_out;       // AXI read IDs in the pool, 2..32
    int unsigned max_wr_out;       // AXI write IDs in the pool, 2..32
    int unsigned rx_fifo_bytes;    // receive FIFO per port, power of two
    int unsigned tx_fifo_bytes;    // transmit FIFO per port, power of two
    int unsigned cycles_per_ms;    // core cycles per millisecond (CCC_CTL.TV unit)
    int unsigned comreset_cycles;  // link cycles tx_comreset is held
    int unsigned comwake_cycles;   // link cycles tx_comwake is held
    int unsigned cominit_timeout;  // link cycles to wait for COMINIT before a new COMRESET
    int unsigned comwake_timeout;  // link cycles to wait for COMWAKE
    int unsigned rate_timeout;     // link cycles to wait for phy_ready at one rate
    int unsigned align_timeout;    // link cycles to wait for ALIGNp after COMWAKE
  } fa_cfg_t;

  // Storage-server: 500 MHz core clock, 150 MHz link clock. OOB times follow the Serial ATA
  // specification's COMRESET/COMWAKE burst timing and its 10 ms retry interval.
  localparam fa_cfg_t FA_CFG_STORAGE_SERVER = '{
      num_ports: 8,
      num_slots: 32,
      num_ctx: 16,
      axi_data_w: 128,
      axi_addr_w: 64,
      axi_id_w: 5,
      axil_addr_w: 12,
      max_rd_out: 32,
      max_wr_out: 32,
      rx_fifo_bytes: 8192,
      tx_fifo_bytes: 2048,
      cycles_per_ms: 500000,
      comreset_cycles: 480,
      comwake_cycles: 240,
      cominit_timeout: 1500000,
      comwake_timeout: 150000,
      rate_timeout: 150000,
      align_timeout: 130000
  };

  localparam fa_cfg_t FA_CFG_BOOT_DRIVE = '{
      num_ports: 2,
      num_slots: 8,
      num_ctx: 2,
      axi_data_w: 64,
      axi_addr_w: 64,
      axi_id_w: 2,
      axil_addr_w: 12,
      max_rd_out: 4,
      max_wr_out: 4,
      rx_fifo_bytes: 512,
      tx_fifo_bytes: 512,
      cycles_per_ms: 500000,
      comreset_cycles: 480,
      comwake_cycles: 240,
      cominit_timeout: 1500000,
      comwake_timeout: 150000,
      rate_timeout: 150000,
      align_timeout: 130000
  };

  // Derived sizes: each function reads only the fields it needs of the whole struct.
  /* verilator lint_off UNUSEDSIGNAL */
  // ----------------------------------------------------------------------------
  function automatic int unsigned fa_beat_bytes(fa_cfg_t cfg);
    return cfg.axi_data_w / 8;
  endfunction

  function automatic int unsigned fa_beat_dwords(fa_cfg_t cfg);
    return cfg.axi_data_w / 32;
  endfunction

  // Beats of one maximal burst (256 bytes).
  function automatic int unsigned fa_max_beats(fa_cfg_t cfg);
    return FA_MAX_BURST_BYTES / (cfg.axi_data_w / 8);
  endfunction

  function automatic int unsigned fa_rx_fifo_entries(fa_cfg_t cfg);
    return cfg.rx_fifo_bytes / (cfg.axi_data_w / 8);
  endfunction

  function automatic int unsigned fa_tx_fifo_entries(fa_cfg_t cfg);
    return cfg.tx_fifo_bytes / (cfg.axi_data_w / 8);
  endfunction

  function automatic bit fa_is_pow2(int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  // Elaboration check of one configuration; every unit's top calls it from an
  // elaboration-time if-generate with $error.
  function automatic bit fa_cfg_valid(fa_cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= (cfg.num_ports >= 1) && (cfg.num_ports <= FA_MAX_PORTS);
    ok &= (cfg.num_slots >= 1) && (cfg.num_slots <= FA_MAX_SLOTS);
    ok &= (cfg.num_ctx >= 1) && (cfg.num_ctx <= FA_MAX_CTX);
    ok &= (cfg.axi_data_w == 64) || (cfg.axi_data_w == 128);
    ok &= (cfg.axi_addr_w >= 32) && (cfg.axi_addr_w <= FA_ADDR_W);
    ok &= (cfg.max_rd_out >= 2) && (cfg.max_rd_out <= 32) && fa_is_pow2(cfg.max_rd_out);
    ok &= (cfg.max_wr_out >= 2) && (cfg.max_wr_out <= 32) && fa_is_pow2(cfg.max_wr_out);
    ok &= ((1 << cfg.axi_id_w) >= cfg.max_rd_out) && ((1 << cfg.axi_id_w) >= cfg.max_wr_out);
    ok &= (cfg.axil_addr_w >= 12) && (cfg.axil_addr_w <= 32);
    ok &= fa_is_pow2(cfg.rx_fifo_bytes) && (cfg.rx_fifo_bytes >= 512);
    ok &= fa_is_pow2(cfg.tx_fifo_bytes) && (cfg.tx_fifo_bytes >= 512);
    ok &= (cfg.cycles_per_ms >= 1) && (cfg.cycles_per_ms < (1 << FA_CCC_TICK_W));
    ok &= (cfg.comreset_cycles >= 1) && (cfg.comwake_cycles >= 1);
    ok &= (cfg.cominit_timeout >= 1) && (cfg.comwake_timeout >= 1);
    ok &= (cfg.rate_timeout >= 1) && (cfg.align_timeout >= 1);
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Serial ATA primitives: dword values from the thesis "Implementing a SATA disk controller
  // on a Virtex5 FPGA", link layer section, table "Primitive Types". Byte 0 is the K
  // character (K28.5 for ALIGNp, K28.3 for the others); charisk = FA_PRIM_CHARISK.
  // ---------------------------------------------------------------------------------------
  localparam logic [3:0] FA_PRIM_CHARISK = 4'b0001;
  localparam logic [3:0] FA_DATA_CHARISK = 4'b0000;
  localparam logic [7:0] FA_K28_3 = 8'h7C;
  localparam logic [7:0] FA_K28_5 = 8'hBC;

  localparam logic [31:0] FA_PRIM_ALIGN = 32'h7B4A_4ABC;
  localparam logic [31:0] FA_PRIM_CONT = 32'h9999_AA7C;
  localparam logic [31:0] FA_PRIM_DMAT = 32'h3636_B57C;
  localparam logic [31:0] FA_PRIM_EOF = 32'hD5D5_B57C;
  localparam logic [31:0] FA_PRIM_HOLD = 32'hD5D5_AA7C;
  localparam logic [31:0] FA_PRIM_HOLDA = 32'h9595_AA7C;
  localparam logic [31:0] FA_PRIM_R_ERR = 32'h5656_B57C;
  localparam logic [31:0] FA_PRIM_R_IP = 32'h5555_B57C;
  localparam logic [31:0] FA_PRIM_R_OK = 32'h3535_B57C;
  localparam logic [31:0] FA_PRIM_R_RDY = 32'h4A4A_957C;
  localparam logic [31:0] FA_PRIM_SOF = 32'h3737_B57C;
  localparam logic [31:0] FA_PRIM_SYNC = 32'hB5B5_957C;
  localparam logic [31:0] FA_PRIM_WTRM = 32'h5858_B57C;
  localparam logic [31:0] FA_PRIM_X_RDY = 32'h5757_B57C;
  // D10.2 repeated: the host's idle pattern during OOB before ALIGNp is detected.
  localparam logic [31:0] FA_D10_2_DWORD = 32'h4A4A_4A4A;

  // Serial ATA CRC-32 and scrambler.
  localparam logic [31:0] FA_CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] FA_CRC_INIT = 32'h5232_5032;
  localparam logic [15:0] FA_SCR_SEED = 16'hFFFF;  // x^16 + x^15 + x^13 + x^4 + 1
  localparam int unsigned FA_ALIGN_INTERVAL = 256;  // dwords between ALIGNp pairs

  // Serial ATA link rates (rate_sel, PxSSTS.SPD - 1).
  typedef enum logic [1:0] {
    FA_RATE_GEN1 = 2'd0,
    FA_RATE_GEN2 = 2'd1,
    FA_RATE_GEN3 = 2'd2
  } fa_rate_e;

  // ---------------------------------------------------------------------------------------
  // FIS types: the thesis' table "FIS Types".
  // ---------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    FA_FIS_REG_H2D = 8'h27,
    FA_FIS_REG_D2H = 8'h34,
    FA_FIS_DMA_ACT = 8'h39,
    FA_FIS_DMA_SETUP = 8'h41,
    FA_FIS_DATA = 8'h46,
    FA_FIS_BIST = 8'h58,
    FA_FIS_PIO_SETUP = 8'h5F,
    FA_FIS_SDB = 8'hA1
  } fa_fis_type_e;

  // FIS lengths in dwords (without CRC).
  localparam int unsigned FA_FIS_LEN_REG_H2D = 5;
  localparam int unsigned FA_FIS_LEN_REG_D2H = 5;
  localparam int unsigned FA_FIS_LEN_DMA_ACT = 1;
  localparam int unsigned FA_FIS_LEN_DMA_SETUP = 7;
  localparam int unsigned FA_FIS_LEN_BIST = 3;
  localparam int unsigned FA_FIS_LEN_PIO_SETUP = 5;
  localparam int unsigned FA_FIS_LEN_SDB = 2;

  // Dword 0 of every FIS. Flag bits by FIS type:
  //   flag15: C (H2D: command register update), A (DMA Setup: auto-activate),
  //           N (SDB: notification)
  //   flag14: I (interrupt; D2H, SDB, PIO Setup, DMA Setup)
  //   flag13: D (DMA Setup, PIO Setup: 1 = device to host)
  //   byte2:  command (H2D), status (D2H, PIO Setup, SDB: bits 6:4 and 2:0)
  //   byte3:  features 7:0 (H2D), error (D2H, PIO Setup, SDB)
  typedef struct packed {
    logic [7:0] byte3;
    logic [7:0] byte2;
    logic       flag15;
    logic       flag14;
    logic       flag13;
    logic       flag12;
    logic [3:0] pmp;
    logic [7:0] fis_type;
  } fa_fis_dw0_t;

  // Dword positions of the fields the hardware uses.
  localparam int unsigned FA_DSFIS_DW_BUFID_LO = 1;  // bits 4:0: NCQ tag
  localparam int unsigned FA_DSFIS_DW_BUF_OFFSET = 4;
  localparam int unsigned FA_DSFIS_DW_XFER_COUNT = 5;
  localparam int unsigned FA_PSFIS_DW_ESTATUS = 3;  // E_Status in bits 31:24
  localparam int unsigned FA_PSFIS_DW_XFER_COUNT = 4;  // bits 15:0
  localparam int unsigned FA_SDB_DW_SACTIVE = 1;

  // ATA status and error bits.
  localparam int unsigned FA_ATA_STS_ERR = 0;
  localparam int unsigned FA_ATA_STS_DRQ = 3;
  localparam int unsigned FA_ATA_STS_BSY = 7;

  // ---------------------------------------------------------------------------------------
  // AHCI in-memory structures (Serial ATA AHCI 1.3.1, section 4.2)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FA_CMD_HDR_BYTES = 32;  // command list entry
  localparam int unsigned FA_CMD_HDR_PRDBC_OFS = 4;  // DW1
  localparam int unsigned FA_CT_ACMD_OFS = 'h40;  // ATAPI command in the command table
  localparam int unsigned FA_CT_PRDT_OFS = 'h80;  // first PRD entry
  localparam int unsigned FA_PRD_BYTES = 16;

  // Command header DW0.
  typedef struct packed {
    logic [15:0] prdtl;
    logic [3:0]  pmp;
    logic        rsvd11;
    logic        clr_busy;  // C
    logic        bist;      // B
    logic        reset;     // R
    logic        prefetch;  // P
    logic        write;     // W: host to device
    logic        atapi;     // A
    logic [4:0]  cfl;       // CFIS length in dwords
  } fa_cmd_hdr_dw0_t;

  // PRD entry DW3.
  typedef struct packed {
    logic        irq;   // I
    logic [8:0]  rsvd;
    logic [21:0] dbc;   // byte count - 1; bit 0 is always 1
  } fa_prd_dw3_t;

  // Received-FIS region offsets (from PxFB, plus PMP x 0x100 with FBS enabled).
  localparam logic [11:0] FA_RFIS_DSFIS_OFS = 12'h000;
  localparam logic [11:0] FA_RFIS_PSFIS_OFS = 12'h020;
  localparam logic [11:0] FA_RFIS_RFIS_OFS = 12'h040;
  localparam logic [11:0] FA_RFIS_SDBFIS_OFS = 12'h058;
  localparam logic [11:0] FA_RFIS_UFIS_OFS = 12'h060;
  localparam int unsigned FA_RFIS_DEV_STRIDE = 'h100;

  // ---------------------------------------------------------------------------------------
  // Register map (AXI4-Lite byte offsets). Fields: see doc/registers.rst.
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] FA_REG_CAP = 12'h000;
  localparam logic [11:0] FA_REG_GHC = 12'h004;
  localparam logic [11:0] FA_REG_IS = 12'h008;
  localparam logic [11:0] FA_REG_PI = 12'h00C;
  localparam logic [11:0] FA_REG_VS = 12'h010;
  localparam logic [11:0] FA_REG_CCC_CTL = 12'h014;
  localparam logic [11:0] FA_REG_CCC_PORTS = 12'h018;
  localparam logic [11:0] FA_REG_EM_LOC = 12'h01C;
  localparam logic [11:0] FA_REG_EM_CTL = 12'h020;
  localparam logic [11:0] FA_REG_CAP2 = 12'h024;
  localparam logic [11:0] FA_REG_BOHC = 12'h028;
  // Global vendor registers.
  localparam logic [11:0] FA_REG_QOS_TICK = 12'h0A0;  // token-bucket tick period
  localparam logic [11:0] FA_REG_AXI_ATTR = 12'h0A4;  // AxCACHE, AxPROT
  localparam logic [11:0] FA_REG_URG_IDS = 12'h0A8;  // IDs reserved for urgent ports
  localparam logic [11:0] FA_REG_CFG0 = 12'h0AC;  // build configuration read-back
  localparam logic [11:0] FA_REG_CFG1 = 12'h0B0;  // build configuration read-back
  localparam logic [11:0] FA_REG_CCC_TICK = 12'h0B4;  // core cycles per coalescing millisecond

  localparam logic [11:0] FA_PORT_BASE = 12'h100;
  localparam int unsigned FA_PORT_STRIDE = 'h80;
  localparam logic [6:0] FA_PREG_CLB = 7'h00;
  localparam logic [6:0] FA_PREG_CLBU = 7'h04;
  localparam logic [6:0] FA_PREG_FB = 7'h08;
  localparam logic [6:0] FA_PREG_FBU = 7'h0C;
  localparam logic [6:0] FA_PREG_IS = 7'h10;
  localparam logic [6:0] FA_PREG_IE = 7'h14;
  localparam logic [6:0] FA_PREG_CMD = 7'h18;
  localparam logic [6:0] FA_PREG_TFD = 7'h20;
  localparam logic [6:0] FA_PREG_SIG = 7'h24;
  localparam logic [6:0] FA_PREG_SSTS = 7'h28;
  localparam logic [6:0] FA_PREG_SCTL = 7'h2C;
  localparam logic [6:0] FA_PREG_SERR = 7'h30;
  localparam logic [6:0] FA_PREG_SACT = 7'h34;
  localparam logic [6:0] FA_PREG_CI = 7'h38;
  localparam logic [6:0] FA_PREG_SNTF = 7'h3C;
  localparam logic [6:0] FA_PREG_FBS = 7'h40;
  localparam logic [6:0] FA_PREG_DEVSLP = 7'h44;
  localparam logic [6:0] FA_PREG_QOS = 7'h70;  // vendor: QoS control
  localparam logic [6:0] FA_PREG_TB = 7'h74;  // vendor: token bucket
  localparam logic [6:0] FA_PREG_SCLS0 = 7'h78;  // vendor: slot classes 0-15
  localparam logic [6:0] FA_PREG_SCLS1 = 7'h7C;  // vendor: slot classes 16-31

  localparam logic [31:0] FA_AHCI_VERSION = 32'h0001_0301;  // AHCI 1.3.1

  // CAP bit positions.
  localparam int unsigned FA_CAP_NP_LSB = 0;  // 4:0
  localparam int unsigned FA_CAP_SXS = 5;
  localparam int unsigned FA_CAP_EMS = 6;
  localparam int unsigned FA_CAP_CCCS = 7;
  localparam int unsigned FA_CAP_NCS_LSB = 8;  // 12:8
  localparam int unsigned FA_CAP_PSC = 13;
  localparam int unsigned FA_CAP_SSC = 14;
  localparam int unsigned FA_CAP_PMD = 15;
  localparam int unsigned FA_CAP_FBSS = 16;
  localparam int unsigned FA_CAP_SPM = 17;
  localparam int unsigned FA_CAP_SAM = 18;
  localparam int unsigned FA_CAP_ISS_LSB = 20;  // 23:20
  localparam int unsigned FA_CAP_SCLO = 24;
  localparam int unsigned FA_CAP_SAL = 25;
  localparam int unsigned FA_CAP_SALP = 26;
  localparam int unsigned FA_CAP_SSS = 27;
  localparam int unsigned FA_CAP_SMPS = 28;
  localparam int unsigned FA_CAP_SSNTF = 29;
  localparam int unsigned FA_CAP_SNCQ = 30;
  localparam int unsigned FA_CAP_S64A = 31;

  // GHC.
  localparam int unsigned FA_GHC_HR = 0;
  localparam int unsigned FA_GHC_IE = 1;
  localparam int unsigned FA_GHC_MRSM = 2;
  localparam int unsigned FA_GHC_AE = 31;

  // BOHC.
  localparam int unsigned FA_BOHC_BOS = 0;
  localparam int unsigned FA_BOHC_OOS = 1;
  localparam int unsigned FA_BOHC_SOOE = 2;
  localparam int unsigned FA_BOHC_OOC = 3;
  localparam int unsigned FA_BOHC_BB = 4;

  // CCC_CTL.
  localparam int unsigned FA_CCC_EN = 0;
  localparam int unsigned FA_CCC_INT_LSB = 3;  // 7:3
  localparam int unsigned FA_CCC_CC_LSB = 8;  // 15:8
  localparam int unsigned FA_CCC_TV_LSB = 16;  // 31:16

  // PxIS bits (also PxIE).
  localparam int unsigned FA_PXIS_DHRS = 0;
  localparam int unsigned FA_PXIS_PSS = 1;
  localparam int unsigned FA_PXIS_DSS = 2;
  localparam int unsigned FA_PXIS_SDBS = 3;
  localparam int unsigned FA_PXIS_UFS = 4;
  localparam int unsigned FA_PXIS_DPS = 5;
  localparam int unsigned FA_PXIS_PCS = 6;
  localparam int unsigned FA_PXIS_DMPS = 7;
  localparam int unsigned FA_PXIS_PRCS = 22;
  localparam int unsigned FA_PXIS_IPMS = 23;
  localparam int unsigned FA_PXIS_OFS = 24;
  localparam int unsigned FA_PXIS_INFS = 26;
  localparam int unsigned FA_PXIS_IFS = 27;
  localparam int unsigned FA_PXIS_HBDS = 28;
  localparam int unsigned FA_PXIS_HBFS = 29;
  localparam int unsigned FA_PXIS_TFES = 30;
  localparam int unsigned FA_PXIS_CPDS = 31;

  // PxCMD.
  localparam int unsigned FA_PXCMD_ST = 0;
  localparam int unsigned FA_PXCMD_SUD = 1;
  localparam int unsigned FA_PXCMD_POD = 2;
  localparam int unsigned FA_PXCMD_CLO = 3;
  localparam int unsigned FA_PXCMD_FRE = 4;
  localparam int unsigned FA_PXCMD_CCS_LSB = 8;  // 12:8
  localparam int unsigned FA_PXCMD_MPSS = 13;
  localparam int unsigned FA_PXCMD_FR = 14;
  localparam int unsigned FA_PXCMD_CR = 15;
  localparam int unsigned FA_PXCMD_CPS = 16;
  localparam int unsigned FA_PXCMD_PMA = 17;
  localparam int unsigned FA_PXCMD_HPCP = 18;
  localparam int unsigned FA_PXCMD_MPSP = 19;
  localparam int unsigned FA_PXCMD_CPD = 20;
  localparam int unsigned FA_PXCMD_ESP = 21;
  localparam int unsigned FA_PXCMD_FBSCP = 22;
  localparam int unsigned FA_PXCMD_APSTE = 23;
  localparam int unsigned FA_PXCMD_ATAPI = 24;
  localparam int unsigned FA_PXCMD_DLAE = 25;
  localparam int unsigned FA_PXCMD_ALPE = 26;
  localparam int unsigned FA_PXCMD_ASP = 27;
  localparam int unsigned FA_PXCMD_ICC_LSB = 28;  // 31:28

  // PxSSTS / PxSCTL field LSBs (4 bits each).
  localparam int unsigned FA_SSTS_DET_LSB = 0;
  localparam int unsigned FA_SSTS_SPD_LSB = 4;
  localparam int unsigned FA_SSTS_IPM_LSB = 8;
  localparam int unsigned FA_SCTL_DET_LSB = 0;
  localparam int unsigned FA_SCTL_SPD_LSB = 4;
  localparam int unsigned FA_SCTL_IPM_LSB = 8;
  localparam int unsigned FA_SCTL_SPM_LSB = 12;
  localparam int unsigned FA_SCTL_PMP_LSB = 16;

  // PxSSTS.DET values and PxSCTL.DET requests.
  localparam logic [3:0] FA_DET_NONE = 4'h0;  // no device, no communication
  localparam logic [3:0] FA_DET_PRESENT = 4'h1;  // device present, no Phy communication
  localparam logic [3:0] FA_DET_ESTABLISHED = 4'h3;  // device present, Phy communication
  localparam logic [3:0] FA_DET_OFFLINE = 4'h4;  // Phy offline (SCTL.DET = 4)
  localparam logic [3:0] FA_SCTL_DET_COMRESET = 4'h1;

  // PxSERR bits.
  localparam int unsigned FA_SERR_ERR_I = 0;  // recovered data integrity error
  localparam int unsigned FA_SERR_ERR_M = 1;  // recovered communications error
  localparam int unsigned FA_SERR_ERR_T = 8;  // transient data integrity error
  localparam int unsigned FA_SERR_ERR_C = 9;  // persistent communication or integrity error
  localparam int unsigned FA_SERR_ERR_P = 10;  // protocol error
  localparam int unsigned FA_SERR_ERR_E = 11;  // internal error
  localparam int unsigned FA_SERR_DIAG_N = 16;  // PhyRdy change
  localparam int unsigned FA_SERR_DIAG_I = 17;  // Phy internal error
  localparam int unsigned FA_SERR_DIAG_W = 18;  // COMWAKE detected
  localparam int unsigned FA_SERR_DIAG_B = 19;  // 10b to 8b decode error
  localparam int unsigned FA_SERR_DIAG_D = 20;  // disparity error
  localparam int unsigned FA_SERR_DIAG_C = 21;  // CRC error
  localparam int unsigned FA_SERR_DIAG_H = 22;  // handshake error (R_ERRp)
  localparam int unsigned FA_SERR_DIAG_S = 23;  // link sequence error
  localparam int unsigned FA_SERR_DIAG_T = 24;  // transport state transition error
  localparam int unsigned FA_SERR_DIAG_F = 25;  // unknown FIS type
  localparam int unsigned FA_SERR_DIAG_X = 26;  // exchanged (COMINIT received)

  // PxFBS.
  localparam int unsigned FA_FBS_EN = 0;
  localparam int unsigned FA_FBS_DEC = 1;
  localparam int unsigned FA_FBS_SDE = 2;
  localparam int unsigned FA_FBS_DEV_LSB = 8;  // 11:8
  localparam int unsigned FA_FBS_ADO_LSB = 12;  // 15:12
  localparam int unsigned FA_FBS_DWE_LSB = 16;  // 19:16

  // PxQOS (vendor, 0x70).
  localparam int unsigned FA_QOS_WEIGHT_LSB = 0;  // 7:0 DWRR weight, 0 = no share
  localparam int unsigned FA_QOS_AXQOS_LSB = 8;  // 11:8 AxQOS of this port's bursts
  localparam int unsigned FA_QOS_URG = 12;  // urgent port
  localparam int unsigned FA_QOS_TBE = 13;  // token bucket enable
  localparam int unsigned FA_QOS_RDCAP_LSB = 16;  // 20:16 read cap, 0 = pool limit
  localparam int unsigned FA_QOS_WRCAP_LSB = 21;  // 25:21 write cap, 0 = pool limit
  localparam int unsigned FA_QOS_AGE_LSB = 26;  // 31:26 slot aging threshold, 0 = off
  // PxTB (vendor, 0x74): tokens are 16-byte units.
  localparam int unsigned FA_TB_RATE_LSB = 0;  // 15:0 tokens added per tick
  localparam int unsigned FA_TB_DEPTH_LSB = 16;  // 31:16 bucket depth in tokens
  localparam int unsigned FA_TOKEN_BYTES = 16;

  typedef enum logic [1:0] {
    FA_CLASS_LOW = 2'd0,
    FA_CLASS_NORMAL = 2'd1,
    FA_CLASS_HIGH = 2'd2,
    FA_CLASS_TOP = 2'd3
  } fa_slot_class_e;

  // ---------------------------------------------------------------------------------------
  // Register unit <-> hardware. Strobes are one core cycle wide. Set and clear masks from
  // hardware are one-cycle requests; a software write to the same bit in the same cycle wins.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  weight;
    logic [3:0]  axqos;
    logic        urgent;
    logic        tb_en;
    logic [4:0]  rd_cap;      // 0 = no per-port cap below the pool
    logic [4:0]  wr_cap;
    logic [5:0]  age_thresh;  // picks before a waiting slot is promoted; 0 = off
    logic [15:0] tb_rate;
    logic [15:0] tb_depth;
  } fa_port_qos_t;

  typedef struct packed {
    logic [FA_ADDR_W-1:0]         clb;         // command list base (1 KB aligned)
    logic [FA_ADDR_W-1:0]         fb;          // received-FIS base (256 B, or 4 KB with FBS)
    logic                         st;          // PxCMD.ST
    logic                         fre;         // PxCMD.FRE
    logic                         sud;         // PxCMD.SUD
    logic                         pod;         // PxCMD.POD
    logic                         clo;         // PxCMD.CLO (level; hardware clears it)
    logic [31:0]                  ci_set;      // strobe: software wrote 1s to PxCI while ST=1
    logic [31:0]                  sact_set;    // strobe: software wrote 1s to PxSACT while ST=1
    logic [3:0]                   sctl_det;
    logic [3:0]                   sctl_spd;
    logic [3:0]                   sctl_ipm;
    logic                         fbs_en;      // PxFBS.EN
    logic                         fbs_dec;     // strobe: software wrote PxFBS.DEC = 1
    logic [3:0]                   fbs_dev;     // device of PxFBS.DWE, valid with fbs_dec
    fa_port_qos_t                 qos;
    logic [FA_MAX_SLOTS-1:0][1:0] slot_class;
    logic                         port_reset;  // pulse: GHC.HR restored the defaults
  } fa_port_reg2hw_t;

  typedef struct packed {
    logic [31:0] ci_clr;       // strobe mask: clear PxCI bits
    logic [31:0] sact_clr;     // strobe mask: clear PxSACT bits
    logic [31:0] is_set;       // strobe mask: set PxIS bits
    logic [31:0] serr_set;     // strobe mask: set PxSERR bits
    logic        tfd_we;       // strobe: load PxTFD
    logic [7:0]  tfd_sts;
    logic [7:0]  tfd_err;
    logic        sig_we;       // strobe: load PxSIG
    logic [31:0] sig;
    logic [15:0] sntf_set;     // strobe mask: set PxSNTF bits
    logic [3:0]  ssts_det;     // level
    logic [3:0]  ssts_spd;     // level
    logic [3:0]  ssts_ipm;     // level
    logic        cmd_cr;       // level: command list running
    logic        cmd_fr;       // level: FIS receive running
    logic [4:0]  cmd_ccs;      // level: current command slot
    logic        cmd_cps;      // level: cold presence (device signal detected)
    logic        cmd_clo_clr;  // strobe: clear PxCMD.CLO
    logic        fbs_sde_set;  // strobe: set PxFBS.SDE, load DWE
    logic [3:0]  fbs_dwe;      // with fbs_sde_set
    logic        fbs_dec_clr;  // strobe: clear PxFBS.DEC (device error cleared)
  } fa_port_hw2reg_t;

  typedef struct packed {
    logic        ie;          // GHC.IE
    logic        hr;          // GHC.HR in progress (level)
    logic [3:0]  axcache;
    logic [2:0]  axprot;
    logic [15:0] qos_tick;    // core cycles per token tick; 0 = buckets never refill
    logic [4:0]  urg_rd_ids;  // read IDs reserved for urgent ports
    logic [4:0]  urg_wr_ids;  // write IDs reserved for urgent ports
  } fa_glb_reg2hw_t;

  typedef struct packed {
    logic axi_idle;  // no AXI transaction open on the manager port
  } fa_glb_hw2reg_t;

  // ---------------------------------------------------------------------------------------
  // Port-to-arbiter memory interface. Every port has one read request channel, one write
  // request channel with a write-data stream, one read-data stream and one write-completion
  // stream. Data signals are separate arrays of the configured width.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FA_SRC_CMD   = 3'd0,  // command header and CFIS reads
    FA_SRC_PRD   = 3'd1,  // PRD entry reads
    FA_SRC_DATA  = 3'd2,  // data reads and writes
    FA_SRC_PRDBC = 3'd3,  // PRD byte-count write-back
    FA_SRC_FIS   = 3'd4   // received-FIS writes
  } fa_src_e;

  typedef struct packed {
    fa_src_e    src;
    logic [3:0] idx;  // private to the source unit
  } fa_tag_t;

  typedef enum logic [1:0] {
    FA_RESP_OKAY   = 2'b00,
    FA_RESP_EXOKAY = 2'b01,
    FA_RESP_SLVERR = 2'b10,
    FA_RESP_DECERR = 2'b11
  } fa_resp_e;

  // One burst. addr is beat aligned; the burst covers (len + 1) full-width beats, never
  // crosses a 256-byte boundary (hence never a 4 KB one). Writes carry per-beat strobes.
  typedef struct packed {
    logic [FA_ADDR_W-1:0] addr;
    logic [FA_LEN_W-1:0]  len;
    fa_tag_t              tag;
  } fa_mem_req_t;

  // ---------------------------------------------------------------------------------------
  // Transport FIFO entries. One entry is one AXI-width word of up to DW/32 dwords in lanes
  // 0..ndw-1, plus sideband. Receive: the first dword of every frame (the FIS header) is
  // alone in its own entry (sof = 1, ndw = 1), so a Data FIS payload starts at lane 0 of the
  // next entry; the last entry of a frame has eof = 1 and carries the frame status, and may
  // hold no dwords (ndw = 0). Transmit: any entry may be partial; sof marks the first entry
  // of a frame and eof the last.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic crc_err;   // CRC mismatch
    logic code_err;  // 8b/10b code or disparity error inside the frame
    logic overflow;  // receive FIFO was full: dwords were dropped
    logic aborted;   // SYNCp or link loss ended the frame before EOFp
  } fa_rx_status_t;

  typedef struct packed {
    logic                sof;
    logic                eof;
    logic [FA_NDW_W-1:0] ndw;
    fa_rx_status_t       status;  // valid when eof
  } fa_rx_meta_t;

  typedef struct packed {
    logic                sof;
    logic                eof;
    logic [FA_NDW_W-1:0] ndw;
  } fa_tx_meta_t;

  // Result of one transmitted frame, link domain to core through a small async FIFO.
  typedef enum logic [1:0] {
    FA_TX_R_OK = 2'd0,     // device answered R_OKp
    FA_TX_R_ERR = 2'd1,    // device answered R_ERRp
    FA_TX_ABORTED = 2'd2,  // SYNCp from the device, link loss or a core abort ended it
    FA_TX_FLUSHED = 2'd3   // discarded unsent after a core flush
  } fa_tx_result_e;

  typedef struct packed {
    fa_tx_result_e result;
    logic          dmat;    // the device sent DMATp and the frame was ended early
  } fa_tx_status_t;

  // Link-domain events to the core (fa_event_sync, one bit per event, merged if close).
  typedef struct packed {
    logic diag_n;      // PhyRdy changed
    logic diag_i;      // Phy internal error (elasticity overflow)
    logic diag_w;      // COMWAKE detected
    logic diag_b;      // 10b to 8b decode error
    logic diag_d;      // disparity error
    logic diag_c;      // CRC error in a received frame
    logic diag_h;      // handshake error: R_ERRp sent or received
    logic diag_s;      // link sequence error
    logic diag_x;      // COMINIT received
    logic cominit;     // COMINIT received while the link was up (hot plug / device reset)
    logic link_reset;  // a COMRESET was sent: signature and PxTFD re-arm
    logic link_up;     // link came up (ALIGNs exchanged, SYNC seen)
    logic link_down;   // link was lost
    logic recovered;   // PhyRdy regained after a loss without a COMRESET (ERR.M)
  } fa_link_evt_t;

  // Quasi-static link-domain status (fa_bus_sync to the core).
  typedef struct packed {
    logic [3:0] det;      // PxSSTS.DET
    logic [3:0] spd;      // PxSSTS.SPD
    logic [3:0] ipm;      // PxSSTS.IPM
    logic       present;  // PxCMD.CPS source: device signal detected
    logic       up;       // link up
  } fa_link_sts_t;

  // Quasi-static core controls to the link domain (fa_bus_sync).
  typedef struct packed {
    logic [3:0] det;        // PxSCTL.DET
    logic [3:0] spd;        // PxSCTL.SPD
    logic [3:0] ipm;        // PxSCTL.IPM
    logic       reset_tgl;  // toggles once per GHC.HR: the link performs a COMRESET
    logic       sud;        // PxCMD.SUD (staggered spin-up: 0 = listen mode)
  } fa_link_ctl_t;

  // ---------------------------------------------------------------------------------------
  // Units of one port
  // ---------------------------------------------------------------------------------------
  // Command scheduler to transport FSM: the next command to send.
  typedef struct packed {
    logic [FA_SLOT_W-1:0]  slot;
    logic                  queued;    // NCQ (PxSACT bit set at issue)
    logic [3:0]            pmp;
    logic [4:0]            cfl;
    logic                  atapi;
    logic                  write;
    logic                  prefetch;
    logic                  reset;
    logic                  bist;
    logic                  clr_busy;
    logic [FA_PRDTL_W-1:0] prdtl;
    logic [FA_ADDR_W-1:0]  ctba;
    logic                  cfis_buf;  // CFIS buffer holding the CFIS and ACMD
  } fa_cmd_desc_t;

  // Per-slot fields kept by the scheduler for the data phase.
  typedef struct packed {
    logic [FA_ADDR_W-1:0]  ctba;
    logic [FA_PRDTL_W-1:0] prdtl;
    logic [3:0]            pmp;
    logic                  write;
    logic                  atapi;
  } fa_slot_info_t;

  // Transport FSM to DMA engine: one Data FIS (in or out) or a PRDBC write-back. The data
  // phase position travels with each command so the DMA engine keeps no per-slot state
  // (its PRD prefetch buffer is a cache keyed by slot, CTBA and PRD index).
  typedef enum logic [1:0] {
    FA_DMA_OP_RX = 2'd0,     // consume one Data FIS payload from the receive FIFO
    FA_DMA_OP_TX = 2'd1,     // produce one Data FIS payload into the transmit FIFO
    FA_DMA_OP_PRDBC = 2'd2   // write byte_cnt to the command header's PRDBC
  } fa_dma_op_e;

  typedef struct packed {
    logic [FA_PRDTL_W-1:0] prd_idx;   // current PRD entry
    logic [31:0]           prd_off;   // byte offset from the start of entry prd_idx; may
                                      // exceed that entry's size (DMA Setup buffer
                                      // offset): the engine then walks forward
    logic [31:0]           byte_cnt;  // bytes moved so far in this command (PRDBC)
  } fa_dma_pos_t;

  typedef struct packed {
    fa_dma_op_e            op;
    logic [FA_SLOT_W-1:0]  slot;
    logic [FA_ADDR_W-1:0]  ctba;
    logic [FA_PRDTL_W-1:0] prdtl;
    fa_dma_pos_t           pos;
    logic [13:0]           max_bytes;  // TX: payload limit of this FIS (<= 8192)
  } fa_dma_cmd_t;

  typedef enum logic [2:0] {
    FA_DMA_OK = 3'd0,
    FA_DMA_OVERFLOW = 3'd1,   // RX: more data than the PRDs describe (PxIS.OFS)
    FA_DMA_FRAME_ERR = 3'd2,  // RX: the frame's end status was bad (see rx_status)
    FA_DMA_DATA_ERR = 3'd3,   // SLVERR/DECERR on a data access (PxIS.HBDS)
    FA_DMA_PRD_ERR = 3'd4,    // SLVERR/DECERR on a PRD fetch (PxIS.HBFS)
    FA_DMA_STOPPED = 3'd5     // port stop: the operation was discarded
  } fa_dma_result_e;

  typedef struct packed {
    fa_dma_result_e result;
    fa_rx_status_t  rx_status;  // RX: status of the frame's end entry
    fa_dma_pos_t    pos;        // position after the operation
    logic           prd_end;    // the last PRD entry was used up
    logic [13:0]    bytes;      // payload bytes moved by this operation
  } fa_dma_rsp_t;

  // Transport FSM to received-FIS engine: one received FIS to post, and the register
  // updates that are released after its write response (or, with PxCMD.FRE = 0 or
  // post = 0, after every earlier write of the port has its response).
  typedef enum logic [2:0] {
    FA_RFIS_DSFIS  = 3'd0,
    FA_RFIS_PSFIS  = 3'd1,
    FA_RFIS_RFIS   = 3'd2,
    FA_RFIS_SDBFIS = 3'd3,
    FA_RFIS_UFIS   = 3'd4
  } fa_rfis_kind_e;

  typedef struct packed {
    logic [31:0] ci_clr;
    logic [31:0] sact_clr;
    logic [31:0] is_set;
    logic        tfd_we;
    logic [7:0]  tfd_sts;
    logic [7:0]  tfd_err;
    logic        sig_we;
    logic [31:0] sig;
    logic [15:0] sntf_set;
  } fa_cpl_action_t;

  typedef struct packed {
    logic                            post;    // write the FIS to the FIS region
    fa_rfis_kind_e                   kind;
    logic [3:0]                      pmp;
    logic [4:0]                      ndw;     // dwords in fis (1..16)
    logic [FA_UFIS_MAX_DW-1:0][31:0] fis;     // fis[0] is dword 0
    fa_cpl_action_t                  action;
  } fa_rfis_req_t;

  // FBS device context (one per PMP value; context 0 only with FBS off).
  typedef enum logic [2:0] {
    FA_DEV_IDLE     = 3'd0,  // no command outstanding that blocks a new one
    FA_DEV_BUSY     = 3'd1,  // command sent, BSY or DRQ set
    FA_DEV_DATA_IN  = 3'd2,  // data phase device to memory
    FA_DEV_DATA_OUT = 3'd3,  // data phase memory to device
    FA_DEV_ERROR    = 3'd4   // device error: no new command until ST clear or PxFBS.DEC
  } fa_dev_state_e;

  typedef struct packed {
    fa_dev_state_e        state;
    logic [31:0]          active;       // slots sent to this device and not yet complete
    logic                 nq_active;    // a non-queued command is outstanding
    logic [FA_SLOT_W-1:0] nq_slot;      // its slot
    logic                 dp_valid;     // a data phase is open
    logic [FA_SLOT_W-1:0] dp_slot;      // slot of the open data phase
    logic                 dp_write;     // memory to device
    fa_dma_pos_t          dp_pos;       // DMA position of the open data phase
    logic [31:0]          dp_remain;    // bytes left (DMA Setup count or PIO count)
    logic                 pio_active;   // PIO data phase (E_Status pending)
    logic [7:0]           pio_estatus;
    logic                 pio_irq;      // that PIO Setup had I = 1: PxIS.PSS at the PIO end
    logic [7:0]           tfd_sts;
    logic [7:0]           tfd_err;
  } fa_ctx_t;

  // Error unit inputs from the core units of one port (one-cycle event pulses).
  typedef struct packed {
    logic       rx_nondata_err;  // bad CRC/code/overflow on a received non-data FIS
    logic       rx_data_err;     // bad frame status on a Data FIS
    logic       rx_overflow;     // receive FIFO overflow reported in a frame status
    logic       tx_r_err;        // R_ERRp answer to a transmitted frame
    logic       proto_err;       // transport protocol error (unexpected FIS in a state)
    logic       unknown_fis;     // unknown FIS type received
    logic       dev_err;         // D2H/SDB with ERR (TFES), context in pmp
    logic [3:0] dev_err_pmp;
    logic       ovf;             // DMA overflow (OFS)
    logic       hbd;             // host bus data error (HBDS)
    logic       hbf;             // host bus fatal error on command/PRD/FIS access (HBFS)
    logic       tx_retry;        // R_ERRp on a command FIS that is retransmitted (ERR.I)
  } fa_err_evt_t;

  // ---------------------------------------------------------------------------------------
  // PHY bundle of one port (phy_clk domain). Power-state pins of the next release are added
  // here, not as top-level ports.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] data;      // transmit dword, taken on cycles with tx_ready
    logic [3:0]  charisk;   // bit i: byte i is a K character
    logic        comreset;  // level: send COMRESET bursts
    logic        comwake;   // level: send COMWAKE bursts
    logic [1:0]  rate_sel;  // fa_rate_e
  } fa_phy_tx_t;

  typedef struct packed {
    logic [31:0] data;           // receive dword, comma aligned, K28.x in byte 0
    logic [3:0]  charisk;
    logic        valid;          // receive strobe (every cycle at Gen3)
    logic        code_err;       // 8b/10b code or disparity error on this dword
    logic        tx_ready;       // transmit strobe (every cycle at Gen3)
    logic        cominit;        // one-cycle pulse: COMINIT detected
    logic        comwake;        // one-cycle pulse: COMWAKE detected
    logic        signal_detect;  // level: device attached and signalling
    logic        ready;          // level: PLL and CDR locked at rate_sel
  } fa_phy_rx_t;

  /* verilator lint_on UNUSEDPARAM */
endpackage
