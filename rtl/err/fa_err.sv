// Error and recovery unit of one port.
//
// Function: maps link events (evt_i) and the port units' error events (err_evt_i, cmd_hbf_i,
// rfis_hbf_i, dma_hbd_i, dma_hbf_i) to PxSERR and PxIS set masks and to fatal events; runs the stop
// sequence (fa_err_stop) on a PxCMD.ST clear, a link loss or a COMINIT while running;
// drives PxCMD.CR/FR, the fatal level, the PxCMD.CLO pulse to fa_xport and the link
// controls (PxSCTL fields, PxCMD.SUD, reset toggle on GHC.HR).
// Latency: event to serr_set_o/is_set_o/fatal_o one cycle; CLO seen to clo_o one cycle;
// stop sequence steps one cycle each (see fa_err_stop).
// Handshakes: arb_block_o/arb_blocked_i before flush_o; tx_flush_o pulse answered by
// tx_flush_done_i; all set masks and clo_o/clo_clr_o are one-cycle pulses.
module fa_err
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Clock and reset
    input  logic                   clk,
    input  logic                   rst_n,
    // Registers
    /* verilator lint_off UNUSEDSIGNAL */  // only some register fields concern this unit
    input  fa_port_reg2hw_t        reg2hw_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [31:0] is_set_o,
    output logic            [31:0] serr_set_o,
    output logic            [31:0] ci_clr_o,
    output logic            [31:0] sact_clr_o,
    output logic                   cr_o,
    output logic                   fr_o,
    output logic                   clo_clr_o,
    output fa_link_ctl_t           lctl_o,
    // Link events and status (synchronized)
    /* verilator lint_off UNUSEDSIGNAL */  // link_reset, link_up: handled by fa_xport
    input  fa_link_evt_t           evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // status levels are reported by the register path
    input  fa_link_sts_t           lsts_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Core error events
    /* verilator lint_off UNUSEDSIGNAL */  // dev_err_pmp: one device is isolated by fa_fbs
    input  fa_err_evt_t            err_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   cmd_hbf_i,
    input  logic                   rfis_hbf_i,
    input  logic                   dma_hbd_i,
    input  logic                   dma_hbf_i,
    // Port control
    output logic                   clo_o,
    output logic                   fatal_o,
    output logic                   flush_o,
    input  logic                   idle_i,
    output logic                   tx_flush_o,
    input  logic                   tx_flush_done_i,
    // Arbiter
    output logic                   arb_block_o,
    input  logic                   arb_blocked_i,
    input  logic                   arb_idle_i
);

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_err: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Event map: PxSERR and PxIS bits, fatal events
  // ---------------------------------------------------------------------------------------
  logic [31:0] serr_d;
  logic [31:0] is_d;
  logic        fatal_evt;
  logic        link_stop;
  logic        hbf_any;
  logic        hbd_any;

  assign hbf_any   = err_evt_i.hbf || cmd_hbf_i || rfis_hbf_i || dma_hbf_i;
  assign hbd_any   = err_evt_i.hbd || dma_hbd_i;
  assign link_stop = evt_i.link_down || evt_i.cominit;

  // PxSERR: DIAG bits from the link, ERR and transport DIAG bits from the core events.
  always_comb begin
    serr_d = '0;
    serr_d[FA_SERR_DIAG_N] = evt_i.diag_n || evt_i.link_down;
    serr_d[FA_SERR_DIAG_I] = evt_i.diag_i;
    serr_d[FA_SERR_DIAG_W] = evt_i.diag_w;
    serr_d[FA_SERR_DIAG_B] = evt_i.diag_b;
    serr_d[FA_SERR_DIAG_D] = evt_i.diag_d;
    serr_d[FA_SERR_DIAG_C] = evt_i.diag_c;
    serr_d[FA_SERR_DIAG_H] = evt_i.diag_h || err_evt_i.tx_r_err;
    serr_d[FA_SERR_DIAG_S] = evt_i.diag_s;
    serr_d[FA_SERR_DIAG_X] = evt_i.diag_x || evt_i.cominit;
    serr_d[FA_SERR_DIAG_T] = err_evt_i.proto_err;
    serr_d[FA_SERR_DIAG_F] = err_evt_i.unknown_fis;
    serr_d[FA_SERR_ERR_P] = err_evt_i.proto_err;
    serr_d[FA_SERR_ERR_T]  = err_evt_i.rx_nondata_err || err_evt_i.rx_data_err ||
        err_evt_i.rx_overflow || err_evt_i.tx_r_err;
    serr_d[FA_SERR_ERR_C] = evt_i.link_down;
    serr_d[FA_SERR_ERR_I] = err_evt_i.tx_retry;
    serr_d[FA_SERR_ERR_M] = evt_i.recovered;
    serr_d[FA_SERR_ERR_E] = hbd_any || hbf_any;
  end

  // PxIS. TFES and UFS come with the completion actions of fa_xport.
  always_comb begin
    is_d = '0;
    is_d[FA_PXIS_PRCS] = evt_i.diag_n || evt_i.link_down;
    is_d[FA_PXIS_PCS] = evt_i.diag_x || evt_i.cominit;
    is_d[FA_PXIS_INFS] = err_evt_i.rx_nondata_err;
    is_d[FA_PXIS_IFS]  = err_evt_i.rx_data_err || err_evt_i.rx_overflow ||
        err_evt_i.tx_r_err || err_evt_i.proto_err;
    is_d[FA_PXIS_OFS] = err_evt_i.ovf;
    is_d[FA_PXIS_HBDS] = hbd_any;
    is_d[FA_PXIS_HBFS] = hbf_any;
  end

  // Fatal: IFS, OFS, HBDS, HBFS causes; a device error without FIS-based switching.
  assign fatal_evt = is_d[FA_PXIS_IFS] || is_d[FA_PXIS_OFS] || is_d[FA_PXIS_HBDS] ||
      is_d[FA_PXIS_HBFS] || (err_evt_i.dev_err && !reg2hw_i.fbs_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serr_set_o <= '0;
      is_set_o   <= '0;
    end else begin
      serr_set_o <= serr_d;
      is_set_o   <= is_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stop sequence
  // ---------------------------------------------------------------------------------------
  fa_err_stop #(
      .NS(CFG.num_slots)
  ) u_stop (
      .clk            (clk),
      .rst_n          (rst_n),
      .st_i           (reg2hw_i.st),
      .fre_i          (reg2hw_i.fre),
      .link_stop_i    (link_stop),
      .fatal_evt_i    (fatal_evt),
      .idle_i         (idle_i),
      .arb_blocked_i  (arb_blocked_i),
      .arb_idle_i     (arb_idle_i),
      .tx_flush_done_i(tx_flush_done_i),
      .arb_block_o    (arb_block_o),
      .flush_o        (flush_o),
      .tx_flush_o     (tx_flush_o),
      .ci_clr_o       (ci_clr_o),
      .sact_clr_o     (sact_clr_o),
      .cr_o           (cr_o),
      .fr_o           (fr_o),
      .fatal_o        (fatal_o)
  );

  // ---------------------------------------------------------------------------------------
  // PxCMD.CLO: one pulse per CLO write. The register holds CLO until clo_clr_o; the served
  // flag waits until CLO reads 0 so that the delayed clear gives no second pulse.
  // ---------------------------------------------------------------------------------------
  logic clo_served_q;
  logic clo_pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clo_served_q <= 1'b0;
      clo_pulse_q  <= 1'b0;
    end else begin
      clo_pulse_q  <= reg2hw_i.clo && !clo_served_q && !clo_pulse_q;
      clo_served_q <= reg2hw_i.clo && (clo_served_q || clo_pulse_q);
    end
  end

  assign clo_o     = clo_pulse_q;
  assign clo_clr_o = clo_pulse_q;

  // ---------------------------------------------------------------------------------------
  // Link controls: PxSCTL fields and the COMRESET toggle of GHC.HR
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lctl_o <= '0;
    end else begin
      lctl_o.det       <= reg2hw_i.sctl_det;
      lctl_o.spd       <= reg2hw_i.sctl_spd;
      lctl_o.ipm       <= reg2hw_i.sctl_ipm;
      lctl_o.sud       <= reg2hw_i.sud;
      lctl_o.reset_tgl <= lctl_o.reset_tgl ^ reg2hw_i.port_reset;
    end
  end

`ifndef SYNTHESIS
  // CLO pulses only while PxCMD.CLO is set, and once per CLO write: not again until the
  // register has read 0 (the clear reaches it a cycle later).
  logic a_clo_seen_q;  // a pulse was given since PxCMD.CLO last read 0

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_clo_seen_q <= 1'b0;
    end else begin
      a_clo_seen_q <= reg2hw_i.clo && (a_clo_seen_q || clo_o);
    end
  end

  a_clo_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) clo_o |-> $past(reg2hw_i.clo));
  a_clo_one_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) clo_o |-> !a_clo_seen_q);
  a_clo_once :
  assert property (@(posedge clk) disable iff (!rst_n) clo_o |=> !clo_o);
  // Set masks are pulses of one cycle per event.
  a_serr_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) serr_set_o != '0 |-> $past(serr_d != '0));
`endif

endmodule
