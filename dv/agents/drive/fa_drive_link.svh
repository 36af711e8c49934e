// Device-side SATA link layer of the drive model, written from the link layer chapter of the
// Serial ATA specification (revision 3.x). step() is called once per dword slot (PHY strobe):
// it takes the dword received from the host and returns the dword the device sends.
//
// Per slot: (1) decode the received dword: ALIGNp pairs are removed (and their spacing checked),
// CONTp turns following data dwords into repeats of the primitive before it, until the next
// primitive other than ALIGNp; (2) advance the state machine on the received primitive, which
// is level-based as in the specification, or store a received payload dword; (3) send: an
// ALIGNp pair every align_period dwords (the state machine does not advance in those slots),
// otherwise the state's dword, with repeated primitives replaced by two copies, CONTp and
// scrambled junk.
// Transmit frames come from tx_q (results in the frame objects); received frames go to rx_q.
// A frame that has started is always ended before the next (no interleaving).
// HOLDp and HOLDAp sent as the frame transmitter are never suppressed by CONTp, since payload
// dwords follow them and a receiver ignores data dwords after CONTp. Included in fa_drive_pkg.
class fa_drive_link;
  typedef enum int {
    EV_NONE,
    EV_PRIM,
    EV_DATA
  } ev_e;

  // Link slots of one Data FIS sent (data_tx_log). Payload dwords are those between the FIS
  // header and the CRC; slots are values of now.
  typedef struct {
    frame_status_e status;
    int unsigned payload_dw;  // payload dwords sent
    int unsigned held_pre;  // HOLDAp slots for the host's HOLDp before the first payload dword
    int unsigned held_in;  // ... between the first and the last payload dword
    int unsigned rdy_wait;  // X_RDYp slots before R_RDYp
    int unsigned wtrm_wait;  // WTRMp slots before the frame status
    longint unsigned first_slot;  // slot of the first payload dword
    longint unsigned last_slot;  // slot of the last payload dword
  } data_tx_rec_t;

  // ---------------------------------------------------------------------------------------------
  // Knobs (public; a test writes them by hierarchical reference or through the model's tasks)
  // ---------------------------------------------------------------------------------------------
  bit cont_tx_en = 1'b1;  // suppress repeated primitives with CONTp and junk
  int unsigned align_period = 256;  // one ALIGNp pair in every window of this many dwords; 0 off
  bit align_check_en = 1'b1;  // check the host's ALIGNp pairs and their spacing
  int unsigned align_check_max = 256;  // most non-ALIGNp dwords allowed between two pairs
  int unsigned host_align_needed = 1;  // host ALIGNp to see before the device sends SYNCp
  int unsigned rx_rdy_delay = 0;  // SYNCp slots before answering X_RDYp with R_RDYp
  int unsigned rok_delay = 0;  // R_IPp slots between EOFp and R_OKp or R_ERRp
  int unsigned idle_min = 1;  // SYNCp slots in idle before the device sends X_RDYp (>= 1)
  int unsigned wtrm_timeout = 200000;  // slots in WTRMp before the device escapes
  int unsigned rx_hold_every = 0;  // receive: HOLDp after every n payload dwords; 0 off
  int unsigned rx_hold_rand = 0;  // receive: chance per payload dword to start HOLDp, per mille
  int unsigned rx_hold_len = 32;  // receive: slots of one HOLDp period
  int unsigned hold_latency_max = 20;  // payload dwords the host may send after our HOLDp
  int unsigned tx_hold_every = 0;  // transmit: HOLDp after every n payload dwords; 0 off
  int unsigned tx_hold_rand = 0;  // transmit: chance per payload dword, per mille
  int unsigned tx_hold_len = 8;  // transmit: slots of one HOLDp period
  int unsigned hold_react_dw = 0;  // payload dwords still sent after the host's HOLDp (<= 20)
  bit fis_check_en = 1'b1;  // check received frames as host-to-device FISes
  bit dmat_honor = 1'b1;  // end a transmitted frame early on DMATp
  int unsigned rx_dmat_after = 0;  // one-shot: DMATp after n payload dwords of a Data FIS
  int unsigned rx_escape_after = 0;  // one-shot: SYNCp escape after n payload dwords received
  int unsigned rerr_next = 0;  // answer R_ERRp to the next n good frames
  int unsigned rerr_rand = 0;  // chance to answer R_ERRp to a good frame, per mille
  bit quiet = 1'b0;  // protocol errors are counted and printed, but not raised with $error
  int unsigned stray_eof_next = 0;  // send EOFp outside a frame in the next n idle slots
  string name = "drive";

  // ---------------------------------------------------------------------------------------------
  // Queues and results
  // ---------------------------------------------------------------------------------------------
  fa_drive_frame tx_q[$];  // frames to send; tx_q[0] is the one in transmission
  fa_drive_frame rx_q[$];  // received frames (all outcomes), consumed by the transport
  fa_drive_frame last_rx;

  // Counters
  longint unsigned now;  // dword slots since construction
  int unsigned err_count;
  int unsigned tx_frames;
  int unsigned tx_ok;
  int unsigned tx_rerr;
  int unsigned tx_sync;
  int unsigned rx_frames;
  int unsigned rx_good;
  int unsigned rx_bad;
  int unsigned rx_aborted;
  int unsigned rx_escaped;
  int unsigned collisions;
  int unsigned host_holds_tx;  // host HOLDp periods while the device transmitted
  int unsigned host_holds_rx;  // host HOLDp periods while the device received
  int unsigned own_holds_tx;
  int unsigned own_holds_rx;
  int unsigned dmat_rx;  // DMATp periods received while transmitting
  int unsigned dmat_tx;
  int unsigned cont_rx;
  int unsigned cont_tx;
  int unsigned align_rx;
  int unsigned align_tx;
  int unsigned link_ups;
  // Data FIS transmit accounting (throughput tests): with data_tx_log_en set, one record per
  // Data FIS frame sent, pushed when the frame ends; tx_held_slots counts every slot in which
  // a Data FIS was held by the host's HOLDp (ALIGNp slots excluded).
  bit data_tx_log_en = 1'b0;
  data_tx_rec_t data_tx_log[$];
  longint unsigned tx_held_slots;
  data_tx_rec_t cur_acct;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  link_state_e state;
  fa_drive_frame cur_tx;
  fa_drive_frame cur_rx;
  bit [31:0] rng;

  // receive decode
  ev_e ev;
  bit [31:0] ev_prim;
  bit [31:0] ev_data;
  bit [31:0] rx_prim;
  bit rx_prim_valid;
  bit rx_cont;
  int unsigned rx_align_run;
  int unsigned rx_align_gap;
  bit rx_align_gap_flagged;
  bit align_check_armed;
  bit align_skip_run;  // the run in progress began before the checks were armed
  longint unsigned rx_align_total;
  longint unsigned align_at_up;

  // transmit path
  bit [31:0] tx_last;
  bit tx_last_valid;
  int unsigned tx_rep;
  bit [15:0] junk_lfsr;
  int unsigned tx_since_align;
  bit align_second;
  bit [15:0] tx_lfsr;
  bit [31:0] tx_crc;
  int unsigned tx_idx;
  int unsigned tx_hold_cnt;
  int unsigned tx_hold_at;
  int unsigned hold_react_cnt;
  bit host_hold_tx;
  int unsigned idle_cnt;
  int unsigned wait_cnt;
  bit prev_dmat;

  // receive path
  bit [15:0] rx_lfsr;
  dw_q_t rx_buf;
  int unsigned rx_data_cnt;
  int unsigned rcv_wait_cnt;
  int unsigned eof_cnt;
  bit rx_good_end;
  bit host_hold_rx;
  int unsigned own_hold_rem;
  bit own_hold_acked;
  int unsigned own_hold_data;
  bit own_hold_flagged;
  bit dmat_active;
  bit overflow_flagged;

  function new(string n = "drive", bit [31:0] seed = 32'h1);
    name = n;
    rng = (seed == 0) ? 32'h1 : seed;
    junk_lfsr = SCR_SEED;
    now = 0;
    err_count = 0;
    tx_frames = 0;
    tx_ok = 0;
    tx_rerr = 0;
    tx_sync = 0;
    rx_frames = 0;
    rx_good = 0;
    rx_bad = 0;
    rx_aborted = 0;
    rx_escaped = 0;
    collisions = 0;
    host_holds_tx = 0;
    host_holds_rx = 0;
    own_holds_tx = 0;
    own_holds_rx = 0;
    dmat_rx = 0;
    dmat_tx = 0;
    cont_rx = 0;
    cont_tx = 0;
    align_rx = 0;
    align_tx = 0;
    link_ups = 0;
    tx_held_slots = 0;
    cur_acct = '{status: FR_PENDING, default: 0};
    rx_align_total = 0;
    cur_tx = null;
    cur_rx = null;
    last_rx = null;
    go_nocomm();
  endfunction

  function void proto_err(string msg);
    err_count++;
    if (quiet) $display("[%s] link protocol error (slot %0d): %s", name, now, msg);
    else $error("[%s] link protocol error (slot %0d): %s", name, now, msg);
  endfunction

  function bit chance(int unsigned per_mille);
    if (per_mille == 0) return 1'b0;
    rng = rng_next(rng);
    return (rng % 1000) < per_mille;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Link up, link down, device reset
  // ---------------------------------------------------------------------------------------------
  function void go_nocomm();
    state = L_NOCOMM;
    rx_prim_valid = 1'b0;
    rx_cont = 1'b0;
    rx_align_run = 0;
    rx_align_gap = 0;
    rx_align_gap_flagged = 1'b0;
    align_check_armed = 1'b0;
    align_skip_run = 1'b0;
    tx_last_valid = 1'b0;
    tx_rep = 0;
    tx_since_align = 0;
    align_second = 1'b0;
    host_hold_tx = 1'b0;
    host_hold_rx = 1'b0;
    own_hold_rem = 0;
    dmat_active = 1'b0;
  endfunction

  // phy_ready fell: the frame in transmission fails, a frame in reception is dropped.
  function void link_down();
    if (cur_tx != null) tx_finish(FR_LINK_DOWN);
    cur_rx = null;
    go_nocomm();
  endfunction

  // Device reset (COMRESET, hot plug): everything queued is dropped as well.
  function void reset();
    link_down();
    foreach (tx_q[i]) begin
      tx_q[i].status = FR_FLUSHED;
      tx_q[i].done   = 1'b1;
    end
    tx_q.delete();
    rx_q.delete();
  endfunction

  function void send(fa_drive_frame f);
    tx_q.push_back(f);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One dword slot
  // ---------------------------------------------------------------------------------------------
  function void step(input bit link_up, input bit rx_valid, input bit [31:0] rx_data,
                     input bit [3:0] rx_charisk, output bit [31:0] tx_data,
                     output bit [3:0] tx_charisk);
    now++;
    if (!link_up) begin
      if (state != L_NOCOMM) link_down();
      tx_data = PRIM_ALIGN;
      tx_charisk = CHARISK_PRIM;
      return;
    end
    if (state == L_NOCOMM) begin
      state = L_AWAIT_ALIGN;
      align_at_up = rx_align_total;
      link_ups++;
    end
    decode(rx_valid, rx_data, rx_charisk);
    advance();
    produce(tx_data, tx_charisk);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Receive decode: ALIGNp removal and check, CONTp expansion
  // ---------------------------------------------------------------------------------------------
  function void end_align_run();
    if (rx_align_run > 0) begin
      if (align_check_armed && align_check_en && rx_align_run[0] && !align_skip_run)
        proto_err($sformatf("ALIGNp run of %0d (not in pairs)", rx_align_run));
      align_skip_run = 1'b0;
      rx_align_run = 0;
      rx_align_gap = 0;
      rx_align_gap_flagged = 1'b0;
    end
    rx_align_gap++;
    if (align_check_armed && align_check_en && !rx_align_gap_flagged &&
        rx_align_gap > align_check_max) begin
      rx_align_gap_flagged = 1'b1;
      proto_err($sformatf("more than %0d dwords without ALIGNp", align_check_max));
    end
  endfunction

  function void decode(bit v, bit [31:0] d, bit [3:0] k);
    ev = EV_NONE;
    if (!v) return;
    if (k == CHARISK_PRIM && (d[7:0] == K28_5 || d[7:0] == K28_3)) begin
      if (d == PRIM_ALIGN) begin
        rx_align_run++;
        rx_align_total++;
        align_rx++;
        return;
      end
      end_align_run();
      if (!is_known_prim(d)) begin
        proto_err($sformatf("unknown primitive %08h", d));
        return;
      end
      if (d == PRIM_CONT) begin
        cont_rx++;
        if (!rx_prim_valid) begin
          proto_err("CONTp without a primitive before it");
          return;
        end
        if (!is_contable(rx_prim)) proto_err($sformatf("CONTp after %s", prim_name(rx_prim)));
        rx_cont = 1'b1;
        ev = EV_PRIM;
        ev_prim = rx_prim;
        return;
      end
      rx_cont = 1'b0;
      rx_prim = d;
      rx_prim_valid = 1'b1;
      ev = EV_PRIM;
      ev_prim = d;
      return;
    end
    if (k == CHARISK_DATA) begin
      end_align_run();
      if (rx_cont) begin
        if (cur_rx != null) cur_rx.junk_in_frame = 1'b1;
        ev = EV_PRIM;
        ev_prim = rx_prim;
        return;
      end
      ev = EV_DATA;
      ev_data = d;
      return;
    end
    end_align_run();
    proto_err($sformatf("dword %08h with charisk %04b", d, k));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State transitions on received dwords
  // ---------------------------------------------------------------------------------------------
  // The first idle after link up arms the ALIGNp checks; an ALIGNp run in progress then may
  // have been cut by the PHY locking and is not checked.
  function void enter_idle();
    state = L_IDLE;
    idle_cnt = 0;
    if (!align_check_armed) begin
      align_check_armed = 1'b1;
      align_skip_run = (rx_align_run > 0);
    end
  endfunction

  function bit tx_is_data();
    return cur_tx != null && cur_tx.dw.size() > 0 && cur_tx.dw[0][7:0] == FIS_DATA;
  endfunction

  function void tx_finish(frame_status_e st);
    if (data_tx_log_en && tx_is_data()) begin
      cur_acct.status = st;
      data_tx_log.push_back(cur_acct);
    end
    cur_tx.status = st;
    cur_tx.done   = 1'b1;
    cur_tx.t_end  = now;
    case (st)
      FR_OK:   tx_ok++;
      FR_RERR: tx_rerr++;
      FR_SYNC: tx_sync++;
      default: ;
    endcase
    if (tx_q.size() > 0 && tx_q[0] == cur_tx) void'(tx_q.pop_front());
    cur_tx = null;
    host_hold_tx = 1'b0;
    prev_dmat = 1'b0;
  endfunction

  function void unexpected_data();
    proto_err($sformatf("data dword %08h in state %s", ev_data, state.name()));
  endfunction

  function void advance();
    bit p;
    p = (ev == EV_PRIM);
    case (state)
      L_AWAIT_ALIGN: begin
        if (rx_align_total - align_at_up >= 64'(host_align_needed)) enter_idle();
      end
      L_IDLE: begin
        if (ev == EV_DATA) unexpected_data();
        // At least one SYNCp goes out in idle: the receiver of the previous frame leaves its
        // status state only on SYNCp.
        if (tx_q.size() > 0 && idle_cnt >= idle_min && idle_cnt >= 1) begin
          cur_tx = tx_q[0];
          cur_tx.t_start = now;
          cur_acct = '{status: FR_PENDING, default: 0};
          tx_frames++;
          state = L_SEND_CHKRDY;
        end else if (p && ev_prim == PRIM_X_RDY) begin
          state = L_RCV_WAIT;
          rcv_wait_cnt = rx_rdy_delay;
        end
      end
      L_SEND_CHKRDY: begin
        if (ev == EV_DATA) unexpected_data();
        if (p && ev_prim == PRIM_R_RDY) state = L_SEND_SOF;
        else if (p && ev_prim == PRIM_X_RDY && !cur_tx.collision) begin
          // Both sides want to send: the device keeps X_RDYp, the host must back off.
          cur_tx.collision = 1'b1;
          collisions++;
        end
      end
      L_SEND_SOF, L_SEND_DATA, L_SEND_HOLD, L_RCVR_HOLD, L_SEND_CRC, L_SEND_EOF: begin
        advance_send(p);
      end
      L_WAIT: begin
        if (ev == EV_DATA) unexpected_data();
        if (p && ev_prim == PRIM_R_OK) begin
          tx_finish(FR_OK);
          enter_idle();
        end else if (p && ev_prim == PRIM_R_ERR) begin
          tx_finish(FR_RERR);
          enter_idle();
        end else if (p && ev_prim == PRIM_SYNC) begin
          tx_finish(FR_SYNC);
          enter_idle();
        end
      end
      L_ESCAPE: begin
        if (p && ev_prim == PRIM_SYNC) begin
          tx_finish(FR_ESCAPED);
          enter_idle();
        end
      end
      L_RCV_WAIT: begin
        if (ev == EV_DATA) unexpected_data();
        if (p && ev_prim != PRIM_X_RDY) enter_idle();
      end
      L_RCV_CHKRDY: begin
        if (ev == EV_DATA) unexpected_data();
        if (p && ev_prim == PRIM_SOF) start_rx();
        else if (p && ev_prim != PRIM_X_RDY) enter_idle();
      end
      L_RCV_DATA: advance_rcv(p);
      L_RCV_EOF: begin
        if (ev == EV_DATA) unexpected_data();
      end
      L_RCV_GOOD, L_RCV_BAD: begin
        if (ev == EV_DATA) unexpected_data();
        if (p && ev_prim == PRIM_SYNC) enter_idle();
        else if (p && ev_prim == PRIM_X_RDY) begin
          proto_err("X_RDYp without SYNCp after the frame status");
          state = L_RCV_WAIT;
          rcv_wait_cnt = rx_rdy_delay;
        end
      end
      L_RCV_ESCAPE: begin
        if (p && ev_prim == PRIM_SYNC) enter_idle();
      end
      default: ;
    endcase
  endfunction

  // Transmitter states: host HOLDp, DMATp and SYNCp escape.
  function void advance_send(bit p);
    if (ev == EV_DATA) unexpected_data();
    if (!p) return;
    if (ev_prim == PRIM_SYNC) begin
      tx_finish(FR_SYNC);
      enter_idle();
      return;
    end
    if (ev_prim == PRIM_DMAT) begin
      if (!prev_dmat) begin
        dmat_rx++;
        cur_tx.dmat_seen = 1'b1;
      end
      prev_dmat = 1'b1;
      if (dmat_honor && state inside {L_SEND_DATA, L_SEND_HOLD, L_RCVR_HOLD}) state = L_SEND_CRC;
      return;
    end
    prev_dmat = 1'b0;
    if (ev_prim == PRIM_HOLD) begin
      if (!host_hold_tx) begin
        host_holds_tx++;
        hold_react_cnt = 0;
      end
      host_hold_tx = 1'b1;
      // The specification lets a transmitter send up to 20 more dwords before HOLDAp.
      if (state == L_SEND_DATA && hold_react_cnt < hold_react_dw) hold_react_cnt++;
      else if (state == L_SEND_DATA || state == L_SEND_HOLD) state = L_RCVR_HOLD;
    end else begin
      host_hold_tx = 1'b0;
      if (state == L_RCVR_HOLD) state = L_SEND_DATA;
    end
  endfunction

  function void start_rx();
    cur_rx = new();
    cur_rx.t_start = now;
    rx_buf.delete();
    rx_lfsr = SCR_SEED;
    rx_data_cnt = 0;
    host_hold_rx = 1'b0;
    own_hold_rem = 0;
    own_hold_acked = 1'b0;
    dmat_active = 1'b0;
    overflow_flagged = 1'b0;
    rx_frames++;
    state = L_RCV_DATA;
  endfunction

  // Receiver state: payload dwords, host HOLDp, EOFp, SYNCp escape.
  function void advance_rcv(bit p);
    if (ev == EV_DATA) begin
      host_hold_rx = 1'b0;
      rx_payload(ev_data);
      return;
    end
    if (!p) return;
    if (ev_prim != PRIM_HOLD) host_hold_rx = 1'b0;
    case (ev_prim)
      PRIM_EOF: end_rx();
      PRIM_HOLD: begin
        if (!host_hold_rx) begin
          host_holds_rx++;
          cur_rx.hold_count++;
        end
        host_hold_rx = 1'b1;
      end
      PRIM_HOLDA: begin
        if (own_hold_rem > 0) own_hold_acked = 1'b1;
      end
      PRIM_SYNC: begin
        cur_rx.aborted = 1'b1;
        cur_rx.t_end   = now;
        rx_aborted++;
        rx_q.push_back(cur_rx);
        last_rx = cur_rx;
        cur_rx  = null;
        enter_idle();
      end
      default: begin
        proto_err($sformatf("%s inside a received frame", prim_name(ev_prim)));
      end
    endcase
  endfunction

  function void rx_payload(bit [31:0] d);
    bit [47:0] s;
    s = scr_step(rx_lfsr);
    rx_lfsr = s[47:32];
    rx_buf.push_back(d ^ s[31:0]);
    rx_data_cnt++;
    if (own_hold_rem > 0 && !own_hold_acked) begin
      own_hold_data++;
      if (own_hold_data > hold_latency_max && !own_hold_flagged) begin
        own_hold_flagged = 1'b1;
        proto_err($sformatf("host sent more than %0d payload dwords after HOLDp", hold_latency_max
                  ));
      end
    end
    if (rx_buf.size() > FRAME_MAX_DW + 1 && !overflow_flagged) begin
      overflow_flagged = 1'b1;
      proto_err($sformatf("received frame longer than %0d dwords", FRAME_MAX_DW));
    end
    if (own_hold_rem == 0 && ((rx_hold_every != 0 && (rx_data_cnt % rx_hold_every) == 0) || chance(
            rx_hold_rand
        ))) begin
      own_hold_rem = rx_hold_len;
      own_hold_acked = 1'b0;
      own_hold_data = 0;
      own_hold_flagged = 1'b0;
      own_holds_rx++;
    end
    if (rx_dmat_after != 0 && rx_data_cnt == rx_dmat_after && rx_buf[0][7:0] == FIS_DATA) begin
      rx_dmat_after = 0;
      dmat_active   = 1'b1;
      dmat_tx++;
    end
    if (rx_escape_after != 0 && rx_data_cnt == rx_escape_after) begin
      rx_escape_after = 0;
      rx_escaped++;
      cur_rx.aborted = 1'b1;
      cur_rx.t_end   = now;
      rx_q.push_back(cur_rx);
      last_rx = cur_rx;
      cur_rx  = null;
      state   = L_RCV_ESCAPE;
    end
  endfunction

  // EOFp: check CRC and framing, decide R_OKp or R_ERRp.
  function void end_rx();
    bit [31:0] crc_rx;
    bit [31:0] crc_calc;
    string why;
    cur_rx.t_end = now;
    dmat_active  = 1'b0;
    own_hold_rem = 0;
    if (rx_buf.size() < 2) begin
      cur_rx.crc_ok = 1'b0;
      cur_rx.why = $sformatf("frame of %0d dwords has no payload", rx_buf.size());
    end else begin
      crc_rx = rx_buf.pop_back();
      crc_calc = crc32_of(rx_buf);
      cur_rx.crc_ok = (crc_rx == crc_calc);
      if (!cur_rx.crc_ok) begin
        cur_rx.why = $sformatf(
            "CRC %08h, expected %08h%s",
            crc_rx,
            crc_calc,
            cur_rx.junk_in_frame ?
                                   " (payload dwords after CONTp inside the frame were ignored)" :
                                   ""
        );
      end
    end
    cur_rx.dw = rx_buf;
    if (cur_rx.crc_ok && fis_check_en) begin
      cur_rx.fis_ok = fis_check_h2d(cur_rx.dw, why);
      if (!cur_rx.fis_ok) cur_rx.why = why;
    end else if (cur_rx.crc_ok) begin
      cur_rx.fis_ok = 1'b1;
    end
    rx_good_end = cur_rx.crc_ok && cur_rx.fis_ok;
    if (!rx_good_end) begin
      proto_err($sformatf("bad frame from host: %s", cur_rx.why));
    end else if (rerr_next > 0 || chance(rerr_rand)) begin
      if (rerr_next > 0) rerr_next--;
      cur_rx.forced_rerr = 1'b1;
      rx_good_end = 1'b0;
      cur_rx.why = "R_ERRp forced by knob";
    end
    cur_rx.answered_ok = rx_good_end;
    if (rx_good_end) rx_good++;
    else rx_bad++;
    rx_q.push_back(cur_rx);
    last_rx = cur_rx;
    cur_rx  = null;
    eof_cnt = rok_delay;
    state   = L_RCV_EOF;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transmit: ALIGNp insertion, state output, CONTp suppression
  // ---------------------------------------------------------------------------------------------
  function void emit_prim(bit [31:0] p, bit allow_cont, output bit [31:0] d, output bit [3:0] k);
    bit [47:0] s;
    k = CHARISK_PRIM;
    if (cont_tx_en && allow_cont && is_contable(p) && tx_last_valid && p == tx_last) begin
      tx_rep++;
      if (tx_rep == 2) begin
        d = PRIM_CONT;
        cont_tx++;
      end else if (tx_rep > 2) begin
        s = scr_step(junk_lfsr);
        junk_lfsr = s[47:32];
        d = s[31:0];
        k = CHARISK_DATA;
      end else begin
        d = p;
      end
    end else begin
      tx_last = p;
      tx_last_valid = 1'b1;
      tx_rep = 0;
      d = p;
    end
  endfunction

  function void emit_payload(bit [31:0] w, output bit [31:0] d, output bit [3:0] k);
    bit [47:0] s;
    s = scr_step(tx_lfsr);
    tx_lfsr = s[47:32];
    d = w ^ s[31:0];
    k = CHARISK_DATA;
    tx_last_valid = 1'b0;
  endfunction

  function bit tx_hold_due();
    if (tx_idx == 0 || tx_idx >= cur_tx.dw.size() || tx_hold_at == tx_idx) return 1'b0;
    if (tx_hold_every != 0 && (tx_idx % tx_hold_every) == 0) return 1'b1;
    return chance(tx_hold_rand);
  endfunction

  function void produce(output bit [31:0] d, output bit [3:0] k);
    if (state == L_AWAIT_ALIGN) begin
      d = PRIM_ALIGN;
      k = CHARISK_PRIM;
      align_tx++;
      return;
    end
    // ALIGNp pair: the state machine holds still in these two slots.
    if (align_second || (align_period >= 4 && tx_since_align >= align_period - 2)) begin
      align_second = !align_second;
      tx_since_align = 0;
      d = PRIM_ALIGN;
      k = CHARISK_PRIM;
      align_tx++;
      return;
    end
    tx_since_align++;
    case (state)
      L_IDLE: begin
        idle_cnt++;
        if (stray_eof_next > 0) begin
          // A link sequence error for the host (EOFp outside a frame).
          stray_eof_next--;
          emit_prim(PRIM_EOF, 1'b0, d, k);
        end else emit_prim(PRIM_SYNC, 1'b1, d, k);
      end
      L_SEND_CHKRDY: begin
        cur_acct.rdy_wait++;
        emit_prim(PRIM_X_RDY, 1'b1, d, k);
      end
      L_SEND_SOF: begin
        emit_prim(PRIM_SOF, 1'b0, d, k);
        tx_lfsr = SCR_SEED;
        tx_crc = CRC_INIT;
        tx_idx = 0;
        tx_hold_at = 0;
        state = L_SEND_DATA;
      end
      L_SEND_DATA: produce_send_data(d, k);
      L_SEND_HOLD: begin
        emit_prim(PRIM_HOLD, 1'b0, d, k);
        if (tx_hold_cnt > 0) tx_hold_cnt--;
        if (tx_hold_cnt == 0) state = L_SEND_DATA;
      end
      L_RCVR_HOLD: begin
        // tx_idx counts the dwords sent, the FIS header first.
        if (tx_is_data()) begin
          tx_held_slots++;
          if (tx_idx < 2) cur_acct.held_pre++;
          else cur_acct.held_in++;
        end
        emit_prim(PRIM_HOLDA, 1'b0, d, k);
      end
      L_SEND_CRC: begin
        emit_payload(tx_crc ^ {31'd0, cur_tx.corrupt_crc}, d, k);
        state = L_SEND_EOF;
      end
      L_SEND_EOF: begin
        emit_prim(PRIM_EOF, 1'b0, d, k);
        state = L_WAIT;
        wait_cnt = 0;
      end
      L_WAIT: begin
        cur_acct.wtrm_wait++;
        emit_prim(PRIM_WTRM, 1'b1, d, k);
        wait_cnt++;
        if (wait_cnt > wtrm_timeout) begin
          proto_err("no R_OKp or R_ERRp after EOFp");
          state = L_ESCAPE;
        end
      end
      L_ESCAPE, L_RCV_ESCAPE: emit_prim(PRIM_SYNC, 1'b1, d, k);
      L_RCV_WAIT: begin
        if (rcv_wait_cnt == 0) begin
          state = L_RCV_CHKRDY;
          emit_prim(PRIM_R_RDY, 1'b1, d, k);
        end else begin
          rcv_wait_cnt--;
          emit_prim(PRIM_SYNC, 1'b1, d, k);
        end
      end
      L_RCV_CHKRDY: emit_prim(PRIM_R_RDY, 1'b1, d, k);
      L_RCV_DATA: produce_rcv_data(d, k);
      L_RCV_EOF: begin
        if (eof_cnt == 0) begin
          state = rx_good_end ? L_RCV_GOOD : L_RCV_BAD;
          emit_prim(rx_good_end ? PRIM_R_OK : PRIM_R_ERR, 1'b1, d, k);
        end else begin
          eof_cnt--;
          emit_prim(PRIM_R_IP, 1'b1, d, k);
        end
      end
      L_RCV_GOOD: emit_prim(PRIM_R_OK, 1'b1, d, k);
      L_RCV_BAD: emit_prim(PRIM_R_ERR, 1'b1, d, k);
      default: emit_prim(PRIM_SYNC, 1'b1, d, k);
    endcase
  endfunction

  function void produce_send_data(output bit [31:0] d, output bit [3:0] k);
    bit [31:0] w;
    if (cur_tx.escape_after != 0 && tx_idx + 1 == cur_tx.escape_after) begin
      state = L_ESCAPE;
      emit_prim(PRIM_SYNC, 1'b1, d, k);
      return;
    end
    if (tx_hold_due()) begin
      tx_hold_at  = tx_idx;
      tx_hold_cnt = (tx_hold_len == 0) ? 1 : tx_hold_len;
      own_holds_tx++;
      state = L_SEND_HOLD;
      emit_prim(PRIM_HOLD, 1'b0, d, k);
      tx_hold_cnt--;
      if (tx_hold_cnt == 0) state = L_SEND_DATA;
      return;
    end
    w = cur_tx.dw[tx_idx];
    if (tx_idx > 0) begin
      if (cur_acct.payload_dw == 0) cur_acct.first_slot = now;
      cur_acct.last_slot = now;
      cur_acct.payload_dw++;
    end
    tx_crc = crc32_next(tx_crc, w);
    emit_payload(w, d, k);
    tx_idx++;
    cur_tx.sent_dw = tx_idx;
    if (tx_idx >= cur_tx.dw.size()) state = L_SEND_CRC;
  endfunction

  function void produce_rcv_data(output bit [31:0] d, output bit [3:0] k);
    // Own HOLDp (receive buffer full) has priority over answering a host HOLDp with HOLDAp.
    if (own_hold_rem > 0) begin
      own_hold_rem--;
      emit_prim(PRIM_HOLD, 1'b1, d, k);
    end else if (host_hold_rx) begin
      emit_prim(PRIM_HOLDA, 1'b1, d, k);
    end else if (dmat_active) begin
      emit_prim(PRIM_DMAT, 1'b0, d, k);
    end else begin
      emit_prim(PRIM_R_IP, 1'b1, d, k);
    end
  endfunction

endclass
