// OOB and speed control of one port (link domain).
//
// Function: host side of the Serial ATA OOB sequence and speed negotiation: COMRESET (at reset,
// on a change of lctl_i.reset_tgl, while PxSCTL.DET = 1), wait for COMINIT, COMWAKE, wait for
// COMWAKE, select the rate (highest allowed by PxSCTL.SPD, stepping down when the PHY does not
// lock), send D10.2 until ALIGNp arrives, send ALIGNp until three non-ALIGN primitives arrive,
// then hand the line to the link layer and raise phy_rdy_o. PxSCTL.DET = 4 takes the Phy
// offline; with staggered spin-up, PxCMD.SUD = 0 keeps the port listening (no COMRESET).
// Reports PxSSTS (lsts_o) and the OOB PxSERR events (evt_o).
//
// Latency: outputs are flops; PHY inputs are used in the cycle they arrive. Line changes
// (D10.2 to ALIGNp, ALIGNp to the link) happen only after cycles with phy_tx_ready_i, so every
// dword the PHY takes is whole and the ALIGNp count is even.
//
// Handshakes: none; lctl_i is a synchronized quasi-static bus, evt_o bits are one-cycle pulses.

module fa_oob
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    input  logic                clk,                     // phy_clk of the port
    input  logic                rst_n,                   // synchronized to clk
    input  logic                sss_i,                   // strap CAP.SSS (quasi-static)
    // PHY: OOB controls and status
    output logic                phy_tx_comreset_o,
    output logic                phy_tx_comwake_o,
    output logic         [ 1:0] phy_rate_sel_o,          // fa_rate_e
    input  logic                phy_rx_cominit_i,        // pulse
    input  logic                phy_rx_comwake_i,        // pulse
    input  logic                phy_rx_signal_detect_i,
    input  logic                phy_ready_i,
    // PHY: receive and transmit strobes
    input  logic         [31:0] phy_rx_data_i,
    input  logic         [ 3:0] phy_rx_charisk_i,
    input  logic                phy_rx_valid_i,
    input  logic                phy_tx_ready_i,
    // Link layer: transmit line while not ready
    output logic                oob_tx_en_o,
    output logic         [31:0] oob_tx_data_o,
    output logic         [ 3:0] oob_tx_charisk_o,
    output logic                phy_rdy_o,
    input  logic                link_up_i,
    // Control and status
    input  fa_link_ctl_t        lctl_i,
    output fa_link_sts_t        lsts_o,
    output fa_link_evt_t        evt_o
);

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_oob: invalid configuration");
  end

  // One down-counter serves every timed state: wide enough for the longest time.
  function automatic int unsigned max2(int unsigned lhs, int unsigned rhs);
    return (lhs > rhs) ? lhs : rhs;
  endfunction
  localparam int unsigned T_MAX = max2(
      max2(
          max2(
              CFG.comreset_cycles, CFG.comwake_cycles
          ),
          max2(
              CFG.cominit_timeout, CFG.comwake_timeout)
      ),
      max2(
          CFG.rate_timeout, CFG.align_timeout)
  );
  localparam int unsigned TW = $clog2(T_MAX + 1);
  localparam logic [TW-1:0] T_COMRESET = TW'(CFG.comreset_cycles);
  localparam logic [TW-1:0] T_COMWAKE = TW'(CFG.comwake_cycles);
  localparam logic [TW-1:0] T_STRAP = TW'(3);  // strap synchronizer latency plus one
  localparam logic [TW-1:0] T_CI_WAIT = TW'(CFG.cominit_timeout);
  localparam logic [TW-1:0] T_CW_WAIT = TW'(CFG.comwake_timeout);
  localparam logic [TW-1:0] T_RATE = TW'(CFG.rate_timeout);
  localparam logic [TW-1:0] T_ALIGN = TW'(CFG.align_timeout);
  localparam logic [1:0] NONALIGN_NEEDED = 2'd3;  // non-ALIGN primitives before PhyRdy
  localparam logic [3:0] SPD_GEN1 = 4'd1;
  localparam logic [3:0] SPD_GEN2 = 4'd2;
  localparam logic [3:0] SPD_NONE = 4'd0;  // PxSSTS.SPD: no negotiated speed
  localparam logic [3:0] SPD_OF_RATE = 4'd1;  // PxSSTS.SPD = rate code + 1
  localparam logic [3:0] IPM_NONE = 4'd0;  // PxSSTS.IPM: device not present or no link
  localparam logic [3:0] IPM_ACTIVE = 4'd1;  // PxSSTS.IPM: interface in active state

  typedef enum logic [3:0] {
    ST_RESET       = 4'd0,  // first cycle after rst_n
    ST_OFFLINE     = 4'd1,  // PxSCTL.DET = 4
    ST_COMRESET    = 4'd2,  // sending COMRESET
    ST_AWAIT_CI    = 4'd3,  // waiting for COMINIT
    ST_COMWAKE     = 4'd4,  // sending COMWAKE
    ST_AWAIT_CW    = 4'd5,  // waiting for COMWAKE
    ST_AWAIT_READY = 4'd6,  // waiting for the PHY to lock at rate_q
    ST_AWAIT_ALIGN = 4'd7,  // sending D10.2, waiting for ALIGNp
    ST_SEND_ALIGN  = 4'd8,  // sending ALIGNp, waiting for non-ALIGN primitives
    ST_READY       = 4'd9,  // PhyRdy: the link layer owns the line
    ST_LISTEN      = 4'd10  // staggered spin-up listen mode: PxCMD.SUD = 0
  } fa_oob_state_e;

  fa_oob_state_e          state_q;
  fa_oob_state_e          state_d;
  logic          [TW-1:0] timer_q;
  logic          [TW-1:0] timer_d;
  logic          [   1:0] rate_q;
  logic          [   1:0] rate_d;
  logic          [   1:0] max_rate;
  logic                   tgl_q;  // lctl_i.reset_tgl of the previous cycle
  logic                   cw_seen_q;  // COMWAKE arrived while we were still sending ours
  logic                   cw_seen_d;
  logic                   align_seen_q;  // ALIGNp received in AWAIT_ALIGN
  logic                   align_seen_d;
  logic          [   1:0] prim_cnt_q;  // non-ALIGN primitives received in SEND_ALIGN
  logic          [   1:0] prim_cnt_d;
  logic                   sent_odd_q;  // odd number of ALIGNp taken by the PHY
  logic                   sent_odd_d;
  logic                   expired;
  logic                   rx_align;
  logic                   rx_prim;
  logic                   rx_data;
  logic                   reset_req;
  logic                   offline_req;
  logic                   restart_cw;
  logic                   sss;  // strap CAP.SSS, synchronized
  logic                   sud;  // PxCMD.SUD; constant 1 without staggered spin-up
  logic                   sud_q;  // sud of the previous cycle
  logic                   listen_req;
  logic                   ci_seen_q;  // COMINIT received in LISTEN: device present
  logic                   ci_seen_d;
  logic                   lost_q;  // PhyRdy was lost in READY, no COMRESET since
  logic                   lost_d;
  logic                   comreset_entry;
  logic                   phy_rdy_q;
  logic                   ready_lost;
  logic                   send_align;  // next line content is ALIGNp
  fa_link_evt_t           evt_d;
  fa_link_evt_t           evt_q;
  fa_link_sts_t           lsts_d;
  fa_link_sts_t           lsts_q;

  // PxSCTL.IPM has no effect: link power management is not built.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   unused_ipm;
  assign unused_ipm = ^lctl_i.ipm;
  /* verilator lint_on UNUSEDSIGNAL */

  // The strap is stable from before reset release; RESET lasts until its synchronized copy
  // is valid.
  fa_sync_2ff #(
      .WIDTH(1)
  ) u_sss_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (sss_i),
      .q_o  (sss)
  );

  // ---------------------------------------------------------------------------------------
  // Receive decode and requests
  // ---------------------------------------------------------------------------------------
  always_comb begin
    rx_align = phy_rx_valid_i && (phy_rx_charisk_i == FA_PRIM_CHARISK) &&
        (phy_rx_data_i == FA_PRIM_ALIGN);
    rx_prim = phy_rx_valid_i && (phy_rx_charisk_i == FA_PRIM_CHARISK) &&
        (phy_rx_data_i != FA_PRIM_ALIGN);
    rx_data = phy_rx_valid_i && (phy_rx_charisk_i == FA_DATA_CHARISK);
    expired = (timer_q == '0);
    offline_req = (lctl_i.det == FA_DET_OFFLINE);
    sud = sss ? lctl_i.sud : 1'b1;
    // Listen mode while SUD = 0, unless software asks for a COMRESET (DET = 1) or offline.
    listen_req = !sud && (lctl_i.det != FA_SCTL_DET_COMRESET);
    reset_req = (lctl_i.reset_tgl != tgl_q) || (sud && !sud_q) ||
        ((lctl_i.det == FA_SCTL_DET_COMRESET) && (state_q != ST_COMRESET));
    unique case (lctl_i.spd)
      SPD_GEN1: max_rate = FA_RATE_GEN1;
      SPD_GEN2: max_rate = FA_RATE_GEN2;
      default:  max_rate = FA_RATE_GEN3;
    endcase
  end

  // A COMINIT during the wake-up sequence: the device restarted, answer it with COMWAKE.
  assign restart_cw = phy_rx_cominit_i && ((state_q == ST_COMWAKE) || (state_q == ST_AWAIT_CW) ||
      (state_q == ST_AWAIT_READY) || (state_q == ST_AWAIT_ALIGN) || (state_q == ST_SEND_ALIGN));

  // ---------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d        = state_q;
    timer_d        = expired ? timer_q : timer_q - TW'(1);
    rate_d         = rate_q;
    comreset_entry = 1'b0;
    unique case (state_q)
      ST_RESET: begin
        // Wait for the synchronized strap, then COMRESET (or LISTEN, see the overrides).
        if (expired) begin
          comreset_entry = 1'b1;
        end
      end
      ST_OFFLINE: begin
        if (!offline_req) begin
          comreset_entry = 1'b1;
        end
      end
      ST_COMRESET: begin
        // DET = 1 holds COMRESET; the counter guarantees the minimum length.
        if (expired && (lctl_i.det != FA_SCTL_DET_COMRESET)) begin
          state_d = ST_AWAIT_CI;
          timer_d = T_CI_WAIT;
        end
      end
      ST_AWAIT_CI: begin
        if (phy_rx_cominit_i) begin
          state_d = ST_COMWAKE;
          timer_d = T_COMWAKE;
        end else if (expired) begin
          comreset_entry = 1'b1;
        end
      end
      ST_COMWAKE: begin
        if (expired) begin
          state_d = ST_AWAIT_CW;
          timer_d = T_CW_WAIT;
        end
      end
      ST_AWAIT_CW: begin
        if (phy_rx_comwake_i || cw_seen_q) begin
          state_d = ST_AWAIT_READY;
          timer_d = T_RATE;
        end else if (expired) begin
          comreset_entry = 1'b1;
        end
      end
      ST_AWAIT_READY: begin
        if (phy_ready_i) begin
          state_d = ST_AWAIT_ALIGN;
          timer_d = T_ALIGN;
        end else if (expired) begin
          // No lock at this rate: one step down (Gen1 wraps to the top) and a new COMRESET.
          comreset_entry = 1'b1;
        end
      end
      ST_AWAIT_ALIGN: begin
        if (!phy_ready_i) begin
          state_d = ST_AWAIT_READY;
          timer_d = T_RATE;
        end else if (expired) begin
          comreset_entry = 1'b1;
        end else if (phy_tx_ready_i && (align_seen_q || rx_align)) begin
          state_d = ST_SEND_ALIGN;
        end
      end
      ST_SEND_ALIGN: begin
        if (!phy_ready_i) begin
          state_d = ST_AWAIT_READY;
          timer_d = T_RATE;
        end else if (expired) begin
          comreset_entry = 1'b1;
        end else if (phy_tx_ready_i && sent_odd_q && (prim_cnt_q == NONALIGN_NEEDED)) begin
          // The ALIGNp taken now makes the count even.
          state_d = ST_READY;
        end
      end
      ST_LISTEN: begin
        // Left only through the overrides below (SUD set, DET = 1 or DET = 4).
      end
      ST_READY: begin
        if (phy_rx_cominit_i) begin
          state_d = ST_COMWAKE;
          timer_d = T_COMWAKE;
          rate_d  = max_rate;
        end else if (!phy_ready_i) begin
          state_d = ST_AWAIT_READY;
          timer_d = T_RATE;
        end
      end
      default: comreset_entry = 1'b1;
    endcase

    // Rate for the next attempt: one step down after a lock timeout, else the top rate.
    if (comreset_entry) begin
      if ((state_q == ST_AWAIT_READY) && (rate_q != FA_RATE_GEN1)) begin
        rate_d = rate_q - 2'd1;
      end else begin
        rate_d = max_rate;
      end
    end
    // The device is alive: a COMINIT beats a timeout of the same cycle.
    if (restart_cw) begin
      comreset_entry = 1'b0;
      state_d = ST_COMWAKE;
      timer_d = T_COMWAKE;
      rate_d = max_rate;
    end
    // Overrides: software reset requests, then offline.
    if (reset_req) begin
      comreset_entry = 1'b1;
      rate_d = max_rate;
    end
    if (comreset_entry) begin
      state_d = ST_COMRESET;
      timer_d = T_COMRESET;
    end
    if (listen_req) begin
      comreset_entry = 1'b0;
      state_d = ST_LISTEN;
      timer_d = '0;
      rate_d = max_rate;
    end
    if (offline_req) begin
      comreset_entry = 1'b0;
      state_d = ST_OFFLINE;
      timer_d = '0;
    end
  end

  // Flags of the wait states, the listen mode and the link loss.
  always_comb begin
    ci_seen_d = (state_q == ST_LISTEN) && (state_d == ST_LISTEN) && (ci_seen_q || phy_rx_cominit_i);
    lost_d = lost_q || ready_lost;
    if ((state_d == ST_COMRESET) || (state_d == ST_OFFLINE) || (state_d == ST_LISTEN) ||
        (state_d == ST_READY)) begin
      lost_d = 1'b0;
    end
  end

  always_comb begin
    cw_seen_d = (state_q == ST_COMWAKE) && (cw_seen_q || phy_rx_comwake_i);
    align_seen_d = (state_q == ST_AWAIT_ALIGN) && (state_d == ST_AWAIT_ALIGN) &&
        (align_seen_q || rx_align);
    prim_cnt_d = '0;
    sent_odd_d = 1'b0;
    if ((state_q == ST_SEND_ALIGN) && (state_d == ST_SEND_ALIGN)) begin
      // Counts back-to-back non-ALIGN primitives (ALIGNp skipped); sticky once complete, so
      // the release can wait for the ALIGNp count to become even.
      prim_cnt_d = prim_cnt_q;
      if (prim_cnt_q != NONALIGN_NEEDED) begin
        if (rx_data) begin
          prim_cnt_d = '0;
        end else if (rx_prim) begin
          prim_cnt_d = prim_cnt_q + 2'd1;
        end
      end
      sent_odd_d = sent_odd_q ^ phy_tx_ready_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_RESET;
      timer_q      <= T_STRAP;
      rate_q       <= FA_RATE_GEN3;
      tgl_q        <= 1'b0;
      cw_seen_q    <= 1'b0;
      align_seen_q <= 1'b0;
      prim_cnt_q   <= '0;
      sent_odd_q   <= 1'b0;
      sud_q        <= 1'b1;
      ci_seen_q    <= 1'b0;
      lost_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      timer_q      <= timer_d;
      rate_q       <= rate_d;
      tgl_q        <= lctl_i.reset_tgl;
      cw_seen_q    <= cw_seen_d;
      align_seen_q <= align_seen_d;
      prim_cnt_q   <= prim_cnt_d;
      sent_odd_q   <= sent_odd_d;
      sud_q        <= sud;
      ci_seen_q    <= ci_seen_d;
      lost_q       <= lost_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs (flops)
  // ---------------------------------------------------------------------------------------
  assign ready_lost = (state_q == ST_READY) && !phy_ready_i;
  assign send_align = (state_d == ST_SEND_ALIGN) || (state_d == ST_OFFLINE) ||
      (state_d == ST_LISTEN);

  always_comb begin
    evt_d            = '0;
    evt_d.link_reset = comreset_entry;
    evt_d.diag_x     = phy_rx_cominit_i && (state_q != ST_OFFLINE);
    evt_d.cominit    = phy_rx_cominit_i && (state_q == ST_READY);
    evt_d.diag_w     = phy_rx_comwake_i && (state_q != ST_OFFLINE);
    evt_d.diag_n     = (state_d == ST_READY) != phy_rdy_q;
    evt_d.link_down  = ready_lost;
    // Communication regained after a loss without a COMRESET (the ready_lost of this
    // cycle leaves READY, so the flag and the entry cannot belong to the same loss).
    evt_d.recovered  = lost_q && (state_d == ST_READY) && (state_q != ST_READY);

    lsts_d           = '0;
    if (state_d == ST_OFFLINE) begin
      lsts_d.det = FA_DET_OFFLINE;
    end else if (state_d == ST_READY) begin
      lsts_d.det = FA_DET_ESTABLISHED;
    end else if (phy_rx_signal_detect_i || ci_seen_d) begin
      lsts_d.det = FA_DET_PRESENT;
    end else begin
      lsts_d.det = FA_DET_NONE;
    end
    lsts_d.spd     = (state_d == ST_READY) ? {2'b00, rate_d} + SPD_OF_RATE : SPD_NONE;
    lsts_d.ipm     = (state_d == ST_READY) ? IPM_ACTIVE : IPM_NONE;
    lsts_d.present = phy_rx_signal_detect_i;
    lsts_d.up      = link_up_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rdy_q         <= 1'b0;
      phy_tx_comreset_o <= 1'b0;
      phy_tx_comwake_o  <= 1'b0;
      phy_rate_sel_o    <= FA_RATE_GEN3;
      oob_tx_en_o       <= 1'b1;
      oob_tx_data_o     <= FA_D10_2_DWORD;
      oob_tx_charisk_o  <= FA_DATA_CHARISK;
      evt_q             <= '0;
      lsts_q            <= '0;
    end else begin
      phy_rdy_q         <= (state_d == ST_READY);
      phy_tx_comreset_o <= (state_d == ST_COMRESET);
      phy_tx_comwake_o  <= (state_d == ST_COMWAKE);
      phy_rate_sel_o    <= rate_d;
      oob_tx_en_o       <= (state_d != ST_READY);
      // ALIGNp also while offline: the PHY interface has no electrical-idle control, and an
      // ALIGNp stream carries nothing a device could take for data.
      oob_tx_data_o     <= send_align ? FA_PRIM_ALIGN : FA_D10_2_DWORD;
      oob_tx_charisk_o  <= send_align ? FA_PRIM_CHARISK : FA_DATA_CHARISK;
      evt_q             <= evt_d;
      lsts_q            <= lsts_d;
    end
  end

  assign phy_rdy_o = phy_rdy_q;
  assign evt_o     = evt_q;
  assign lsts_o    = lsts_q;

`ifndef SYNTHESIS
  localparam logic [1:0] RATE_ILLEGAL = 2'd3;  // no fa_rate_e value
  a_burst_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(phy_tx_comreset_o && phy_tx_comwake_o));
  // The link layer gets the line only at the end of the ALIGNp exchange, with the PHY locked
  // and the three non-ALIGN primitives seen.
  a_rdy_after_align :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_rdy_o
  ) |-> $past(
      (state_q == ST_SEND_ALIGN) && (prim_cnt_q == NONALIGN_NEEDED) && phy_ready_i
  ));
  a_rdy_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(phy_rdy_o) |-> $past(phy_tx_ready_i));
  a_align_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_q == ST_SEND_ALIGN
  ) |-> $past(
      phy_tx_ready_i
  ));
  // PxSSTS: communication established only with the PHY locked; SPD and IPM report a speed
  // and the active state exactly then.
  a_det_phy_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (lsts_o.det == FA_DET_ESTABLISHED) |-> $past(
      phy_ready_i
  ));
  a_spd_with_det :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lsts_o.det == FA_DET_ESTABLISHED) ? ((lsts_o.spd >= SPD_GEN1) &&
      (lsts_o.spd <= SPD_OF_RATE + 4'(FA_RATE_GEN3)) && (lsts_o.ipm == IPM_ACTIVE)) :
      ((lsts_o.spd == SPD_NONE) && (lsts_o.ipm == IPM_NONE)));
  // No COMRESET while listening; ERR.M only on a return to READY.
  a_listen_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_LISTEN) |-> !phy_tx_comreset_o && !phy_tx_comwake_o);
  a_recovered_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evt_o.recovered |-> phy_rdy_o);
  a_rate_legal :
  assert property (@(posedge clk) disable iff (!rst_n) phy_rate_sel_o != RATE_ILLEGAL);
  a_evt_oob_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(evt_o.diag_i || evt_o.diag_b || evt_o.diag_d || evt_o.diag_c || evt_o.diag_h ||
        evt_o.diag_s || evt_o.link_up));
`endif

endmodule
