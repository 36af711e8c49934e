// Test ncq_tput: the eight-port read throughput target of doc/testplan.rst with queued commands
// (storage-server rows; boot-drive reports only), 200-cycle memory latency. Every port at once
// runs NQT_CMDS READ FPDMA QUEUED commands of one 8 KB Data FIS each (one 8 KB PRD entry per
// command), all issued in one PxSACT/PxCI pair; the drive serves them in arrival order, one
// DMA Setup per command. Measured as row read_tput measures it: per port the payload bytes of
// the measured Data FISes (all but the first) over the core cycles from their first to their
// last payload dword at the PHY receive pins, against the drive's own rate over the same
// dwords less the slots it spent answering the host's HOLDp. The pins and the drive's records
// must agree, the windows of all ports must overlap. Target: >= 95% on every port. Every
// command is checked against the model.
localparam int unsigned NQT_FIS_BYTES = 8192;
localparam int unsigned NQT_WARMUP = 1;
localparam int unsigned NQT_TARGET_PCT = 95;

real nqt_ratio[NP];
longint unsigned nqt_first[NP];
longint unsigned nqt_last[NP];

task automatic nqt_port(int unsigned p, int unsigned ncmd);
  fa_tb_qcmd c;
  fa_tb_qcmd q [$];
  sw_alloc_reset(p);
  for (int unsigned s = 0; s < ncmd; s++) begin
    c = sw_q_new(p, s, FA_TB_Q_NCQ, 1'b0, 64'(8192 + 2048 * p + 16 * s), NQT_FIS_BYTES / 512);
    sw_add_prd(c, NQT_FIS_BYTES, 0, 1'b0, 1'b0);
    q.push_back(c);
  end
  sw_q_run(p, q, sw_q_timeout(q));
endtask

function automatic bit nqt_measure(int unsigned p, int unsigned first_frame, int unsigned count);
  int unsigned fr[$];
  int unsigned f0;
  int unsigned fl;
  longint unsigned bytes;
  longint unsigned win_cyc;
  longint unsigned win_slot;
  longint unsigned drv_slot;
  longint unsigned held;
  real cyc_per_slot;
  real meas;
  real ref_rate;
  for (int unsigned i = first_frame; i < fa_tb_top.rx_frame_q[p].size(); i++) begin
    if (fa_tb_top.rx_frame_q[p][i].fis_type == fa_drive_pkg::FIS_DATA) fr.push_back(i);
  end
  if (fr.size() != count || fa_tb_top.link_h[p].data_tx_log.size() != count) begin
    fail($sformatf(
         "port %0d: %0d Data FISes at the pins and %0d in the drive's log, expected %0d",
         p,
         fr.size(),
         fa_tb_top.link_h[p].data_tx_log.size(),
         count
         ));
    return 1'b0;
  end
  bytes = 0;
  held  = 0;
  for (int unsigned k = 0; k < count; k++) begin
    if (fa_tb_top.rx_frame_q[p][fr[k]].aborted ||
        fa_tb_top.link_h[p].data_tx_log[k].status != FR_OK ||
        fa_tb_top.rx_frame_q[p][fr[k]].payload_dw != NQT_FIS_BYTES / 4 ||
        fa_tb_top.rx_frame_q[p][fr[k]].holda_in != fa_tb_top.link_h[p].data_tx_log[k].held_in) begin
      fail($sformatf("port %0d Data FIS %0d: pins and drive disagree", p, k));
      return 1'b0;
    end
    if (k < NQT_WARMUP) continue;
    bytes += 4 * longint'(fa_tb_top.rx_frame_q[p][fr[k]].payload_dw);
    held += fa_tb_top.link_h[p].data_tx_log[k].held_in;
    if (k > NQT_WARMUP) held += fa_tb_top.link_h[p].data_tx_log[k].held_pre;
  end
  f0 = fr[NQT_WARMUP];
  fl = fr[count-1];
  win_cyc = fa_tb_top.rx_frame_q[p][fl].last_cyc - fa_tb_top.rx_frame_q[p][f0].first_cyc;
  win_slot = fa_tb_top.rx_frame_q[p][fl].last_slot - fa_tb_top.rx_frame_q[p][f0].first_slot;
  drv_slot = fa_tb_top.link_h[p].data_tx_log[count-1].last_slot -
      fa_tb_top.link_h[p].data_tx_log[NQT_WARMUP].first_slot;
  if (win_slot != drv_slot || win_cyc == 0 || held >= drv_slot) begin
    fail($sformatf(
         "port %0d: window of %0d slots at the pins, %0d at the drive, %0d held",
         p,
         win_slot,
         drv_slot,
         held
         ));
    return 1'b0;
  end
  nqt_first[p] = fa_tb_top.rx_frame_q[p][f0].first_cyc;
  nqt_last[p] = fa_tb_top.rx_frame_q[p][fl].last_cyc;
  cyc_per_slot = real'(win_cyc) / real'(win_slot);
  meas = real'(bytes) / real'(win_cyc);
  ref_rate = real'(bytes) / (real'(drv_slot - held) * cyc_per_slot);
  nqt_ratio[p] = 100.0 * meas / ref_rate;
  $display(
      "ncq_tput: port %0d reaches %.1f%% of link payload (target %0d%%), %0d bytes in %0d cycles",
      p, nqt_ratio[p], NQT_TARGET_PCT, bytes, win_cyc);
  return 1'b1;
endfunction

task automatic test_ncq_tput();
  int unsigned first_frame[NP];
  int unsigned ncmd;
  longint unsigned ov_lo;
  longint unsigned ov_hi;
  longint unsigned shortest;
  bit enforce;
  string why;
  ncmd = NS;
  if (!$value$plusargs("ncq_cmds=%d", ncmd)) ncmd = NS;
  fa_tb_top.set_watchdog(600_000);
  enforce = !IS_BOOT_DRIVE;
  sw_q_bring_up();
  fa_tb_top.u_mem.set_latency(200, 200);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  fa_tb_top.u_mem.set_reorder(1'b0, 1'b0, 1'b0);
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.knob_data_fis_bytes[p] = NQT_FIS_BYTES;
    fa_tb_top.knob_rx_hold_every[p]  = 0;
    fa_tb_top.knob_tx_hold_every[p]  = 0;
    sw_apply_knobs(p);
    fa_tb_top.link_h[p].data_tx_log.delete();
    fa_tb_top.link_h[p].data_tx_log_en = 1'b1;
    first_frame[p] = fa_tb_top.rx_frame_q[p].size();
  end
  for (int unsigned p = 0; p < NP; p++) begin
    automatic int unsigned pp = p;
    fork
      nqt_port(pp, ncmd);
    join_none
  end
  wait fork;
  sb_check();
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.link_h[p].data_tx_log_en = 1'b0;
    if (!nqt_measure(p, first_frame[p], ncmd)) return;
  end
  ov_lo = nqt_first[0];
  ov_hi = nqt_last[0];
  shortest = nqt_last[0] - nqt_first[0];
  for (int unsigned p = 1; p < NP; p++) begin
    if (nqt_first[p] > ov_lo) ov_lo = nqt_first[p];
    if (nqt_last[p] < ov_hi) ov_hi = nqt_last[p];
    if (nqt_last[p] - nqt_first[p] < shortest) shortest = nqt_last[p] - nqt_first[p];
  end
  if (ov_hi <= ov_lo || 4 * (ov_hi - ov_lo) < 3 * shortest) begin
    fail($sformatf(
         "the measured windows of the ports overlap for %0d cycles only (shortest %0d)",
         (ov_hi > ov_lo) ? ov_hi - ov_lo : 0,
         shortest
         ));
    return;
  end
  why = "";
  for (int unsigned p = 0; p < NP; p++) begin
    if (nqt_ratio[p] < real'(NQT_TARGET_PCT) && why == "") begin
      why = $sformatf(
          "ncq_tput: port %0d reaches %.1f%% of link payload (target %0d%%)",
          p,
          nqt_ratio[p],
          NQT_TARGET_PCT
      );
    end
  end
  if (why != "" && enforce) begin
    fail(why);
    return;
  end
endtask
`FA_TB_TEST(ncq_tput)
