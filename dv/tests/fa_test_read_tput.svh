// Test read_tput: the eight-port read throughput target of doc/testplan.rst at a fixed
// 200-cycle memory latency (storage-server rows; boot-drive reports only). Every port at once
// runs one READ DMA EXT of RTP_FIS_COUNT Data FISes of 8 KB (one PRD entry per 8 KB); the
// first Data FIS of each port is the warm-up, the others are measured. Per port:
//   measured   payload bytes of the measured Data FISes divided by the core cycles from their
//              first to their last payload dword at the PHY receive pins (fa_tb_top.rx_frame_q);
//   reference  link payload: the rate the same drive reaches with an ideal host, one that
//              answers X_RDYp with R_RDYp and WTRMp with R_OK at the link's fixed turnaround
//              and never sends HOLDp: the same payload over the drive's own slot span of those
//              dwords less every slot the host made it wait (its link counters,
//              link.data_tx_log): HOLDAp slots, X_RDYp slots and WTRMp slots beyond the fixed
//              turnaround (rtp_ideal_turn()), at the slot period seen at the pins.
//   raw        the measured rate over the raw Gen3 payload rate, 4 bytes per slot (reported).
// Target: measured >= 95% of the reference on every port. The drive's records are checked
// against the pins (payload dwords, slot span, HOLDAp slots), the measured windows of all
// ports must overlap, and every command is checked against the model (buffers and guards,
// FIS region, PRDBC, PxCI, PxIS, interrupt).
localparam int unsigned RTP_FIS_BYTES = 8192;
localparam int unsigned RTP_WARMUP_FIS = 1;
localparam int unsigned RTP_MEAS_FIS = 6;
localparam int unsigned RTP_FIS_COUNT = RTP_WARMUP_FIS + RTP_MEAS_FIS;
localparam int unsigned RTP_TARGET_PCT = 95;

// The link's fixed turnaround in slots: the X_RDYp (or WTRMp) slots the drive sends before it
// sees the answer of a host that answers in the slot after the primitive reaches its pins.
// Each direction of the PHY model delays a dword by link_delay slots of its queue plus the
// slot it is taken in and the slot it is presented in; the drive's own answer comes in the
// slot it receives the primitive.
function automatic int unsigned rtp_ideal_turn();
  return 2 * (fa_tb_top.g_dev[0].u_phy.link_delay + 2) + 1;
endfunction

// Ideal-host reference of port p over its Data FISes k0..k1 (indices into the drive's
// data_tx_log, which the caller cleared and enabled when it recorded first_frame, so that
// they match the pin records of its Data FISes from first_frame on): payload bytes of k0..k1,
// the drive's slot span from the first payload dword of k0 to the last of k1, the slots the
// host made it wait inside that span, and the core cycles per slot at the pins. Returns 0
// (after fail()) when the records disagree.
function automatic bit rtp_ideal(int unsigned p, int unsigned first_frame, int unsigned k0,
                                 int unsigned k1, output longint unsigned bytes,
                                 output longint unsigned span, output longint unsigned waited,
                                 output real cyc_per_slot, output longint unsigned win_cyc);
  int unsigned fr[$];
  int unsigned turn;
  fa_drive_link lk;
  lk   = fa_tb_top.link_h[p];
  turn = rtp_ideal_turn();
  for (int unsigned i = first_frame; i < fa_tb_top.rx_frame_q[p].size(); i++) begin
    if (fa_tb_top.rx_frame_q[p][i].fis_type == fa_drive_pkg::FIS_DATA) fr.push_back(i);
  end
  if (k1 < k0 || k1 >= fr.size() || k1 >= lk.data_tx_log.size()) begin
    fail($sformatf(
         "port %0d: Data FISes %0d..%0d asked, %0d at the pins, %0d in the log",
         p,
         k0,
         k1,
         fr.size(),
         lk.data_tx_log.size()
         ));
    return 1'b0;
  end
  bytes  = 0;
  waited = 0;
  for (int unsigned k = k0; k <= k1; k++) begin
    if (fa_tb_top.rx_frame_q[p][fr[k]].payload_dw != lk.data_tx_log[k].payload_dw ||
        fa_tb_top.rx_frame_q[p][fr[k]].last_slot - fa_tb_top.rx_frame_q[p][fr[k]].first_slot !=
        lk.data_tx_log[k].last_slot - lk.data_tx_log[k].first_slot) begin
      fail($sformatf("port %0d Data FIS %0d: pins and drive disagree", p, k));
      return 1'b0;
    end
    bytes += 4 * longint'(lk.data_tx_log[k].payload_dw);
    waited += lk.data_tx_log[k].held_in;
    // Waits before the first payload dword lie inside the span for all but the first FIS,
    // the wait for the frame status for all but the last.
    if (k > k0) begin
      waited += lk.data_tx_log[k].held_pre;
      if (lk.data_tx_log[k].rdy_wait > turn) waited += lk.data_tx_log[k].rdy_wait - turn;
    end
    if (k < k1 && lk.data_tx_log[k].wtrm_wait > turn) waited += lk.data_tx_log[k].wtrm_wait - turn;
  end
  span = lk.data_tx_log[k1].last_slot - lk.data_tx_log[k0].first_slot;
  win_cyc = fa_tb_top.rx_frame_q[p][fr[k1]].last_cyc - fa_tb_top.rx_frame_q[p][fr[k0]].first_cyc;
  if (span == 0 || waited >= span || win_cyc == 0 ||
      fa_tb_top.rx_frame_q[p][fr[k1]].last_slot -
      fa_tb_top.rx_frame_q[p][fr[k0]].first_slot != span) begin
    fail($sformatf("port %0d: span of %0d slots, %0d waited, %0d cycles", p, span, waited, win_cyc
         ));
    return 1'b0;
  end
  cyc_per_slot = real'(win_cyc) / real'(span);
  return 1'b1;
endfunction

// Per-port results, filled by rtp_measure.
real rtp_ratio[NP];
longint unsigned rtp_first[NP];
longint unsigned rtp_last[NP];

task automatic rtp_port(int unsigned p);
  fa_tb_cmd c;
  fa_tb_cmd q [$];
  sw_alloc_reset(p);
  c = sw_new_cmd(
      p,
      0,
      FA_TB_ATA_READ_DMA_EXT,
      64'(4096 + 1024 * p),
      RTP_FIS_COUNT * RTP_FIS_BYTES / FA_TB_SECTOR_BYTES
  );
  for (int unsigned k = 0; k < RTP_FIS_COUNT; k++) sw_add_prd(c, RTP_FIS_BYTES, 0, 1'b0, 1'b0);
  q.push_back(c);
  sw_run_batch(p, q, 1'b0, sw_cmd_timeout(c.xfer_bytes));
endtask

// Figures of port p from the frames recorded at its pins since first_frame and its drive's
// Data FIS records; returns 0 (after fail()) when the records are not as expected.
function automatic bit rtp_measure(int unsigned p, int unsigned first_frame, bit enforce);
  int unsigned fr[$];
  int unsigned n;
  int unsigned f0;
  int unsigned fl;
  longint unsigned bytes;
  longint unsigned win_cyc;
  longint unsigned win_slot;
  longint unsigned drv_slot;
  longint unsigned held;
  longint unsigned holda_pins;
  longint unsigned rdy;
  longint unsigned wtrm;
  real cyc_per_slot;
  real meas;
  real ref_rate;
  real raw_pct;
  longint unsigned ideal_bytes;
  longint unsigned ideal_span;
  longint unsigned ideal_wait;
  longint unsigned ideal_cyc;
  for (int unsigned i = first_frame; i < fa_tb_top.rx_frame_q[p].size(); i++) begin
    if (fa_tb_top.rx_frame_q[p][i].fis_type == fa_drive_pkg::FIS_DATA) fr.push_back(i);
  end
  n = fa_tb_top.link_h[p].data_tx_log.size();
  if (fr.size() != RTP_FIS_COUNT || n != RTP_FIS_COUNT) begin
    fail($sformatf(
         "port %0d: %0d Data FISes at the pins and %0d in the drive's log, expected %0d",
         p,
         fr.size(),
         n,
         RTP_FIS_COUNT
         ));
    return 1'b0;
  end
  bytes = 0;
  holda_pins = 0;
  held = 0;
  rdy = 0;
  wtrm = 0;
  for (int unsigned k = 0; k < RTP_FIS_COUNT; k++) begin
    if (fa_tb_top.rx_frame_q[p][fr[k]].aborted ||
        fa_tb_top.link_h[p].data_tx_log[k].status != FR_OK ||
        fa_tb_top.rx_frame_q[p][fr[k]].payload_dw != RTP_FIS_BYTES / 4 ||
        fa_tb_top.link_h[p].data_tx_log[k].payload_dw != RTP_FIS_BYTES / 4) begin
      fail($sformatf(
           "port %0d Data FIS %0d: %0d payload dwords at the pins, %0d sent, status %s",
           p,
           k,
           fa_tb_top.rx_frame_q[p][fr[k]].payload_dw,
           fa_tb_top.link_h[p].data_tx_log[k].payload_dw,
           fa_tb_top.link_h[p].data_tx_log[k].status.name()
           ));
      return 1'b0;
    end
    // The pins see the drive's stream a fixed number of slots later.
    if (fa_tb_top.rx_frame_q[p][fr[k]].holda_in != fa_tb_top.link_h[p].data_tx_log[k].held_in ||
        fa_tb_top.rx_frame_q[p][fr[k]].last_slot - fa_tb_top.rx_frame_q[p][fr[k]].first_slot !=
        fa_tb_top.link_h[p].data_tx_log[k].last_slot -
        fa_tb_top.link_h[p].data_tx_log[k].first_slot) begin
      fail($sformatf(
           "port %0d Data FIS %0d: pins and drive disagree (HOLDAp %0d / %0d)",
           p,
           k,
           fa_tb_top.rx_frame_q[p][fr[k]].holda_in,
           fa_tb_top.link_h[p].data_tx_log[k].held_in
           ));
      return 1'b0;
    end
    if (k < RTP_WARMUP_FIS) continue;
    bytes += 4 * longint'(fa_tb_top.rx_frame_q[p][fr[k]].payload_dw);
    holda_pins += fa_tb_top.rx_frame_q[p][fr[k]].holda_in;
    held += fa_tb_top.link_h[p].data_tx_log[k].held_in;
    // Slots held before the first payload dword lie inside the window for all but the first.
    if (k > RTP_WARMUP_FIS) held += fa_tb_top.link_h[p].data_tx_log[k].held_pre;
    if (k > RTP_WARMUP_FIS) rdy += fa_tb_top.link_h[p].data_tx_log[k].rdy_wait;
    wtrm += (k < RTP_FIS_COUNT - 1) ? fa_tb_top.link_h[p].data_tx_log[k].wtrm_wait : 0;
  end
  f0 = fr[RTP_WARMUP_FIS];
  fl = fr[RTP_FIS_COUNT-1];
  win_cyc = fa_tb_top.rx_frame_q[p][fl].last_cyc - fa_tb_top.rx_frame_q[p][f0].first_cyc;
  win_slot = fa_tb_top.rx_frame_q[p][fl].last_slot - fa_tb_top.rx_frame_q[p][f0].first_slot;
  drv_slot = fa_tb_top.link_h[p].data_tx_log[RTP_FIS_COUNT-1].last_slot -
      fa_tb_top.link_h[p].data_tx_log[RTP_WARMUP_FIS].first_slot;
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
  rtp_first[p] = fa_tb_top.rx_frame_q[p][f0].first_cyc;
  rtp_last[p]  = fa_tb_top.rx_frame_q[p][fl].last_cyc;
  if (!rtp_ideal(
          p,
          first_frame,
          RTP_WARMUP_FIS,
          RTP_FIS_COUNT - 1,
          ideal_bytes,
          ideal_span,
          ideal_wait,
          cyc_per_slot,
          ideal_cyc
      )) begin
    return 1'b0;
  end
  if (ideal_bytes != bytes || ideal_span != drv_slot || ideal_cyc != win_cyc) begin
    fail($sformatf("port %0d: the reference window differs from the measured one", p));
    return 1'b0;
  end
  meas = real'(bytes) / real'(win_cyc);
  ref_rate = real'(bytes) / (real'(drv_slot - ideal_wait) * cyc_per_slot);
  rtp_ratio[p] = 100.0 * meas / ref_rate;
  raw_pct = 100.0 * meas / (4.0 / cyc_per_slot);
  $display($sformatf(
               {"read_tput: port %0d reaches %.1f%% of link payload (target %0d%%), %.1f%% of the ",
                "raw Gen3 payload rate"}, p, rtp_ratio[p], RTP_TARGET_PCT, raw_pct));
  $display($sformatf(
               {"[read_tput] port %0d: %0d bytes in %0d core cycles (%.3f B/cycle, %.0f MB/s); ",
                "ideal host %.3f B/cycle; window %0d slots, %0d made to wait by the host (HOLDAp ",
                "%0d, at the pins %0d; X_RDYp %0d and WTRMp %0d slots in all, fixed turnaround ",
                "%0d slots per frame)"}, p, bytes, win_cyc, meas, meas * 500.0, ref_rate, win_slot,
                 ideal_wait, held, holda_pins, rdy, wtrm, rtp_ideal_turn()));
  return 1'b1;
endfunction

task automatic test_read_tput();
  int unsigned first_frame[NP];
  longint unsigned ov_lo;
  longint unsigned ov_hi;
  longint unsigned shortest;
  bit enforce;
  bit [31:0] v;
  string why;
  fa_tb_top.set_watchdog(400_000);
  enforce = !IS_BOOT_DRIVE;
  sw_bring_up_all(1'b0);
  fa_tb_top.u_mem.set_latency(200, 200);
  fa_tb_top.u_mem.set_ready_pct(100, 100, 100);
  fa_tb_top.u_mem.set_reorder(1'b0, 1'b0, 1'b0);
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.knob_data_fis_bytes[p] = RTP_FIS_BYTES;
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
      rtp_port(pp);
    join_none
  end
  wait fork;
  sb_check();
  for (int unsigned p = 0; p < NP; p++) begin
    fa_tb_top.link_h[p].data_tx_log_en = 1'b0;
    if (!rtp_measure(p, first_frame[p], enforce)) return;
  end
  // The measured windows of all ports overlap for most of the shortest one, so that the
  // figures are those of eight concurrent streams.
  ov_lo = rtp_first[0];
  ov_hi = rtp_last[0];
  shortest = rtp_last[0] - rtp_first[0];
  for (int unsigned p = 1; p < NP; p++) begin
    if (rtp_first[p] > ov_lo) ov_lo = rtp_first[p];
    if (rtp_last[p] < ov_hi) ov_hi = rtp_last[p];
    if (rtp_last[p] - rtp_first[p] < shortest) shortest = rtp_last[p] - rtp_first[p];
  end
  if (ov_hi <= ov_lo || 4 * (ov_hi - ov_lo) < 3 * shortest) begin
    fail($sformatf(
         "the measured windows of the ports overlap for %0d cycles only (shortest %0d)",
         (ov_hi > ov_lo) ? ov_hi - ov_lo : 0,
         shortest
         ));
    return;
  end
  $display("[read_tput] all %0d ports streamed together for %0d core cycles", NP, ov_hi - ov_lo);
  why = "";
  for (int unsigned p = 0; p < NP; p++) begin
    if (rtp_ratio[p] < real'(RTP_TARGET_PCT) && why == "") begin
      why = $sformatf(
          "read_tput: port %0d reaches %.1f%% of link payload (target %0d%%)",
          p,
          rtp_ratio[p],
          RTP_TARGET_PCT
      );
    end
  end
  if (why != "" && enforce) begin
    fail(why);
    return;
  end
  if (!enforce) $display("[read_tput] the target is enforced at storage-server only");
endtask
`FA_TB_TEST(read_tput)
