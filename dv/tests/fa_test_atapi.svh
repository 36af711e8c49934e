// Test atapi: a minimal ATAPI device on port 0 (signature EB14h; Serial ATA AHCI 1.3.1,
// sections 3.3.7 PxCMD.ATAPI, 4.2.2 command header A bit, 4.2.3 ACMD; doc/xport.rst, ATAPI):
// PxSIG reads EB140101h after bring-up; software sets PxCMD.ATAPI. PACKET commands with a
// READ(10) of 2048-byte blocks in the ACMD area: the device asks for the packet with a PIO
// Setup (D = 0, 12 bytes), the HBA sends it from ACMD; then 1. a DMA data phase (Data FISes)
// of 3 blocks; 2. a PIO data phase of 5 blocks with a byte count limit of 4096 (PIO Setups of
// 4096, 4096 and 2048 bytes, I = 1); a D2H Register FIS (status 0x50, count 03h) ends each.
// Checks (model): memory (the media at block * 4), the command packet the drive received,
// PRDBC, PxIS (PSS, DHRS), PxTFD, PIO Setup and D2H in the FIS region.
// Configuration: both; seed: data.
localparam bit [31:0] ATAPI_SIG = 32'hEB14_0101;
localparam int unsigned ATAPI_PXCMD_ATAPI = 24;

task automatic atapi_case(bit dma, int unsigned blba, int unsigned blocks, int unsigned limit,
                          int unsigned salt);
  fa_tb_qcmd c;
  fa_tb_qcmd q [$];
  sw_alloc_reset(0);
  c = sw_q_new_atapi(0, 3, dma, blba, blocks, 2048, limit);
  sw_q_layout(c, '{3000, 0}, int'(salt));
  q.push_back(c);
  sw_q_run(0, q, sw_q_timeout(q));
  for (int unsigned k = 0; k < 12; k++) begin
    void'(sb.cmp_int(
        $sformatf(
            "ATAPI packet byte %0d at the drive", k
        ),
        c.acmd[k],
        fa_tb_top.g_dev[0].u_drive.atapi_last_cdb[k]
    ));
  end
  sb_check();
endtask

task automatic test_atapi();
  bit [31:0] v;
  fa_tb_top.set_watchdog(1_500_000);
  fa_tb_top.knob_signature[0] = ATAPI_SIG;
  fa_tb_top.knob_seq[0]++;
  model.set_drive_signature(0, ATAPI_SIG, 1'b0);
  wait_cycles(2);
  sw_q_bring_up();
  port_rd(0, FA_PREG_SIG, v);
  void'(sb.cmp_reg("PxSIG of the ATAPI device", ATAPI_SIG, v));
  port_wr(0, FA_PREG_CMD,
          (32'(1) << SW_PXCMD_FRE) | (32'(1) << SW_PXCMD_ST) | (32'(1) << ATAPI_PXCMD_ATAPI));
  port_rd(0, FA_PREG_CMD, v);
  void'(sb.cmp_int("PxCMD.ATAPI", 1, v[ATAPI_PXCMD_ATAPI]));
  atapi_case(1'b1, 1000, 3, 0, 1);
  atapi_case(1'b0, 1100, 5, 4096, 2);
endtask
`FA_TB_TEST(atapi)
