// PHY model of one SATA port: generates the port's phy_clk, carries dwords between the design's
// parallel PHY pins and the drive model at the rate strobes, and plays the line and the device
// side of out-of-band signalling and speed negotiation.
//
// Strobes: tx_ready and rx_valid pulse together every cycle (Gen3), every second cycle (Gen2) or
// every fourth cycle (Gen1), as rate_sel selects. The design's dword is taken at the end of a
// cycle with tx_ready=1; rx_data is valid in a cycle with rx_valid=1. Each direction has a
// latency of link_delay dword slots. The drive sees the same slots on dev_strobe (it returns a
// dword for every slot, taken one slot later).
// OOB (Serial ATA 3.x, "OOB signaling"): while tx_comreset or tx_comwake is high the line
// carries 106.7 ns bursts with 320 ns (COMRESET) or 106.7 ns (COMWAKE) gaps; the device end
// measures every gap against the detection windows, qualifies a signal after four burst/gap
// pairs and acts on it when it ends; fewer than six bursts or a gap outside both windows is
// rejected (an error unless oob_expect_reject). A COMRESET resets the drive (dev_reset) and is
// answered by COMINIT cominit_delay cycles after it ends; the COMWAKE after COMINIT by the
// device's COMWAKE; the host PHY pulses rx_cominit/rx_comwake at the fifth burst of the
// device's signal. Then the device sends ALIGNp for align_cycles cycles; phy_ready rises once
// rate_sel has been a rate the device accepts (at most max_rate, not in refuse_rates) and
// stable for phy_ready_delay cycles, and falls when rate_sel changes.
// Knobs: drive present (hot plug), no answer to COMRESET, unsolicited COMINIT, phy_ready drop,
// refused rates, a rate limit the design must keep to, device OOB signals anywhere inside the
// windows with varied delays (oob_random), a faulty host line (host_gap_pct), code-error
// injection on the receive path (rx_code_err, optionally corrupting the dword).
// Plusargs (read at time 0, before the first edge): +phy_offset_ps=N replaces CLK_OFFSET_PS
// (above 100), +phy_skew_ps=N adds N * PORT to it (phase of each port's clock against the
// core clock and the other ports).
`timescale 1ns / 1ps
module fa_phy_model
  import fa_drive_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned SEED = 1,
    parameter int unsigned CLK_HALF_PS = 3333,  // 150 MHz: 3333 ps and 3334 ps halves alternate
    parameter int unsigned CLK_OFFSET_PS = 0,  // delay before the first phy_clk edge
    parameter int unsigned CLK_JITTER_PS = 0  // each half period varies by up to +- this
) (
    // Design side: clock
    output logic        phy_clk,
    // Design side: transmit dwords
    input  logic [31:0] tx_data,
    input  logic [ 3:0] tx_charisk,
    output logic        tx_ready,
    // Design side: receive dwords
    output logic [31:0] rx_data,
    output logic [ 3:0] rx_charisk,
    output logic        rx_valid,
    output logic        rx_code_err,
    // Design side: OOB controls and status
    input  logic        tx_comreset,
    input  logic        tx_comwake,
    input  logic [ 1:0] rate_sel,
    output logic        rx_cominit,
    output logic        rx_comwake,
    output logic        rx_signal_detect,
    output logic        phy_ready,
    // Drive side (phy_clk domain)
    output logic        dev_strobe,
    output logic        dev_link_up,
    output logic        dev_reset,
    output logic        dev_rx_valid,
    output logic [31:0] dev_rx_data,
    output logic [ 3:0] dev_rx_charisk,
    input  logic [31:0] dev_tx_data,
    input  logic [ 3:0] dev_tx_charisk
);

  // Behavioural model: each process updates its own state in program order at a clock edge and
  // drives values read by other processes with non-blocking assignments; model state starts
  // at its declared value (there is no reset pin).
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */

  typedef enum int {
    P_OFF,       // no drive attached
    P_IDLE,      // waiting for COMRESET
    P_COMRESET,  // a qualified host COMRESET in progress
    P_CI_WAIT,   // COMINIT answer delay
    P_CI_SEND,   // device sending COMINIT
    P_AWAIT_CW,  // COMINIT sent, waiting for the host's COMWAKE
    P_CW_WAIT,   // COMWAKE answer delay
    P_CW_SEND,   // device sending COMWAKE
    P_ALIGN,     // device ALIGNp burst
    P_NEG,       // waiting for a supported, stable rate_sel
    P_READY,     // phy_ready
    P_DROP       // phy_ready dropped by knob
  } phy_state_e;

  typedef struct {
    bit        ok;
    bit [31:0] data;
    bit [3:0]  charisk;
  } slot_t;

  // -----------------------------------------------------------------------------------------------
  // Knobs (variables a test writes directly or through the tasks below)
  // -----------------------------------------------------------------------------------------------
  bit present = 1'b1;
  bit no_answer = 1'b0;  // ignore COMRESET
  bit power_on_cominit = 1'b0;  // send COMINIT once after time 0 without a COMRESET
  int unsigned max_rate = 2;  // 0 Gen1, 1 Gen2, 2 Gen3
  bit [2:0] refuse_rates = 3'b000;  // bit r: the device never locks at rate r
  int unsigned rate_limit = 2;  // a rate_sel above it is an error (PxSCTL.SPD of the test)
  bit oob_random = 1'b0;  // device OOB gaps, burst counts and delays anywhere in the windows
  int unsigned host_gap_pct = 100;  // scales the gaps of the host's bursts on the line
  bit oob_expect_reject = 1'b0;  // a rejected host OOB signal is counted, not an error
  int unsigned cominit_delay = 64;
  int unsigned comwake_delay = 64;
  int unsigned align_cycles = 256;
  int unsigned phy_ready_delay = 64;
  int unsigned link_delay = 2;  // dword slots of latency in each direction
  int unsigned code_err_ppm = 0;  // chance per received dword, per million
  bit code_err_in_frame = 1'b1;  // random errors only on payload dwords inside a frame
  bit code_err_corrupt = 1'b1;  // also flip bits of the flagged dword
  // One-shot: flag dword code_err_fis_dw (0 = the FIS type dword) of the next frame whose
  // first dword, descrambled with the first keystream dword, has FIS type code_err_fis_type;
  // 0 = off. Cleared when it fires.
  bit [7:0] code_err_fis_type = 8'h00;
  int unsigned code_err_fis_dw = 0;
  bit quiet = 1'b0;

  // Counters
  int unsigned err_count = 0;
  int unsigned comreset_count = 0;
  int unsigned comwake_count = 0;
  int unsigned cominit_count = 0;
  int unsigned ready_count = 0;
  int unsigned code_err_count = 0;
  int unsigned oob_reject_count = 0;  // host OOB signals rejected by the device
  int unsigned host_bursts_last = 0;  // bursts of the last host OOB signal that ended
  int unsigned host_burst_count = 0;  // every host OOB burst on the line
  bit [1:0] rate_log[$];  // rate_sel at each start of negotiation (end of the ALIGNp burst)
  longint unsigned cycle = 0;

  // Requests from tasks (counters: written only by the tasks, compared by the clocked process)
  int unsigned req_cominit = 0;
  int unsigned req_drop = 0;
  int unsigned req_code_err = 0;
  int unsigned drop_len = 0;
  int unsigned code_err_in = 0;  // the requested error hits the n-th valid receive dword

  // -----------------------------------------------------------------------------------------------
  // Tasks for tests
  // -----------------------------------------------------------------------------------------------
  task automatic set_present(bit p);
    present = p;
  endtask

  // Unsolicited COMINIT (a device that restarts): the drive resets and sends COMINIT.
  task automatic send_cominit();
    req_cominit++;
  endtask

  // phy_ready falls for n cycles, then the PHY relocks without OOB.
  task automatic drop_phy_ready(int unsigned n);
    drop_len = n;
    req_drop++;
  endtask

  // Flag rx_code_err on the n-th valid receive dword from now (1 = the next one).
  task automatic inject_code_err(int unsigned n);
    code_err_in = (n == 0) ? 1 : n;
    req_code_err++;
  endtask

  task automatic wait_ready();
    while (!phy_ready) @(posedge phy_clk);
  endtask

  function automatic void model_err(string msg);
    err_count++;
    if (quiet) $display("[phy%0d] error: %s", PORT, msg);
    else $error("[phy%0d] error: %s", PORT, msg);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Clock
  // -----------------------------------------------------------------------------------------------
  bit [31:0] clk_rng = 32'h9E37_79B9 ^ SEED ^ (PORT << 8);

  int unsigned clk_offset_ps = CLK_OFFSET_PS;

  initial begin
    int half_ps;
    bit odd;
    int unsigned v;
    phy_clk = 1'b0;
    odd = 1'b0;
    if ($value$plusargs("phy_offset_ps=%d", v)) clk_offset_ps = v;
    if ($value$plusargs("phy_skew_ps=%d", v)) clk_offset_ps += v * PORT;
    // The testbench's reset falls at 100 ps, before the first edge of any clock.
    if (clk_offset_ps <= 100) $fatal(1, "[phy%0d] +phy_offset_ps must be above 100", PORT);
    /* verilator lint_off ZERODLY */  // run-time delay, never zero (checked above)
    #(clk_offset_ps * 1ps);
    /* verilator lint_on ZERODLY */
    forever begin
      half_ps = int'(CLK_HALF_PS) + (odd ? 1 : 0);
      if (CLK_JITTER_PS != 0) begin
        clk_rng = rng_next(clk_rng);
        half_ps = half_ps + int'(clk_rng % (2 * CLK_JITTER_PS + 1)) - int'(CLK_JITTER_PS);
      end
      odd = !odd;
      /* verilator lint_off ZERODLY */  // run-time delay, never zero (checked below)
      #(half_ps * 1ps);
      /* verilator lint_on ZERODLY */
      phy_clk = !phy_clk;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // OOB line timing (Serial ATA revision 3.x, "OOB signaling": OOB signal times and the gap
  // detection windows). Times are kept in phy_clk cycles; CYC_PS converts them to ps.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned CYC_PS = 2 * CLK_HALF_PS + 1;
  // Burst: 160 UI_OOB (106.7 ns nominal); gaps: 480 UI_OOB (320 ns) for COMRESET/COMINIT,
  // 160 UI_OOB (106.7 ns) for COMWAKE.
  localparam int unsigned OOB_BURST_CYC = 16;
  localparam int unsigned OOB_CR_GAP_CYC = 48;
  localparam int unsigned OOB_CW_GAP_CYC = 16;
  // Receiver gap detection windows (exclusive limits) and the negation times.
  localparam longint unsigned OOB_CW_MIN_PS = 35_000;
  localparam longint unsigned OOB_CW_MAX_PS = 175_000;
  localparam longint unsigned OOB_CR_MIN_PS = 175_000;
  localparam longint unsigned OOB_CR_MAX_PS = 525_000;
  // Bursts every transmitter sends at least; burst/gap pairs that qualify a signal.
  localparam int unsigned OOB_MIN_BURSTS = 6;
  localparam int unsigned OOB_QUAL_PAIRS = 4;
  // Gap cycles the random device transmitter draws from: inside the detection windows.
  localparam int unsigned OOB_CR_GAP_RND_MIN = 27;  // 180.0 ns
  localparam int unsigned OOB_CR_GAP_RND_MAX = 78;  // 520.0 ns
  localparam int unsigned OOB_CW_GAP_RND_MIN = 6;  // 40.0 ns
  localparam int unsigned OOB_CW_GAP_RND_MAX = 26;  // 173.3 ns

  typedef enum int {
    OOB_NONE,
    OOB_CR,  // COMRESET or COMINIT
    OOB_CW  // COMWAKE
  } oob_kind_e;

  function automatic oob_kind_e oob_classify(longint unsigned gap_ps);
    if (gap_ps > OOB_CW_MIN_PS && gap_ps < OOB_CW_MAX_PS) return OOB_CW;
    if (gap_ps > OOB_CR_MIN_PS && gap_ps < OOB_CR_MAX_PS) return OOB_CR;
    return OOB_NONE;
  endfunction

  function automatic string oob_name(oob_kind_e k);
    return (k == OOB_CR) ? "COMRESET" : ((k == OOB_CW) ? "COMWAKE" : "OOB signal");
  endfunction

  bit [31:0] oob_rng = 32'h68E3_1DA4 ^ SEED ^ (PORT << 12);

  function automatic int unsigned oob_pick(int unsigned lo, int unsigned hi);
    oob_rng = rng_next(oob_rng);
    return lo + (oob_rng % (hi - lo + 1));
  endfunction

  // Host transmitter: the PHY turns the block's levels into bursts. A burst starts when the
  // level rises and after each gap while the level is still high; a started burst and the gap
  // after it complete. host_gap_pct scales the gaps (a faulty line, for reject rows).
  int unsigned ht_phase = 0;  // 0 idle, 1 burst, 2 gap
  int unsigned ht_left = 0;
  oob_kind_e   ht_kind = OOB_NONE;
  bit          ht_line = 1'b0;

  function automatic int unsigned ht_gap(oob_kind_e k);
    int unsigned g;
    g = (k == OOB_CR) ? OOB_CR_GAP_CYC : OOB_CW_GAP_CYC;
    g = (g * host_gap_pct + 50) / 100;
    return (g == 0) ? 1 : g;
  endfunction

  function automatic bit ht_level(oob_kind_e k);
    return (k == OOB_CR) ? tx_comreset : tx_comwake;
  endfunction

  function automatic void host_tx_step();
    case (ht_phase)
      0: begin
        if (tx_comreset || tx_comwake) begin
          ht_kind  = tx_comreset ? OOB_CR : OOB_CW;
          ht_phase = 1;
          ht_left  = OOB_BURST_CYC;
        end
      end
      1: begin
        ht_left--;
        if (ht_left == 0) begin
          ht_phase = 2;
          ht_left  = ht_gap(ht_kind);
        end
      end
      default: begin
        ht_left--;
        if (ht_left == 0) begin
          if (ht_level(ht_kind)) begin
            ht_phase = 1;
            ht_left  = OOB_BURST_CYC;
          end else if (tx_comreset || tx_comwake) begin
            ht_kind  = tx_comreset ? OOB_CR : OOB_CW;
            ht_phase = 1;
            ht_left  = OOB_BURST_CYC;
          end else ht_phase = 0;
        end
      end
    endcase
    ht_line = (ht_phase == 1);
  endfunction

  // Device receiver of the host's signals: measures each gap between bursts, qualifies a
  // signal after OOB_QUAL_PAIRS burst/gap pairs of one kind, and ends it when the line stays
  // idle past the detection window (175 ns after a qualified COMWAKE, else 525 ns). A signal
  // that never qualifies, or that held a gap outside both windows, is rejected (no answer)
  // and counted; so is a qualified signal of fewer than OOB_MIN_BURSTS bursts. Rejections are
  // errors unless oob_expect_reject is set.
  bit              dr_prev = 1'b0;
  longint unsigned dr_last_end = 0;
  int unsigned     dr_bursts = 0;
  int unsigned     dr_pairs = 0;
  oob_kind_e       dr_kind = OOB_NONE;
  bit              dr_bad = 1'b0;
  longint unsigned dr_bad_gap_ps = 0;
  oob_kind_e       dr_qual = OOB_NONE;  // kind qualified by the signal in progress (or none)

  function automatic void oob_reject(string why);
    oob_reject_count++;
    if (oob_expect_reject) begin
      if (!quiet) $display("[phy%0d] host OOB signal rejected: %s", PORT, why);
    end else model_err($sformatf("host OOB signal out of the Serial ATA windows: %s", why));
  endfunction

  // Returns the kind of a signal that ended now (OOB_NONE: nothing ended or it was rejected).
  function automatic oob_kind_e dev_rx_step();
    oob_kind_e k;
    oob_kind_e done;
    longint unsigned idle_ps;
    longint unsigned neg_ps;
    done = OOB_NONE;
    if (ht_line && !dr_prev) begin
      if (dr_bursts > 0) begin
        k = oob_classify((cycle - dr_last_end) * CYC_PS);
        if (k != OOB_NONE && (dr_kind == OOB_NONE || dr_kind == k)) begin
          dr_kind = k;
          dr_pairs++;
          if (dr_pairs >= OOB_QUAL_PAIRS) dr_qual = dr_kind;
        end else if (!dr_bad) begin
          dr_bad = 1'b1;
          dr_bad_gap_ps = (cycle - dr_last_end) * CYC_PS;
        end
      end
      dr_bursts++;
      host_burst_count++;
    end
    if (!ht_line && dr_prev) dr_last_end = cycle;
    if (!ht_line && dr_bursts > 0) begin
      idle_ps = (cycle - dr_last_end) * CYC_PS;
      neg_ps  = (dr_qual == OOB_CW) ? OOB_CW_MAX_PS : OOB_CR_MAX_PS;
      if (idle_ps >= neg_ps) begin
        host_bursts_last = dr_bursts;
        if (dr_bad) begin
          oob_reject(
              $sformatf(
              "%s of %0d bursts with a gap of %0d ps", oob_name(dr_kind), dr_bursts, dr_bad_gap_ps
              ));
        end else if (dr_qual == OOB_NONE) begin
          oob_reject($sformatf("%0d bursts never qualified as COMRESET or COMWAKE", dr_bursts));
        end else if (dr_bursts < OOB_MIN_BURSTS) begin
          oob_reject($sformatf(
                     "%s of %0d bursts (at least %0d)", oob_name(dr_qual), dr_bursts, OOB_MIN_BURSTS
                     ));
        end else done = dr_qual;
        dr_bursts = 0;
        dr_pairs = 0;
        dr_kind = OOB_NONE;
        dr_qual = OOB_NONE;
        dr_bad = 1'b0;
      end
    end
    dr_prev = ht_line;
    return done;
  endfunction

  // Device transmitter (COMINIT or COMWAKE to the host) and the host PHY's detector, which
  // pulses rx_cominit/rx_comwake when the fifth burst starts (four burst/gap pairs). With
  // oob_random the device sends six to eight bursts with every gap drawn anywhere inside the
  // detection window; otherwise six bursts at the nominal gaps.
  int unsigned dt_phase = 0;  // 0 idle, 1 burst, 2 gap
  int unsigned dt_left = 0;
  int unsigned dt_burst = 0;
  int unsigned dt_total = 0;
  oob_kind_e   dt_kind = OOB_NONE;

  function automatic void dev_tx_start(oob_kind_e k);
    dt_kind  = k;
    dt_phase = 1;
    dt_left  = OOB_BURST_CYC;
    dt_burst = 1;
    dt_total = oob_random ? oob_pick(OOB_MIN_BURSTS, OOB_MIN_BURSTS + 2) : OOB_MIN_BURSTS;
  endfunction

  function automatic int unsigned dt_gap();
    if (!oob_random) return (dt_kind == OOB_CR) ? OOB_CR_GAP_CYC : OOB_CW_GAP_CYC;
    if (dt_kind == OOB_CR) return oob_pick(OOB_CR_GAP_RND_MIN, OOB_CR_GAP_RND_MAX);
    return oob_pick(OOB_CW_GAP_RND_MIN, OOB_CW_GAP_RND_MAX);
  endfunction

  // One cycle of the device transmitter: returns 1 in the cycle the host detects the signal;
  // dt_phase is 0 again once the last burst and one gap after it have passed.
  function automatic bit dev_tx_step();
    bit det;
    det = 1'b0;
    case (dt_phase)
      1: begin
        dt_left--;
        if (dt_left == 0) begin
          dt_phase = 2;
          // After the last burst the line stays idle past the negation time.
          dt_left  = (dt_burst >= dt_total) ? OOB_CR_GAP_RND_MAX + 2 : dt_gap();
        end
      end
      2: begin
        dt_left--;
        if (dt_left == 0) begin
          if (dt_burst >= dt_total) dt_phase = 0;
          else begin
            dt_phase = 1;
            dt_left  = OOB_BURST_CYC;
            dt_burst++;
            if (dt_burst == OOB_QUAL_PAIRS + 1) det = 1'b1;
          end
        end
      end
      default: ;
    endcase
    return det;
  endfunction

  function automatic int unsigned vary(int unsigned n);
    return oob_random ? oob_pick(0, 2 * n) : n;
  endfunction

  function automatic bit rate_refused(bit [1:0] r);
    return int'(r) > int'(max_rate) || refuse_rates[r];
  endfunction

  // -----------------------------------------------------------------------------------------------
  // OOB and speed negotiation
  // -----------------------------------------------------------------------------------------------
  phy_state_e        st = P_IDLE;
  int unsigned       cnt = 0;
  bit          [1:0] rate_latched = 2'd0;
  bit          [1:0] rate_prev = 2'd0;
  bit                first = 1'b1;
  int unsigned       ack_cominit = 0;
  int unsigned       ack_drop = 0;
  bit                ready_now;
  bit                cw_early = 1'b0;  // host COMWAKE received while COMINIT was still sent

  // Combined OOB/negotiation process; outputs change with non-blocking assignments.
  always @(posedge phy_clk) begin
    bit pulse_cominit;
    bit pulse_comwake;
    bit pulse_reset;
    oob_kind_e got;
    pulse_cominit = 1'b0;
    pulse_comwake = 1'b0;
    pulse_reset   = 1'b0;
    cycle++;
    if (tx_comreset && tx_comwake) model_err("tx_comreset and tx_comwake high together");
    if (rate_sel != rate_prev || first) begin
      if (int'(rate_sel) > int'(rate_limit)) begin
        model_err($sformatf("rate_sel %0d above the limit %0d", rate_sel, rate_limit));
      end
      rate_prev = rate_sel;
    end
    host_tx_step();
    got = dev_rx_step();
    if (first) begin
      first = 1'b0;
      if (present && power_on_cominit) begin
        st = P_CI_WAIT;
        cnt = vary(cominit_delay);
        pulse_reset = 1'b1;
      end
    end
    if (!present) begin
      st = P_OFF;
      dt_phase = 0;
    end else if (st == P_OFF) begin
      // Plugged in: the device powers up and sends COMINIT.
      st = P_CI_WAIT;
      cnt = vary(cominit_delay);
      pulse_reset = 1'b1;
    end
    if (present && req_cominit != ack_cominit) begin
      ack_cominit = req_cominit;
      pulse_reset = 1'b1;
      st = P_CI_SEND;
      dev_tx_start(OOB_CR);
      cw_early = 1'b0;
    end
    if (present && req_drop != ack_drop) begin
      ack_drop = req_drop;
      if (st == P_READY) begin
        st  = P_DROP;
        cnt = drop_len;
      end
    end
    // A qualified COMRESET in progress holds the device in reset, whatever its state.
    if (present && dr_qual == OOB_CR && st != P_COMRESET) begin
      st = P_COMRESET;
      dt_phase = 0;
    end
    if (present && got == OOB_CR) begin
      comreset_count++;
      if (!no_answer) begin
        pulse_reset = 1'b1;
        st = P_CI_WAIT;
        cnt = vary(cominit_delay);
      end else st = P_IDLE;
    end
    if (present && got == OOB_CW) begin
      comwake_count++;
      if (st == P_AWAIT_CW) begin
        st  = P_CW_WAIT;
        cnt = vary(comwake_delay);
      end else if (st == P_CI_SEND) cw_early = 1'b1;
    end
    case (st)
      P_CI_WAIT: begin
        if (cnt > 0) cnt--;
        else begin
          st = P_CI_SEND;
          dev_tx_start(OOB_CR);
          cw_early = 1'b0;
        end
      end
      P_CI_SEND: begin
        if (dev_tx_step()) begin
          pulse_cominit = 1'b1;
          cominit_count++;
        end
        if (dt_phase == 0) begin
          if (cw_early) begin
            st  = P_CW_WAIT;
            cnt = vary(comwake_delay);
          end else st = P_AWAIT_CW;
        end
      end
      P_CW_WAIT: begin
        if (cnt > 0) cnt--;
        else begin
          st = P_CW_SEND;
          dev_tx_start(OOB_CW);
        end
      end
      P_CW_SEND: begin
        if (dev_tx_step()) pulse_comwake = 1'b1;
        if (dt_phase == 0) begin
          st  = P_ALIGN;
          cnt = oob_random ? oob_pick(align_cycles / 2, 2 * align_cycles) : align_cycles;
        end
      end
      P_ALIGN: begin
        if (cnt > 0) cnt--;
        else begin
          st = P_NEG;
          cnt = phy_ready_delay;
          rate_latched = rate_sel;
          rate_log.push_back(rate_sel);
        end
      end
      P_NEG: begin
        if (rate_sel != rate_latched || rate_refused(rate_sel)) begin
          rate_latched = rate_sel;
          cnt = phy_ready_delay;
        end else if (cnt > 0) cnt--;
        else begin
          st = P_READY;
          ready_count++;
        end
      end
      P_READY: begin
        if (rate_sel != rate_latched) begin
          st = P_NEG;
          rate_latched = rate_sel;
          cnt = phy_ready_delay;
        end
      end
      P_DROP: begin
        if (cnt > 0) cnt--;
        else begin
          st = P_NEG;
          cnt = phy_ready_delay;
          rate_latched = rate_sel;
        end
      end
      default: ;
    endcase
    ready_now = (st == P_READY);
    rx_cominit <= pulse_cominit;
    rx_comwake <= pulse_comwake;
    dev_reset <= pulse_reset;
    rx_signal_detect <= present;
    phy_ready <= ready_now;
    // The device loses the line as soon as the host starts OOB bursts, before they qualify
    // as a COMRESET or COMWAKE: its link layer sees no dwords from then on.
    dev_link_up <= ready_now && !tx_comreset && !tx_comwake;
  end

  // -----------------------------------------------------------------------------------------------
  // Datapath: strobes, delay lines, code-error injection
  // -----------------------------------------------------------------------------------------------
  slot_t              h2d_q                                         [$];
  slot_t              d2h_q                                         [$];
  int unsigned        scnt = 0;
  bit          [31:0] err_rng = 32'h2545_F491 ^ SEED ^ (PORT << 16);
  int unsigned        ack_code_err = 0;
  int unsigned        code_err_left = 0;
  bit                 mon_in_frame = 1'b0;
  bit                 mon_cont = 1'b0;
  int unsigned        mon_dw_idx = 0;
  bit                 mon_fis_hit = 1'b0;
  localparam bit [31:0] SCR_FIRST_MASK = 32'hC2D2_768D;

  function automatic int unsigned rate_div(bit [1:0] r);
    case (r)
      2'd2: return 1;
      2'd1: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic bit is_prim_dw(bit [7:0] byte0, bit [3:0] k);
    return k == CHARISK_PRIM && (byte0 == K28_5 || byte0 == K28_3);
  endfunction

  // Checks on the design's transmit dwords while the link is up.
  function automatic void check_tx(bit [31:0] d, bit [3:0] k);
    if (k == CHARISK_DATA) return;
    if (k != CHARISK_PRIM) model_err($sformatf("tx_charisk %04b with tx_data %08h", k, d));
    else if (d[7:0] != K28_5 && d[7:0] != K28_3)
      model_err($sformatf("tx_charisk 0001 with byte 0 %02h (not K28.5 or K28.3)", d[7:0]));
  endfunction

  // Decide whether the receive dword delivered now gets rx_code_err.
  function automatic bit code_err_pick(bit [31:0] d, bit [3:0] k);
    bit eligible;
    bit pick;
    pick = 1'b0;
    if (is_prim_dw(d[7:0], k)) begin
      if (d == PRIM_SOF) begin
        mon_in_frame = 1'b1;
        mon_dw_idx   = 0;
        mon_fis_hit  = 1'b0;
      end else if (d == PRIM_EOF || d == PRIM_SYNC) mon_in_frame = 1'b0;
      if (d == PRIM_CONT) mon_cont = 1'b1;
      else if (d != PRIM_ALIGN) mon_cont = 1'b0;
    end else if (mon_in_frame && !mon_cont) begin
      // Payload dword of a frame: the FIS type is byte 0 of the first, descrambled.
      if (mon_dw_idx == 0 && code_err_fis_type != 8'h00) begin
        mon_fis_hit = ((d ^ SCR_FIRST_MASK) & 32'hff) == 32'(code_err_fis_type);
      end
      if (mon_fis_hit && mon_dw_idx == code_err_fis_dw) begin
        mon_fis_hit = 1'b0;
        code_err_fis_type = 8'h00;
        pick = 1'b1;
      end
      mon_dw_idx++;
    end
    eligible = !code_err_in_frame || (mon_in_frame && !mon_cont && !is_prim_dw(d[7:0], k));
    if (code_err_left > 0) begin
      code_err_left--;
      if (code_err_left == 0) pick = 1'b1;
    end
    if (code_err_ppm != 0 && eligible) begin
      err_rng = rng_next(err_rng);
      if ((err_rng % 1_000_000) < code_err_ppm) pick = 1'b1;
    end
    return pick;
  endfunction

  always @(posedge phy_clk) begin
    bit                 strobe_next;
    int unsigned        div;
    slot_t              s;
    bit                 up;
    bit                 cerr;
    bit          [31:0] rd;
    up  = (st == P_READY);
    div = rate_div(rate_sel);
    if (rate_sel == 2'd3) model_err("rate_sel 3 is reserved");
    if (req_code_err != ack_code_err) begin
      ack_code_err  = req_code_err;
      code_err_left = code_err_in;
    end
    // Slot that ends now: take the design's and the drive's dwords.
    if (tx_ready) begin
      if (up) check_tx(tx_data, tx_charisk);
      h2d_q.push_back('{ok: up, data: tx_data, charisk: tx_charisk});
      d2h_q.push_back('{ok: up, data: dev_tx_data, charisk: dev_tx_charisk});
    end
    if (!up) begin
      h2d_q.delete();
      d2h_q.delete();
    end
    // Next slot.
    if (scnt + 1 >= div) scnt = 0;
    else scnt++;
    strobe_next = (scnt == 0);
    tx_ready   <= strobe_next;
    dev_strobe <= strobe_next;
    if (strobe_next) begin
      if (h2d_q.size() > link_delay) s = h2d_q.pop_front();
      else s = '{ok: 1'b0, data: PRIM_ALIGN, charisk: CHARISK_PRIM};
      dev_rx_valid   <= s.ok && up;
      dev_rx_data    <= s.data;
      dev_rx_charisk <= s.charisk;
      if (d2h_q.size() > link_delay) s = d2h_q.pop_front();
      else s = '{ok: 1'b0, data: PRIM_ALIGN, charisk: CHARISK_PRIM};
      cerr = 1'b0;
      rd   = s.data;
      if (s.ok && up) begin
        cerr = code_err_pick(s.data, s.charisk);
        if (cerr) begin
          code_err_count++;
          if (code_err_corrupt) begin
            err_rng = rng_next(err_rng);
            rd = rd ^ ((err_rng == 0) ? 32'h0000_0100 : err_rng);
          end
        end
      end
      rx_valid    <= s.ok && up;
      rx_data     <= rd;
      rx_charisk  <= s.charisk;
      rx_code_err <= cerr;
    end else begin
      dev_rx_valid <= 1'b0;
      rx_valid     <= 1'b0;
      rx_code_err  <= 1'b0;
    end
  end

  if (CLK_JITTER_PS >= CLK_HALF_PS) begin : g_bad_jitter
    $error("fa_phy_model: CLK_JITTER_PS must be below CLK_HALF_PS");
  end

  initial begin
    tx_ready = 1'b0;
    dev_strobe = 1'b0;
    rx_valid = 1'b0;
    rx_data = '0;
    rx_charisk = '0;
    rx_code_err = 1'b0;
    rx_cominit = 1'b0;
    rx_comwake = 1'b0;
    rx_signal_detect = 1'b0;
    phy_ready = 1'b0;
    dev_link_up = 1'b0;
    dev_reset = 1'b0;
    dev_rx_valid = 1'b0;
    dev_rx_data = '0;
    dev_rx_charisk = '0;
  end

  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on BLKSEQ */

endmodule
