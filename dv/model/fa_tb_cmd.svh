// One command as the software layer builds it: the ATA command (the fields of the H2D Register
// FIS), the command-header flags, the PRD table, and for a write the host bytes in transfer
// order. The software layer writes it to memory; the reference model predicts its effects
// from it; the coverage collector samples it.
typedef struct {
  longint unsigned addr;   // DBA: byte address, bit 0 zero (2-byte aligned)
  int unsigned     bytes;  // even, 2 .. 4 MB
  bit              irq;    // I bit: PxIS.DPS when the entry has been transferred
} fa_tb_prd_t;

class fa_tb_cmd;
  int unsigned port;
  int unsigned slot;
  // ATA command
  bit [7:0] opcode;
  bit [47:0] lba;
  int unsigned sectors;  // 1 .. 65536 for the EXT commands
  bit [7:0] device;
  bit is_write;  // command header W: data from memory to the device
  bit is_pio;  // PIO data-in (IDENTIFY DEVICE)
  int unsigned xfer_bytes;  // bytes the device moves
  // memory layout
  longint unsigned ctba;  // command table, 128-byte aligned
  fa_tb_prd_t prds[$];
  bit [7:0] wdata[$];  // write: host bytes in transfer order (the PRD ranges in order)
  // bookkeeping
  longint unsigned issue_cyc;
  longint unsigned done_cyc;

  function new(int unsigned port_idx = 0, int unsigned slot_idx = 0);
    port = port_idx;
    slot = slot_idx;
    opcode = 8'h00;
    lba = '0;
    sectors = 0;
    device = 8'h40;
    is_write = 1'b0;
    is_pio = 1'b0;
    xfer_bytes = 0;
    ctba = 0;
    issue_cyc = 0;
    done_cyc = 0;
  endfunction

  function int unsigned prd_total();
    int unsigned s;
    s = 0;
    foreach (prds[i]) s += prds[i].bytes;
    return s;
  endfunction

  // A PRD entry with the I bit whose bytes were all transferred (PxIS.DPS, AHCI 1.3.1).
  function bit irq_prd_done();
    int unsigned pos;
    pos = 0;
    foreach (prds[i]) begin
      pos += prds[i].bytes;
      if (pos > xfer_bytes) return 1'b0;
      if (prds[i].irq) return 1'b1;
    end
    return 1'b0;
  endfunction

  function string describe();
    return $sformatf(
        "port %0d slot %0d op %02h lba %0d sectors %0d prds %0d bytes %0d",
        port,
        slot,
        opcode,
        lba,
        sectors,
        prds.size(),
        xfer_bytes
    );
  endfunction

  // The five dwords of the H2D Register FIS (Serial ATA specification, Register FIS host
  // to device): C = 1, PMP 0, count and LBA of the 48-bit commands.
  virtual function void cfis(output bit [31:0] dw[5]);
    bit [15:0] count;
    bit [15:0] features;
    count = (sectors >= 65536) ? 16'h0000 : 16'(sectors);
    features = 16'h0000;
    dw[0] = {features[7:0], opcode, 8'h80, FA_TB_FIS_H2D};
    dw[1] = {device, lba[23:0]};
    dw[2] = {features[15:8], lba[47:24]};
    dw[3] = {8'h00, 8'h00, count};
    dw[4] = 32'h0000_0000;
  endfunction

  // Command header DW0 (Serial ATA AHCI 1.3.1, command list structure): PRDTL, PMP 0, C 0,
  // B 0, R 0, P 0, W, A 0, CFL 5.
  virtual function bit [31:0] hdr_dw0();
    return {16'(prds.size()), 4'h0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, is_write, 1'b0, 5'd5};
  endfunction
endclass
