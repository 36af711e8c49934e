// A command of the queued, PIO data-out and ATAPI tests: fa_tb_cmd with the H2D Register FIS
// and command-header layouts of those protocols (Serial ATA 3.x, READ / WRITE FPDMA QUEUED:
// sector count in Features, tag in Count bits 7:3, Device bit 6; ATA8-ACS, WRITE SECTORS /
// WRITE MULTIPLE (EXT), READ LOG EXT; Serial ATA AHCI 1.3.1 section 4.2.2, command header bit
// A for ATAPI, and section 4.2.3, the ATAPI command at offset 0x40 of the command table).
typedef enum int unsigned {
  FA_TB_Q_NCQ,      // READ / WRITE FPDMA QUEUED
  FA_TB_Q_DMA,      // READ / WRITE DMA EXT (non-queued, mixed into a queued stream)
  FA_TB_Q_PIO_OUT,  // WRITE SECTORS (EXT), WRITE MULTIPLE (EXT)
  FA_TB_Q_PIO_IN,   // READ LOG EXT, IDENTIFY DEVICE
  FA_TB_Q_ATAPI     // PACKET with an ATAPI command
} fa_tb_qkind_e;

localparam bit [7:0] FA_TB_ATA_READ_FPDMA = 8'h60;
localparam bit [7:0] FA_TB_ATA_WRITE_FPDMA = 8'h61;
localparam bit [7:0] FA_TB_ATA_READ_LOG_EXT = 8'h2F;
localparam bit [7:0] FA_TB_ATA_WRITE_SECTORS_EXT = 8'h34;
localparam bit [7:0] FA_TB_ATA_WRITE_MULTIPLE_EXT = 8'h39;
localparam bit [7:0] FA_TB_ATA_PACKET = 8'hA0;
localparam bit [7:0] FA_TB_SCSI_READ10 = 8'h28;
localparam int unsigned FA_TB_CT_ACMD_OFS = 'h40;
// Register bits, FIS offsets and types of the queued-command model (fa_tb_model_ncq.svh).
localparam int unsigned FA_TB_PXIS_DSS = 2;
localparam int unsigned FA_TB_PXIS_SDBS = 3;
localparam int unsigned FA_TB_RFIS_DSFIS_OFS = 'h00;
localparam int unsigned FA_TB_RFIS_SDB_OFS = 'h58;
localparam bit [7:0] FA_TB_FIS_SDB = 8'hA1;
localparam bit [7:0] FA_TB_FIS_DMA_SETUP = 8'h41;
localparam bit [7:0] FA_TB_FIS_DMA_ACT = 8'h39;
localparam int unsigned FA_TB_CMD_NONQ = 32;  // cmd_seen() value of a non-queued command
localparam bit [7:0] FA_TB_ATA_STS_BSY = 8'h80;

// One DMA Setup round the drive sent (its record, for coverage and checks).
typedef struct {
  int unsigned tag;
  int unsigned offset;    // DMA buffer offset, bytes
  int unsigned count;     // transfer count, bytes
  bit          write;     // memory to device
  bit          auto_act;
} fa_tb_dsetup_t;

class fa_tb_qcmd extends fa_tb_cmd;
  fa_tb_qkind_e kind;
  // ATAPI: the command packet (12 bytes used), DMA (Features bit 0), byte count limit
  bit [7:0] acmd[16];
  bit atapi_dma;
  bit [15:0] atapi_byte_limit;

  function new(int unsigned port_idx = 0, int unsigned slot_idx = 0);
    super.new(port_idx, slot_idx);
    kind = FA_TB_Q_NCQ;
    foreach (acmd[i]) acmd[i] = 8'h00;
    atapi_dma = 1'b0;
    atapi_byte_limit = 16'h0000;
  endfunction

  function bit queued();
    return kind == FA_TB_Q_NCQ;
  endfunction

  virtual function void cfis(output bit [31:0] dw[5]);
    bit [15:0] cnt;
    bit [15:0] feat;
    cnt = (sectors >= 65536) ? 16'h0000 : 16'(sectors);
    case (kind)
      FA_TB_Q_NCQ: begin
        dw[0] = {cnt[7:0], opcode, 8'h80, FA_TB_FIS_H2D};
        dw[1] = {8'h40, lba[23:0]};
        dw[2] = {cnt[15:8], lba[47:24]};
        dw[3] = {24'h00_0000, 5'(slot), 3'b000};
        dw[4] = 32'h0000_0000;
      end
      FA_TB_Q_ATAPI: begin
        feat  = {15'h0000, atapi_dma};
        dw[0] = {feat[7:0], FA_TB_ATA_PACKET, 8'h80, FA_TB_FIS_H2D};
        dw[1] = {8'h00, atapi_byte_limit, 8'h00};
        dw[2] = 32'h0000_0000;
        dw[3] = 32'h0000_0000;
        dw[4] = 32'h0000_0000;
      end
      default: super.cfis(dw);
    endcase
  endfunction

  // Command header DW0: PRDTL, PMP 0, W for data to the device, A for ATAPI, CFL 5.
  virtual function bit [31:0] hdr_dw0();
    bit [31:0] h;
    h = super.hdr_dw0();
    if (kind == FA_TB_Q_ATAPI) h[5] = 1'b1;
    return h;
  endfunction
endclass
