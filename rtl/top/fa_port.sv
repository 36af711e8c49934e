// fa_port: one Serial ATA port. Instantiates the per-port units and the glue between them:
// the receive-FIFO read port shared by fa_xport (headers, non-data FISes) and fa_dma (Data
// FIS payloads), the transmit-FIFO write port shared the same way, the OR of the units'
// register set/clear masks into one hw2reg, and the link-domain reset synchronizer.
//
// Domains: clk/rst_n (core) for every unit but fa_link and fa_oob, which run on phy_clk with
// a reset synchronized here; fa_port_cdc is the only module that touches both.
//
// Latency: the glue is combinational; each unit states its own.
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
  // Link-domain reset
  // ---------------------------------------------------------------------------------------
  logic link_rst_n;

  // Taken from the primary reset, not from the core-domain synchronizer output: both assert
  // together, and the link-domain flops see the assertion even when the core synchronizer
  // starts out in reset (a reset that is low from time zero has no falling edge).
  fa_rst_sync u_link_rst (
      .clk     (phy_clk),
      .arst_n_i(arst_n),
      .rst_n_o (link_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Signals between the units
  // ---------------------------------------------------------------------------------------
  // Receive FIFO, core side
  logic                              rx_valid;
  logic                              rx_ready;
  logic           [          DW-1:0] rx_data;
  fa_rx_meta_t                       rx_meta;
  logic           [    RX_CNT_W-1:0] rx_avail;
  logic                              rx_frame_avail;
  logic                              rx_sel_dma;
  logic                              xport_rx_ready;
  logic                              dma_rx_ready;
  // Transmit FIFO, core side
  logic                              tx_valid;
  logic                              tx_ready;
  logic           [          DW-1:0] tx_data;
  fa_tx_meta_t                       tx_meta;
  logic           [    TX_CNT_W-1:0] tx_free;
  logic                              tx_sel_dma;
  logic                              xport_tx_valid;
  logic           [          DW-1:0] xport_tx_data;
  fa_tx_meta_t                       xport_tx_meta;
  logic                              dma_tx_valid;
  logic           [          DW-1:0] dma_tx_data;
  fa_tx_meta_t                       dma_tx_meta;
  // Transmit status, events, link status and control (core side)
  logic                              txs_valid;
  logic                              txs_ready;
  fa_tx_status_t                     txs;
  fa_link_evt_t                      evt;
  fa_link_sts_t                      lsts;
  fa_link_ctl_t                      lctl;
  logic                              tx_flush;
  logic                              tx_flush_done;
  // Link side
  logic                              lrx_valid;
  logic           [            31:0] lrx_data;
  logic                              lrx_sof;
  logic                              lrx_eof;
  fa_rx_status_t                     lrx_status;
  logic                              lrx_overflow;
  logic                              lrx_hold;
  logic                              lrx_can_start;
  logic                              ltx_valid;
  logic                              ltx_ready;
  logic           [            31:0] ltx_data;
  logic                              ltx_sof;
  logic                              ltx_eof;
  logic                              ltx_abort;
  logic                              ltxs_valid;
  fa_tx_status_t                     ltxs;
  fa_link_evt_t                      link_evt;
  fa_link_evt_t                      oob_evt;
  fa_link_evt_t                      levt;
  fa_link_sts_t                      llsts;
  fa_link_ctl_t                      llctl;
  logic                              oob_tx_en;
  logic           [            31:0] oob_tx_data;
  logic           [             3:0] oob_tx_charisk;
  logic                              phy_rdy;
  logic                              link_up;
  // Scheduler and transport
  logic                              desc_valid;
  logic                              desc_ready;
  fa_cmd_desc_t                      desc;
  logic                              cfis_rd_buf;
  logic           [             3:0] cfis_rd_beat;
  logic           [          DW-1:0] cfis_rd_data;
  logic                              cfis_release;
  logic           [   FA_SLOT_W-1:0] sinfo_slot;
  fa_slot_info_t                     sinfo;
  logic                              dev_release;
  logic           [    FA_PMP_W-1:0] dev_release_ctx;
  logic           [  FA_MAX_CTX-1:0] dev_block;
  logic           [FA_MAX_SLOTS-1:0] cmd_dec_clr;
  logic           [             4:0] cmd_ccs;
  logic                              cmd_hbf;
  // Context table
  logic           [    FA_PMP_W-1:0] ctx_rd_idx;
  fa_ctx_t                           ctx_rd;
  logic                              ctx_wr;
  logic           [    FA_PMP_W-1:0] ctx_wr_idx;
  fa_ctx_t                           ctx_wr_data;
  logic                              fbs_sde_set;
  logic           [    FA_PMP_W-1:0] fbs_dwe;
  logic                              fbs_dec_clr;
  logic           [FA_MAX_SLOTS-1:0] fbs_dec_slot_clr;
  logic           [  FA_MAX_CTX-1:0] fbs_ctx_error;
  // DMA engine
  logic                              dcmd_valid;
  logic                              dcmd_ready;
  fa_dma_cmd_t                       dcmd;
  logic                              drsp_valid;
  fa_dma_rsp_t                       drsp;
  logic                              dma_dps;
  // Received-FIS engine
  logic                              rreq_valid;
  logic                              rreq_ready;
  fa_rfis_req_t                      rreq;
  logic                              cpl_valid;
  fa_cpl_action_t                    cpl;
  logic                              rfis_hbf;
  logic                              dma_hbd;
  logic                              dma_hbf;
  // Error unit
  fa_err_evt_t                       err_evt;
  logic                              clo;
  logic                              fatal;
  logic                              flush;
  logic                              units_idle;
  logic           [            31:0] err_is_set;
  logic           [            31:0] err_serr_set;
  logic           [            31:0] err_ci_clr;
  logic           [            31:0] err_sact_clr;
  logic                              err_cr;
  logic                              err_fr;
  logic                              err_clo_clr;
  // Idle flags
  logic                              cmd_idle;
  logic                              xport_idle;
  logic                              xport_dispatch;
  logic                              dma_idle;
  logic                              rfis_idle;
  logic                              mux_idle;
  // Memory channels of the sources
  logic                              cmd_rd_req_valid;
  logic                              cmd_rd_req_ready;
  fa_mem_req_t                       cmd_rd_req;
  logic                              cmd_rd_valid;
  logic                              dma_rd_req_valid;
  logic                              dma_rd_req_ready;
  fa_mem_req_t                       dma_rd_req;
  logic                              dma_rd_valid;
  logic           [          DW-1:0] rd_data;
  fa_resp_e                          rd_resp;
  logic                              rd_last;
  fa_tag_t                           rd_tag;
  logic                              dma_wr_req_valid;
  logic                              dma_wr_req_ready;
  fa_mem_req_t                       dma_wr_req;
  logic                              dma_wd_valid;
  logic                              dma_wd_ready;
  logic           [          DW-1:0] dma_wd_data;
  logic           [        DW/8-1:0] dma_wd_strb;
  logic                              dma_wd_last;
  logic                              dma_wc_valid;
  logic                              fis_wr_req_valid;
  logic                              fis_wr_req_ready;
  fa_mem_req_t                       fis_wr_req;
  logic                              fis_wd_valid;
  logic                              fis_wd_ready;
  logic           [          DW-1:0] fis_wd_data;
  logic           [        DW/8-1:0] fis_wd_strb;
  logic                              fis_wd_last;
  logic                              fis_wc_valid;
  fa_resp_e                          wc_resp;
  fa_tag_t                           wc_tag;
  logic           [   FA_WSEQ_W-1:0] wseq_acc;
  logic           [   FA_WSEQ_W-1:0] wseq_done;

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

  // Receive FIFO read port: fa_dma while rx_sel_dma, fa_xport otherwise.
  assign rx_ready = rx_sel_dma ? dma_rx_ready : xport_rx_ready;

  // Transmit FIFO write port: fa_dma while tx_sel_dma, fa_xport otherwise.
  assign tx_valid = tx_sel_dma ? dma_tx_valid : xport_tx_valid;
  assign tx_data  = tx_sel_dma ? dma_tx_data : xport_tx_data;
  assign tx_meta  = tx_sel_dma ? dma_tx_meta : xport_tx_meta;

  // ---------------------------------------------------------------------------------------
  // Core side: scheduler, transport FSM, context table, DMA, received FIS, errors
  // ---------------------------------------------------------------------------------------
  fa_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg2hw_i         (reg2hw_i),
      .ccs_o            (cmd_ccs),
      .rd_req_valid_o   (cmd_rd_req_valid),
      .rd_req_ready_i   (cmd_rd_req_ready),
      .rd_req_o         (cmd_rd_req),
      .rd_valid_i       (cmd_rd_valid),
      .rd_data_i        (rd_data),
      .rd_resp_i        (rd_resp),
      .rd_last_i        (rd_last),
      .rd_tag_i         (rd_tag),
      .desc_valid_o     (desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (desc),
      .cfis_rd_buf_i    (cfis_rd_buf),
      .cfis_rd_beat_i   (cfis_rd_beat),
      .cfis_rd_data_o   (cfis_rd_data),
      .cfis_release_i   (cfis_release),
      .sinfo_slot_i     (sinfo_slot),
      .sinfo_o          (sinfo),
      .dev_release_i    (dev_release),
      .dev_release_ctx_i(dev_release_ctx),
      .dev_block_i      (dev_block | fbs_ctx_error),
      .cpl_ci_clr_i     (cpl_valid ? cpl.ci_clr : '0),
      .cpl_sact_clr_i   (cpl_valid ? cpl.sact_clr : '0),
      .dec_clr_o        (cmd_dec_clr),
      .flush_i          (flush),
      .fatal_i          (fatal),
      .idle_o           (cmd_idle),
      .hbf_o            (cmd_hbf)
  );

  fa_xport #(
      .CFG(CFG)
  ) u_xport (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg2hw_i         (reg2hw_i),
      .rx_valid_i       (rx_valid && !rx_sel_dma),
      .rx_ready_o       (xport_rx_ready),
      .rx_data_i        (rx_data),
      .rx_meta_i        (rx_meta),
      .rx_sel_dma_o     (rx_sel_dma),
      .tx_valid_o       (xport_tx_valid),
      .tx_ready_i       (tx_ready && !tx_sel_dma),
      .tx_data_o        (xport_tx_data),
      .tx_meta_o        (xport_tx_meta),
      .tx_sel_dma_o     (tx_sel_dma),
      .txs_valid_i      (txs_valid),
      .txs_ready_o      (txs_ready),
      .txs_i            (txs),
      .evt_i            (evt),
      .lsts_i           (lsts),
      .desc_valid_i     (desc_valid),
      .desc_ready_o     (desc_ready),
      .desc_i           (desc),
      .cfis_rd_buf_o    (cfis_rd_buf),
      .cfis_rd_beat_o   (cfis_rd_beat),
      .cfis_rd_data_i   (cfis_rd_data),
      .cfis_release_o   (cfis_release),
      .sinfo_slot_o     (sinfo_slot),
      .sinfo_i          (sinfo),
      .dev_release_o    (dev_release),
      .dev_release_ctx_o(dev_release_ctx),
      .dev_block_o      (dev_block),
      .ctx_rd_idx_o     (ctx_rd_idx),
      .ctx_rd_i         (ctx_rd),
      .ctx_wr_o         (ctx_wr),
      .ctx_wr_idx_o     (ctx_wr_idx),
      .ctx_wr_data_o    (ctx_wr_data),
      .dcmd_valid_o     (dcmd_valid),
      .dcmd_ready_i     (dcmd_ready),
      .dcmd_o           (dcmd),
      .drsp_valid_i     (drsp_valid),
      .drsp_i           (drsp),
      .rreq_valid_o     (rreq_valid),
      .rreq_ready_i     (rreq_ready),
      .rreq_o           (rreq),
      .err_evt_o        (err_evt),
      .clo_i            (clo),
      .flush_i          (flush),
      .fatal_i          (fatal),
      .idle_o           (xport_idle),
      .dispatch_o       (xport_dispatch)
  );

  fa_fbs #(
      .CFG(CFG)
  ) u_fbs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg2hw_i        (reg2hw_i),
      .sde_set_o       (fbs_sde_set),
      .dwe_o           (fbs_dwe),
      .dec_clr_o       (fbs_dec_clr),
      .rd_idx_i        (ctx_rd_idx),
      .rd_data_o       (ctx_rd),
      .wr_en_i         (ctx_wr),
      .wr_idx_i        (ctx_wr_idx),
      .wr_data_i       (ctx_wr_data),
      .xport_dispatch_i(xport_dispatch),
      .wseq_acc_i      (wseq_acc),
      .wseq_done_i     (wseq_done),
      .dec_slot_clr_o  (fbs_dec_slot_clr),
      .ctx_error_o     (fbs_ctx_error),
      .flush_i         (flush)
  );

  fa_dma #(
      .CFG(CFG)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg2hw_i        (reg2hw_i),
      .dcmd_valid_i    (dcmd_valid),
      .dcmd_ready_o    (dcmd_ready),
      .dcmd_i          (dcmd),
      .drsp_valid_o    (drsp_valid),
      .drsp_o          (drsp),
      .rx_valid_i      (rx_valid && rx_sel_dma),
      .rx_ready_o      (dma_rx_ready),
      .rx_data_i       (rx_data),
      .rx_meta_i       (rx_meta),
      .rx_avail_i      (rx_avail),
      .rx_frame_avail_i(rx_frame_avail),
      .tx_valid_o      (dma_tx_valid),
      .tx_ready_i      (tx_ready && tx_sel_dma),
      .tx_data_o       (dma_tx_data),
      .tx_meta_o       (dma_tx_meta),
      .tx_free_i       (tx_free),
      .rd_req_valid_o  (dma_rd_req_valid),
      .rd_req_ready_i  (dma_rd_req_ready),
      .rd_req_o        (dma_rd_req),
      .rd_valid_i      (dma_rd_valid),
      .rd_data_i       (rd_data),
      .rd_resp_i       (rd_resp),
      .rd_last_i       (rd_last),
      .rd_tag_i        (rd_tag),
      .wr_req_valid_o  (dma_wr_req_valid),
      .wr_req_ready_i  (dma_wr_req_ready),
      .wr_req_o        (dma_wr_req),
      .wd_valid_o      (dma_wd_valid),
      .wd_ready_i      (dma_wd_ready),
      .wd_data_o       (dma_wd_data),
      .wd_strb_o       (dma_wd_strb),
      .wd_last_o       (dma_wd_last),
      .wc_valid_i      (dma_wc_valid),
      .wc_resp_i       (wc_resp),
      .wc_tag_i        (wc_tag),
      .wseq_acc_i      (wseq_acc),
      .wseq_done_i     (wseq_done),
      .dps_o           (dma_dps),
      .hbd_o           (dma_hbd),
      .hbf_o           (dma_hbf),
      .flush_i         (flush),
      .idle_o          (dma_idle)
  );

  fa_rfis #(
      .CFG(CFG)
  ) u_rfis (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg2hw_i      (reg2hw_i),
      .rreq_valid_i  (rreq_valid),
      .rreq_ready_o  (rreq_ready),
      .rreq_i        (rreq),
      .wr_req_valid_o(fis_wr_req_valid),
      .wr_req_ready_i(fis_wr_req_ready),
      .wr_req_o      (fis_wr_req),
      .wd_valid_o    (fis_wd_valid),
      .wd_ready_i    (fis_wd_ready),
      .wd_data_o     (fis_wd_data),
      .wd_strb_o     (fis_wd_strb),
      .wd_last_o     (fis_wd_last),
      .wc_valid_i    (fis_wc_valid),
      .wc_resp_i     (wc_resp),
      .wc_tag_i      (wc_tag),
      .wseq_acc_i    (wseq_acc),
      .wseq_done_i   (wseq_done),
      .wr_err_i      (dma_hbd || dma_hbf),
      .cpl_valid_o   (cpl_valid),
      .cpl_o         (cpl),
      .hbf_o         (rfis_hbf),
      .flush_i       (flush),
      .idle_o        (rfis_idle)
  );

  assign units_idle = cmd_idle && xport_idle && dma_idle && rfis_idle && mux_idle;

  fa_err #(
      .CFG(CFG)
  ) u_err (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg2hw_i       (reg2hw_i),
      .is_set_o       (err_is_set),
      .serr_set_o     (err_serr_set),
      .ci_clr_o       (err_ci_clr),
      .sact_clr_o     (err_sact_clr),
      .cr_o           (err_cr),
      .fr_o           (err_fr),
      .clo_clr_o      (err_clo_clr),
      .lctl_o         (lctl),
      .evt_i          (evt),
      .lsts_i         (lsts),
      .err_evt_i      (err_evt),
      .cmd_hbf_i      (cmd_hbf),
      .rfis_hbf_i     (rfis_hbf),
      .dma_hbd_i      (dma_hbd),
      .dma_hbf_i      (dma_hbf),
      .clo_o          (clo),
      .fatal_o        (fatal),
      .flush_o        (flush),
      .idle_i         (units_idle),
      .tx_flush_o     (tx_flush),
      .tx_flush_done_i(tx_flush_done),
      .arb_block_o    (arb_block_o),
      .arb_blocked_i  (arb_blocked_i),
      .arb_idle_i     (arb_idle_i)
  );

  // ---------------------------------------------------------------------------------------
  // Memory requests of the port's units toward the arbiter
  // ---------------------------------------------------------------------------------------
  fa_port_mem_mux #(
      .CFG(CFG)
  ) u_mux (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_rd_req_valid_i(cmd_rd_req_valid),
      .cmd_rd_req_ready_o(cmd_rd_req_ready),
      .cmd_rd_req_i      (cmd_rd_req),
      .cmd_rd_valid_o    (cmd_rd_valid),
      .dma_rd_req_valid_i(dma_rd_req_valid),
      .dma_rd_req_ready_o(dma_rd_req_ready),
      .dma_rd_req_i      (dma_rd_req),
      .dma_rd_valid_o    (dma_rd_valid),
      .rd_data_o         (rd_data),
      .rd_resp_o         (rd_resp),
      .rd_last_o         (rd_last),
      .rd_tag_o          (rd_tag),
      .dma_wr_req_valid_i(dma_wr_req_valid),
      .dma_wr_req_ready_o(dma_wr_req_ready),
      .dma_wr_req_i      (dma_wr_req),
      .dma_wd_valid_i    (dma_wd_valid),
      .dma_wd_ready_o    (dma_wd_ready),
      .dma_wd_data_i     (dma_wd_data),
      .dma_wd_strb_i     (dma_wd_strb),
      .dma_wd_last_i     (dma_wd_last),
      .dma_wc_valid_o    (dma_wc_valid),
      .fis_wr_req_valid_i(fis_wr_req_valid),
      .fis_wr_req_ready_o(fis_wr_req_ready),
      .fis_wr_req_i      (fis_wr_req),
      .fis_wd_valid_i    (fis_wd_valid),
      .fis_wd_ready_o    (fis_wd_ready),
      .fis_wd_data_i     (fis_wd_data),
      .fis_wd_strb_i     (fis_wd_strb),
      .fis_wd_last_i     (fis_wd_last),
      .fis_wc_valid_o    (fis_wc_valid),
      .wc_resp_o         (wc_resp),
      .wc_tag_o          (wc_tag),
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
      .wseq_acc_o        (wseq_acc),
      .wseq_done_o       (wseq_done),
      .idle_o            (mux_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Register updates: the OR of every unit's masks. Every PxCI/PxSACT clear of a sent slot
  // is fenced behind the port's writes: completions by fa_rfis, PxFBS.DEC by fa_fbs; the
  // error unit clears only a stopped port, and fa_cmd's DEC clear covers unsent slots.
  // ---------------------------------------------------------------------------------------
  logic [31:0] cpl_ci_clr;
  logic [31:0] cpl_sact_clr;
  logic [31:0] cpl_is_set;
  logic [31:0] dps_is_set;

  assign cpl_ci_clr   = cpl_valid ? cpl.ci_clr : '0;
  assign cpl_sact_clr = cpl_valid ? cpl.sact_clr : '0;
  assign cpl_is_set   = cpl_valid ? cpl.is_set : '0;
  assign dps_is_set   = dma_dps ? (32'd1 << FA_PXIS_DPS) : '0;

  always_comb begin
    hw2reg_o = '0;
    hw2reg_o.ci_clr = cpl_ci_clr | err_ci_clr | cmd_dec_clr | fbs_dec_slot_clr;
    hw2reg_o.sact_clr = cpl_sact_clr | err_sact_clr | cmd_dec_clr | fbs_dec_slot_clr;
    hw2reg_o.is_set = cpl_is_set | err_is_set | dps_is_set;
    hw2reg_o.serr_set = err_serr_set;
    hw2reg_o.tfd_we = cpl_valid && cpl.tfd_we;
    hw2reg_o.tfd_sts = cpl.tfd_sts;
    hw2reg_o.tfd_err = cpl.tfd_err;
    hw2reg_o.sig_we = cpl_valid && cpl.sig_we;
    hw2reg_o.sig = cpl.sig;
    hw2reg_o.sntf_set = cpl_valid ? cpl.sntf_set : '0;
    hw2reg_o.ssts_det = lsts.det;
    hw2reg_o.ssts_spd = lsts.spd;
    hw2reg_o.ssts_ipm = lsts.ipm;
    hw2reg_o.cmd_cr = err_cr;
    hw2reg_o.cmd_fr = err_fr;
    hw2reg_o.cmd_ccs = cmd_ccs;
    hw2reg_o.cmd_cps = lsts.present;
    hw2reg_o.cmd_clo_clr = err_clo_clr;
    hw2reg_o.fbs_sde_set = fbs_sde_set;
    hw2reg_o.fbs_dwe = fbs_dwe;
    hw2reg_o.fbs_dec_clr = fbs_dec_clr;
  end

`ifndef SYNTHESIS
  // The two writers of the transmit FIFO never offer data at the same time: an entry from
  // the unselected one would be lost.
  a_tx_owner_xport :
  assert property (@(posedge clk) disable iff (!rst_n) tx_sel_dma |-> !xport_tx_valid);
  a_tx_owner_dma :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_sel_dma |-> !dma_tx_valid);
`endif

endmodule
