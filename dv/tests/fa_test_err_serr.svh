// Test err_serr: PxSERR bits that no other row sets, each by its event (doc/err.rst, "PxSERR
// bits and the events that set them"; AHCI 1.3.1, section 3.3.12), on the last port with
// PxCMD.ST = 1; PxSERR is compared exactly after each event, PxIS as stated.
// 1. ERR.M: phy_ready falls for 300 link cycles and comes back without a COMRESET: PxSERR =
//    DIAG.N | ERR.C (the loss) | ERR.M (the recovery), PxIS = PRCS; the port halts (a new
//    command is held); recovery ST = 0 / clear / ST = 1 and a WRITE/READ pair.
// 2. ERR.P and DIAG.T: the drive sends a Data FIS (0x46, 8 dwords) to the idle port, a FIS out
//    of place: PxSERR = ERR.P | DIAG.T, PxIS = IFS (fatal: a new command is held); recovery.
// 3. DIAG.S: the drive sends EOFp outside a frame (a link sequence error): PxSERR = DIAG.S,
//    PxIS = 0, the port goes on: a WRITE/READ pair completes.
// Configuration: both; seed: any.
localparam int unsigned SERR_ERR_M = 1;
localparam int unsigned SERR_ERR_C = 9;
localparam int unsigned SERR_ERR_P = 10;
localparam int unsigned SERR_DIAG_S = 23;
localparam int unsigned SERR_DIAG_T = 24;
localparam int unsigned SERR_PXIS_IFS = 27;

task automatic serr_expect(int unsigned p, bit [31:0] serr, bit [31:0] is_bits, string what);
  bit [31:0] v;
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR %s", p, what), serr, v));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS %s", p, what), is_bits, v));
  sb_check();
endtask

task automatic test_err_serr();
  int unsigned   p;
  fa_drive_frame f;
  fa_tb_top.set_watchdog(2_000_000);
  p = NP - 1;
  sw_bring_up_all(1'b0);
  // 1.
  `FA_OOB_PHY.drop_phy_ready(300);
  ei_wait_is_all(p, 32'(1) << FA_TB_PXIS_PRCS, 20_000);
  oob_wait_det(p, 4'h3, 50_000, "after phy_ready came back");
  wait_cycles(2_000);
  serr_expect(p, (32'(1) << FA_TB_SERR_DIAG_N) | (32'(1) << SERR_ERR_C) | (32'(1) << SERR_ERR_M),
              32'(1) << FA_TB_PXIS_PRCS, "after a PhyRdy drop and recovery");
  ei_expect_blocked(p, 1);
  oob_restart(p, 2, 64'(93_000));
  // 2.
  f = new();
  f.dw.push_back({24'h0, FA_TB_FIS_DATA});
  for (int unsigned i = 1; i < 8; i++) f.dw.push_back(32'hDA7A_0000 | 32'(i));
  fa_tb_top.link_h[p].send(f);
  ei_wait_is_all(p, 32'(1) << SERR_PXIS_IFS, 20_000);
  wait_cycles(EI_SETTLE);
  serr_expect(p, (32'(1) << SERR_ERR_P) | (32'(1) << SERR_DIAG_T), 32'(1) << SERR_PXIS_IFS,
              "after a Data FIS out of place");
  ei_expect_blocked(p, 3);
  oob_restart(p, 4, 64'(93_100));
  // 3.
  fa_tb_top.link_h[p].stray_eof_next = 1;
  wait_cycles(3_000);
  serr_expect(p, 32'(1) << SERR_DIAG_S, 32'h0, "after EOFp outside a frame");
  port_wr(p, FA_PREG_SERR, 32'hffff_ffff);
  sw_write_read_check(p, 5, 64'(93_200), 8);
endtask
`FA_TB_TEST(err_serr)
