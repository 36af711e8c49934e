// Package of the top-level testbench's model side: random source, command description,
// reference model, scoreboard and coverage. Constants are the Serial ATA and AHCI values the
// model predicts with, typed in from the specifications (Serial ATA specification, FIS
// types; Serial ATA AHCI 1.3.1, section 3.3 port registers) rather than taken from the
// design's package, so that a wrong design constant shows as a mismatch.
// The register reference model of the register tests (fa_reg_model.sv, a class) is part of
// this package.
package fa_tb_model_pkg;

  localparam int unsigned FA_TB_MAX_PORTS = 8;
  localparam int unsigned FA_TB_MAX_SLOTS = 32;
  localparam int unsigned FA_TB_SECTOR_BYTES = 512;
  localparam int unsigned FA_TB_SECTOR_DW = FA_TB_SECTOR_BYTES / 4;

  // FIS types.
  localparam bit [7:0] FA_TB_FIS_H2D = 8'h27;
  localparam bit [7:0] FA_TB_FIS_D2H = 8'h34;
  localparam bit [7:0] FA_TB_FIS_PIO_SETUP = 8'h5F;

  // ATA commands and status bits.
  localparam bit [7:0] FA_TB_ATA_IDENTIFY = 8'hEC;
  localparam bit [7:0] FA_TB_ATA_READ_DMA_EXT = 8'h25;
  localparam bit [7:0] FA_TB_ATA_WRITE_DMA_EXT = 8'h35;
  localparam bit [7:0] FA_TB_ATA_STS_GOOD = 8'h50;  // DRDY | DSC
  localparam bit [7:0] FA_TB_ATA_STS_DRQ = 8'h08;
  localparam bit [7:0] FA_TB_ATA_STS_ERR = 8'h01;
  localparam bit [7:0] FA_TB_ATA_ERR_ABRT = 8'h04;
  localparam bit [7:0] FA_TB_ATA_ERR_UNC = 8'h40;

  // Received-FIS region offsets (AHCI 1.3.1, section 4.2.1).
  localparam int unsigned FA_TB_RFIS_PIO_OFS = 'h20;
  localparam int unsigned FA_TB_RFIS_D2H_OFS = 'h40;

  // Register values.
  localparam bit [31:0] FA_TB_TFD_RESET = 32'h0000_007F;
  localparam bit [31:0] FA_TB_SIG_RESET = 32'hFFFF_FFFF;
  localparam bit [31:0] FA_TB_SIG_DISK = 32'h0000_0101;
  localparam bit [31:0] FA_TB_SIG_ATAPI = 32'hEB14_0101;
  localparam bit [31:0] FA_TB_SIG_PM = 32'h9669_0101;
  localparam int unsigned FA_TB_PXIS_DHRS = 0;
  localparam int unsigned FA_TB_PXIS_PSS = 1;
  localparam int unsigned FA_TB_PXIS_DPS = 5;
  localparam int unsigned FA_TB_PXIS_PCS = 6;
  localparam int unsigned FA_TB_PXIS_PRCS = 22;
  localparam int unsigned FA_TB_PXIS_TFES = 30;
  localparam bit [31:0] FA_TB_PXIE_ALL = 32'h7DC0_007F;
  localparam int unsigned FA_TB_SERR_DIAG_N = 16;
  localparam int unsigned FA_TB_SERR_DIAG_W = 18;
  localparam int unsigned FA_TB_SERR_DIAG_X = 26;
  // Recovery events the directed tests cover (fa_tb_cov.cg_recovery).
  localparam int unsigned FA_TB_EV_STOP_IDLE = 0;  // PxCMD.ST cleared on an idle port
  localparam int unsigned FA_TB_EV_STOP_WRITE = 1;  // ... during a DMA write, reads open
  localparam int unsigned FA_TB_EV_STOP_READ = 2;  // ... during a DMA read, writes open
  localparam int unsigned FA_TB_EV_DEV_ERR_WRITE = 3;  // D2H with ERR ends a write
  localparam int unsigned FA_TB_EV_DEV_ERR_READ = 4;  // D2H with ERR after part of a read
  localparam int unsigned FA_TB_EV_COMRESET = 5;  // COMRESET through PxSCTL.DET, signature
  localparam int unsigned FA_TB_EV_ISSUE_BLOCKED = 6;  // PxCI written while no issue allowed

  // PxSSTS.DET and PxSCTL.DET values (AHCI 1.3.1, sections 3.3.10 and 3.3.11).
  localparam bit [3:0] FA_TB_DET_PRESENT = 4'h1;
  localparam bit [3:0] FA_TB_DET_ESTABLISHED = 4'h3;
  localparam bit [3:0] FA_TB_SCTL_DET_COMRESET = 4'h1;
  localparam bit [3:0] FA_TB_SCTL_DET_NONE = 4'h0;

  // Model state is read by the tests through handles (not inside the classes), port indices are
  // int for the tests' loops, and covergroup members are read by the coverage collector.
  /* verilator lint_off UNUSEDSIGNAL */
  // Testbench arithmetic zero-extends 32-bit counts and offsets into 64-bit addresses.
  /* verilator lint_off WIDTHEXPAND */
  `include "fa_tb_rng.svh"
  `include "fa_tb_cmd.svh"
  `include "fa_tb_qcmd.svh"
  `include "fa_tb_sb.svh"
  `include "fa_tb_model.svh"
  `include "fa_tb_cov.svh"
  `include "fa_tb_cov_ncq.svh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDSIGNAL */
  `include "fa_reg_model.sv"

endpackage
