// Exchange between the drive model of one port and the queued-command software layer of the
// top-level testbench (dv/tb/fa_sw_ncq.svh), one instance per port in fa_tb_tests (checking
// and stimulus only): every core cycle it applies the drive knobs the layer set (when their
// sequence number changed), mirrors the collision holds both ways, and moves the drive's
// records into the layer's queues, commands before FISes (a command always reaches the drive
// before the FIS that releases it): commands received, non-data FISes the host answered with
// R_OKp, completions, SDB SActive fields, DMA Setup rounds.
`define FA_DRV fa_tb_top.g_dev[PORT].u_drive
`define FA_TST fa_tb_top.u_tests
module fa_tb_drv_link
  import fa_tb_model_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    // Core clock of the testbench
    input logic clk
);

  // Behavioural: the process updates its state in program order at the clock edge.
  /* verilator lint_off BLKSEQ */

  int unsigned seen = 0;
  always @(posedge clk) begin
    if (`FA_TST.sw_q_knob_seq[PORT] != seen) begin
      seen = `FA_TST.sw_q_knob_seq[PORT];
      `FA_DRV.ncq_order = `FA_TST.sw_q_knobs[PORT].order;
      `FA_DRV.ncq_round_bytes = `FA_TST.sw_q_knobs[PORT].round_bytes;
      `FA_DRV.ncq_round_rand = `FA_TST.sw_q_knobs[PORT].round_rand;
      `FA_DRV.ncq_auto_activate = `FA_TST.sw_q_knobs[PORT].auto_act;
      `FA_DRV.ncq_sdb_batch = `FA_TST.sw_q_knobs[PORT].sdb_batch;
      `FA_DRV.ncq_release_irq = `FA_TST.sw_q_knobs[PORT].release_irq;
      `FA_DRV.ncq_sdb_irq = `FA_TST.sw_q_knobs[PORT].sdb_irq;
      `FA_DRV.ncq_dsetup_irq = `FA_TST.sw_q_knobs[PORT].dsetup_irq;
      `FA_DRV.ncq_gather = `FA_TST.sw_q_knobs[PORT].gather;
      `FA_DRV.ncq_max_tags = `FA_TST.sw_q_knobs[PORT].max_tags;
      `FA_DRV.nonq_reject_err = `FA_TST.sw_q_knobs[PORT].nonq_reject_err;
      `FA_DRV.ncq_sdb_notify_next = `FA_TST.sw_q_knobs[PORT].notify_next;
      `FA_DRV.ncq_fail_tags = `FA_TST.sw_q_knobs[PORT].fail_tags;
      `FA_DRV.err_status = `FA_TST.sw_q_knobs[PORT].err_status;
      `FA_DRV.err_error = `FA_TST.sw_q_knobs[PORT].err_error;
      `FA_DRV.multi_sectors = `FA_TST.sw_q_knobs[PORT].multi_sectors;
      `FA_DRV.atapi_block_bytes = `FA_TST.sw_q_knobs[PORT].atapi_block;
    end
    `FA_DRV.ncq_sdb_hold = `FA_TST.sw_q_sdb_hold[PORT];
    `FA_TST.sw_q_sdb_waiting[PORT] = `FA_DRV.ncq_sdb_waiting;
    `FA_DRV.ncq_rel_hold = `FA_TST.sw_q_rel_hold[PORT];
    `FA_TST.sw_q_rel_waiting[PORT] = `FA_DRV.ncq_rel_waiting;
    `FA_TST.sw_q_nonq_rejects[PORT] = `FA_DRV.nonq_rejects;
    // Commands first: a command always reaches the drive before the FIS that releases it.
    while (`FA_DRV.rx_cmd_log.size() > 0) begin
      int unsigned t;
      t = `FA_DRV.rx_cmd_log.pop_front();
      `FA_TST.sw_q_cmds[PORT].push_back(t);
      `FA_TST.sw_q_rx_order[PORT].push_back(t);
    end
    while (`FA_DRV.tx_fis_log.size() > 0) begin
      `FA_TST.sw_q_fis[PORT].push_back(`FA_DRV.tx_fis_log.pop_front());
    end
    while (`FA_DRV.ncq_done_log.size() > 0) begin
      `FA_TST.sw_q_done_order[PORT].push_back(`FA_DRV.ncq_done_log.pop_front());
    end
    while (`FA_DRV.sdb_log.size() > 0) begin
      `FA_TST.sw_q_sdbs[PORT].push_back(`FA_DRV.sdb_log.pop_front());
    end
    while (`FA_DRV.dsetup_log.size() > 0) begin
      fa_tb_dsetup_t r;
      r.tag = `FA_DRV.dsetup_log[0].tag;
      r.offset = `FA_DRV.dsetup_log[0].offset;
      r.count = `FA_DRV.dsetup_log[0].count;
      r.write = `FA_DRV.dsetup_log[0].write;
      r.auto_act = `FA_DRV.dsetup_log[0].auto_act;
      void'(`FA_DRV.dsetup_log.pop_front());
      `FA_TST.sw_q_dsetups[PORT].push_back(r);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
`undef FA_TST
`undef FA_DRV
