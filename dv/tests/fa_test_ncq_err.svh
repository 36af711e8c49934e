// Test ncq_err: an NCQ error and the full software recovery on port 0 (Serial ATA AHCI 1.3.1,
// sections 6.2.2.1 and 9.3; Serial ATA 3.x, FPDMA QUEUED error handling and the Queued Error
// Log; doc/xport.rst, "NCQ error and what software must do").
// Six queued reads in slots 0..5 (the drive serves them in arrival order, one SDB each); the
// command of slot 2 fails: the drive sends an SDB with ERR (status 0x41, error 0x40 UNC) and
// aborts slots 3..5. Checks (model): PxIS.TFES, PxTFD = 0x4041, SDBFIS, PxSACT keeps 2..5,
// PxCI 0 (all released), CR 1, the interrupt; slots 0 and 1 complete with their data; the
// buffers of 2..5 untouched. A queued command issued then (slot 6) is not sent to the drive.
// Recovery: PxSACT read, ST cleared, CR 0 (PxCI and PxSACT read 0), PxSERR and PxIS cleared,
// no CLO (BSY = DRQ = 0), ST set, READ LOG EXT page 10h in slot 7: the page names tag 2 with
// the failing status, error, LBA and count (checked byte for byte against an independently
// built page, and PxIS.PSS, PxTFD, the PIO Setup at 0x20 by the model). The aborted
// commands and slot 6 are then reissued and complete.
// Configuration: both; seed: data.
localparam int unsigned NCQ_ERR_BLOCK_WAIT = 8_000;
localparam bit [7:0] NCQ_ERR_STATUS = 8'h41;
localparam bit [7:0] NCQ_ERR_ERROR = 8'h40;

task automatic test_ncq_err();
  fa_tb_qcmd c[8];
  fa_tb_qcmd q[$];
  fa_tb_qcmd lc;
  bit [31:0] outstanding;
  bit [31:0] v;
  bit [7:0] page[$];
  bit [7:0] pg[$];
  bit [7:0] none[$];
  int unsigned cmds0;
  fa_tb_top.set_watchdog(2_000_000);
  sw_q_bring_up();
  sw_q_knobs[0].gather = 300;
  sw_q_knobs[0].fail_tags = 32'(1) << 2;
  sw_q_knobs[0].err_status = NCQ_ERR_STATUS;
  sw_q_knobs[0].err_error = NCQ_ERR_ERROR;
  sw_q_apply(0);
  sw_alloc_reset(0);
  for (int unsigned s = 0; s < 6; s++) begin
    c[s] = sw_q_new(0, s, FA_TB_Q_NCQ, 1'b0, 64'(50_000 + 16 * s), 2 + s);
    sw_q_layout(c[s], '{1000, 0}, int'(s));
    q.push_back(c[s]);
  end
  sw_q_clear_records(0);
  sw_q_issue(0, q);
  ei_wait_is_all(0, 32'(1) << FA_TB_PXIS_TFES, sw_q_timeout(q));
  wait_cycles(EI_SETTLE);
  sw_q_sync(0);
  sw_q_expect(sw_q_rx_order[0].size() == 6, "all six commands reached the drive");
  for (int unsigned s = 0; s < 2; s++) sw_q_check_cmd(c[s], none);
  sw_q_check_port(0, "after the NCQ error", 1'b0);
  void'(sb.cmp_reg("PxSACT after the NCQ error", 32'h3C, model.exp_sact[0]));
  port_rd(0, FA_PREG_CMD, v);
  void'(sb.cmp_int("PxCMD.CR after the NCQ error", 1, v[FA_PXCMD_CR]));
  for (int unsigned s = 2; s < 6; s++) begin
    foreach (c[s].prds[i]) begin
      sw_check_bytes($sformatf("slot %0d PRD %0d after the NCQ error", s, i),
                     c[s].prds[i].addr - SW_GUARD, c[s].prds[i].bytes + 2 * SW_GUARD);
    end
  end
  sb_check();
  // No command while the error stands.
  c[6] = sw_q_new(0, 6, FA_TB_Q_NCQ, 1'b1, 64'(50_200), 3);
  sw_q_layout(c[6], '{0}, 6);
  q.delete();
  q.push_back(c[6]);
  cmds0 = fa_tb_top.drv_cmd_count[0];
  sw_q_issue(0, q);
  wait_cycles(NCQ_ERR_BLOCK_WAIT);
  void'(sb.cmp_int(
      "commands sent to the drive while the NCQ error stands", 0, fa_tb_top.drv_cmd_count[0] - cmds0
  ));
  sw_q_check_port(0, "with a command held by the NCQ error", 1'b0);
  // Recovery and the error log.
  sw_q_recover(0, 7, outstanding, lc, page);
  void'(sb.cmp_reg("PxSACT read by the recovery", 32'h7C, outstanding));
  sw_q_expect_log(2, NCQ_ERR_STATUS, NCQ_ERR_ERROR, c[2].lba, c[2].sectors, 1'b0, pg);
  void'(sb.cmp_bytes("NCQ command error log page", lc.prds[0].addr, pg, page));
  sw_q_check_cmd(lc, pg);
  sw_q_check_port(0, "after READ LOG EXT");
  // Reissue.
  sw_q_knobs[0].fail_tags = '0;
  sw_q_apply(0);
  q.delete();
  for (int unsigned s = 2; s < 7; s++) begin
    fa_tb_qcmd r;
    r = sw_q_new(0, s, FA_TB_Q_NCQ, c[s].is_write, c[s].lba, c[s].sectors);
    sw_q_layout(r, '{1000, 0}, int'(s + 10));
    q.push_back(r);
  end
  sw_q_run(0, q, sw_q_timeout(q));
  sb_check();
endtask
`FA_TB_TEST(ncq_err)
