// fa_port: one Serial ATA port. Instantiates the link domain (fa_oob, fa_link and the
// link-domain reset synchronizer), the clock crossing (fa_port_cdc: transport FIFOs, status
// and events) and the core-clock side (fa_port_core: scheduler, transport FSM, context
// table, DMA, received-FIS engine, error unit and the memory mux toward the arbiter).
//
// Domains: clk/rst_n (core) for fa_port_core, phy_clk with a reset synchronized here for
// fa_link and fa_oob; fa_port_cdc is the only module that touches both.
//
// Latency: no logic of its own but the OR of the two event sources; each unit states its own.
module fa_port
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // Register unit
    input  fa_port_reg2hw_t reg2hw_i,
    output fa_port_hw2reg_t hw2reg_o,
    input  logic            cap_sss_i, // strap (CAP.SSS), quasi-static

    // Toward fa_axi_arb: this port's channel set
    output logic                               arb_rd_req_valid_o,
    input  logic                               arb_rd_req_ready_i,
    output fa_mem_req_t                        arb_rd_req_o,
    input  logic                               arb_rd_valid_i,
    output logic                               arb_rd_ready_o,
    input  logic        [  CFG.axi_data_w-1:0] arb_rd_data_i,
    input  fa_resp_e                           arb_rd_resp_i,
    input  logic                               arb_rd_last_i,
    input  fa_tag_t                            arb_rd_tag_i,
    output logic                               arb_wr_req_valid_o,
    input  logic                               arb_wr_req_ready_i,
    output fa_mem_req_t                        arb_wr_req_o,
    output logic                               arb_wd_valid_o,
    input  logic                               arb_wd_ready_i,
    output logic        [  CFG.axi_data_w-1:0] arb_wd_data_o,
    output logic        [CFG.axi_data_w/8-1:0] arb_wd_strb_o,
    output logic                               arb_wd_last_o,
    input  logic                               arb_wc_valid_i,
    input  fa_resp_e                           arb_wc_resp_i,
    input  fa_tag_t                            arb_wc_tag_i,
    output logic                               arb_block_o,
    input  logic                               arb_blocked_i,
    input  logic                               arb_idle_i,

    // PHY, in phy_clk; arst_n is the block's asynchronous reset input (not the core-domain
    // synchronized one), synchronized here for the link domain
    input  logic       phy_clk,
    input  logic       arst_n,
    output fa_phy_tx_t phy_tx_o,
    input  fa_phy_rx_t phy_rx_i
);

  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned RX_ENTRIES = fa_rx_fifo_entries(CFG);
  localparam int unsigned TX_ENTRIES = fa_tx_fifo_entries(CFG);
  localparam int unsigned RX_CNT_W = $clog2(RX_ENTRIES) + 1;
  localparam int unsigned TX_CNT_W = $clog2(TX_ENTRIES) + 1;

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_port: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Signals between the domains and the units
  // ---------------------------------------------------------------------------------------
  // Core side of the clock crossing
  logic                         rx_valid;
  logic                         rx_ready;
  logic          [      DW-1:0] rx_data;
  fa_rx_meta_t                  rx_meta;
  logic          [RX_CNT_W-1:0] rx_avail;
  logic                         rx_frame_avail;
  logic                         tx_valid;
  logic                         tx_ready;
  logic          [      DW-1:0] tx_data;
  fa_tx_meta_t                  tx_meta;
  logic          [TX_CNT_W-1:0] tx_free;
  logic                         txs_valid;
  logic                         txs_ready;
  fa_tx_status_t                txs;
  fa_link_evt_t                 evt;
  fa_link_sts_t                 lsts;
  fa_link_ctl_t                 lctl;
  logic                         tx_flush;
  logic                         tx_flush_done;
  // Link side of the clock crossing, OOB and link layer
  logic                         lrx_valid;
  logic          [        31:0] lrx_data;
  logic                         lrx_sof;
  logic                         lrx_eof;
  fa_rx_status_t                lrx_status;
  logic                         lrx_overflow;
  logic                         lrx_hold;
  logic                         lrx_can_start;
  logic                         ltx_valid;
  logic                         ltx_ready;
  logic          [        31:0] ltx_data;
  logic                         ltx_sof;
  logic                         ltx_eof;
  logic                         ltx_abort;
  logic                         ltxs_valid;
  fa_tx_status_t                ltxs;
  fa_link_evt_t                 link_evt;
  fa_link_evt_t                 oob_evt;
  fa_link_evt_t                 levt;
  fa_link_sts_t                 llsts;
  fa_link_ctl_t                 llctl;
  logic                         oob_tx_en;
  logic          [        31:0] oob_tx_data;
  logic          [         3:0] oob_tx_charisk;
  logic                         phy_rdy;
  logic                         link_up;

  // ---------------------------------------------------------------------------------------
  // Link-domain reset
  // ---------------------------------------------------------------------------------------
  logic                         link_rst_n;

  // Taken from the primary reset, not from the core-domain synchronizer output: both assert
  // together, and the link-domain flops see the assertion even when the core synchronizer
  // starts out in reset (a reset that is low from time zero has no falling edge).
  fa_rst_sync u_link_rst (
      .clk     (phy_clk),
      .arst_n_i(arst_n),
      .rst_n_o (link_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Link domain: OOB and speed control, link layer
  // ---------------------------------------------------------------------------------------
  fa_oob #(
      .CFG(CFG)
  ) u_oob (
      .clk                   (phy_clk),
      .rst_n                 (link_rst_n),
      .sss_i                 (cap_sss_i),
      .phy_tx_comreset_o     (phy_tx_o.comreset),
      .phy_tx_comwake_o      (phy_tx_o.comwake),
      .phy_rate_sel_o        (phy_tx_o.rate_sel),
      .phy_rx_cominit_i      (phy_rx_i.cominit),
      .phy_rx_comwake_i      (phy_rx_i.comwake),
      .phy_rx_signal_detect_i(phy_rx_i.signal_detect),
      .phy_ready_i           (phy_rx_i.ready),
      .phy_rx_data_i         (phy_rx_i.data),
      .phy_rx_charisk_i      (phy_rx_i.charisk),
      .phy_rx_valid_i        (phy_rx_i.valid),
      .phy_tx_ready_i        (phy_rx_i.tx_ready),
      .oob_tx_en_o           (oob_tx_en),
      .oob_tx_data_o         (oob_tx_data),
      .oob_tx_charisk_o      (oob_tx_charisk),
      .phy_rdy_o             (phy_rdy),
      .link_up_i             (link_up),
      .lctl_i                (llctl),
      .lsts_o                (llsts),
      .evt_o                 (oob_evt)
  );

  fa_link #(
      .CFG(CFG)
  ) u_link (
      .clk              (phy_clk),
      .rst_n            (link_rst_n),
      .phy_tx_data_o    (phy_tx_o.data),
      .phy_tx_charisk_o (phy_tx_o.charisk),
      .phy_tx_ready_i   (phy_rx_i.tx_ready),
      .phy_rx_data_i    (phy_rx_i.data),
      .phy_rx_charisk_i (phy_rx_i.charisk),
      .phy_rx_valid_i   (phy_rx_i.valid),
      .phy_rx_code_err_i(phy_rx_i.code_err),
      .oob_tx_en_i      (oob_tx_en),
      .oob_tx_data_i    (oob_tx_data),
      .oob_tx_charisk_i (oob_tx_charisk),
      .phy_rdy_i        (phy_rdy),
      .link_up_o        (link_up),
      .lrx_valid_o      (lrx_valid),
      .lrx_data_o       (lrx_data),
      .lrx_sof_o        (lrx_sof),
      .lrx_eof_o        (lrx_eof),
      .lrx_status_o     (lrx_status),
      .lrx_overflow_i   (lrx_overflow),
      .lrx_hold_i       (lrx_hold),
      .lrx_can_start_i  (lrx_can_start),
      .ltx_valid_i      (ltx_valid),
      .ltx_ready_o      (ltx_ready),
      .ltx_data_i       (ltx_data),
      .ltx_sof_i        (ltx_sof),
      .ltx_eof_i        (ltx_eof),
      .ltx_abort_i      (ltx_abort),
      .ltxs_valid_o     (ltxs_valid),
      .ltxs_o           (ltxs),
      .evt_o            (link_evt)
  );

  assign levt = link_evt | oob_evt;

  // ---------------------------------------------------------------------------------------
  // Clock crossing: transport FIFOs, status and control synchronizers
  // ---------------------------------------------------------------------------------------
  fa_port_cdc #(
      .CFG(CFG)
  ) u_cdc (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid_o      (rx_valid),
      .rx_ready_i      (rx_ready),
      .rx_data_o       (rx_data),
      .rx_meta_o       (rx_meta),
      .rx_avail_o      (rx_avail),
      .rx_frame_avail_o(rx_frame_avail),
      .tx_valid_i      (tx_valid),
      .tx_ready_o      (tx_ready),
      .tx_data_i       (tx_data),
      .tx_meta_i       (tx_meta),
      .tx_free_o       (tx_free),
      .txs_valid_o     (txs_valid),
      .txs_ready_i     (txs_ready),
      .txs_o           (txs),
      .evt_o           (evt),
      .lsts_o          (lsts),
      .lctl_i          (lctl),
      .tx_flush_i      (tx_flush),
      .tx_flush_done_o (tx_flush_done),
      .link_clk        (phy_clk),
      .link_rst_n      (link_rst_n),
      .lrx_valid_i     (lrx_valid),
      .lrx_data_i      (lrx_data),
      .lrx_sof_i       (lrx_sof),
      .lrx_eof_i       (lrx_eof),
      .lrx_status_i    (lrx_status),
      .lrx_overflow_o  (lrx_overflow),
      .lrx_hold_o      (lrx_hold),
      .lrx_can_start_o (lrx_can_start),
      .ltx_valid_o     (ltx_valid),
      .ltx_ready_i     (ltx_ready),
      .ltx_data_o      (ltx_data),
      .ltx_sof_o       (ltx_sof),
      .ltx_eof_o       (ltx_eof),
      .ltx_abort_o     (ltx_abort),
      .ltxs_valid_i    (ltxs_valid),
      .ltxs_i          (ltxs),
      .levt_i          (levt),
      .lsts_i          (llsts),
      .lctl_o          (llctl)
  );

  // ---------------------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------------------
  fa_port_core #(
      .CFG(CFG)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg2hw_i          (reg2hw_i),
      .hw2reg_o          (hw2reg_o),
      .rx_valid_i        (rx_valid),
      .rx_ready_o        (rx_ready),
      .rx_data_i         (rx_data),
      .rx_meta_i         (rx_meta),
      .rx_avail_i        (rx_avail),
      .rx_frame_avail_i  (rx_frame_avail),
      .tx_valid_o        (tx_valid),
      .tx_ready_i        (tx_ready),
      .tx_data_o         (tx_data),
      .tx_meta_o         (tx_meta),
      .tx_free_i         (tx_free),
      .txs_valid_i       (txs_valid),
      .txs_ready_o       (txs_ready),
      .txs_i             (txs),
      .evt_i             (evt),
      .lsts_i            (lsts),
      .lctl_o            (lctl),
      .tx_flush_o        (tx_flush),
      .tx_flush_done_i   (tx_flush_done),
      .arb_rd_req_valid_o(arb_rd_req_valid_o),
      .arb_rd_req_ready_i(arb_rd_req_ready_i),
      .arb_rd_req_o      (arb_rd_req_o),
      .arb_rd_valid_i    (arb_rd_valid_i),
      .arb_rd_ready_o    (arb_rd_ready_o),
      .arb_rd_data_i     (arb_rd_data_i),
      .arb_rd_resp_i     (arb_rd_resp_i),
      .arb_rd_last_i     (arb_rd_last_i),
      .arb_rd_tag_i      (arb_rd_tag_i),
      .arb_wr_req_valid_o(arb_wr_req_valid_o),
      .arb_wr_req_ready_i(arb_wr_req_ready_i),
      .arb_wr_req_o      (arb_wr_req_o),
      .arb_wd_valid_o    (arb_wd_valid_o),
      .arb_wd_ready_i    (arb_wd_ready_i),
      .arb_wd_data_o     (arb_wd_data_o),
      .arb_wd_strb_o     (arb_wd_strb_o),
      .arb_wd_last_o     (arb_wd_last_o),
      .arb_wc_valid_i    (arb_wc_valid_i),
      .arb_wc_resp_i     (arb_wc_resp_i),
      .arb_wc_tag_i      (arb_wc_tag_i),
      .arb_block_o       (arb_block_o),
      .arb_blocked_i     (arb_blocked_i),
      .arb_idle_i        (arb_idle_i)
  );

`ifndef SYNTHESIS
  // The link-domain reset follows the asynchronous reset input without waiting for a clock.
  a_link_rst_follows :
  assert property (@(posedge phy_clk) !arst_n |-> !link_rst_n);
`endif

endmodule
