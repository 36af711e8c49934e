// Effect of the operations of the port transport FSM other than received non-data FISes
// (combinational).
//
// Function: one of the op_*_i inputs selects the operation whose result is computed:
//   op_txs_i:  transmit status of the frame at the head of the status queue (CFIS: device
//              busy or C-bit completion, retransmission or failure; Data FIS: failure only;
//              PIO Data FIS or ATAPI packet: PIO end), on the context read (ctx_rd_i);
//   op_lrst_i: link reset: context 0 idle with status 0x7F, PxTFD = 0x7F, PxSIG = ~0;
//   op_clo_i:  CLO: BSY and DRQ cleared in context 0 (ctx_rd_i), device released;
//   op_rx_i:   answer of a FA_DMA_OP_RX on the working context (position, PIO end; more
//              payload than the transfer count left is a protocol error);
//   op_tx_i:   answer of a FA_DMA_OP_TX on the working context (position; an answer with
//              no byte sent is an error: the frame was left open).
// Outputs: the new context, whether to write it back, the fa_rfis request action (always
// post = 0), the PRDBC write-back that must precede it, the device release, the transmit
// status outcome and the error events. The caller removes completions while quiescent.
// Latency: none (the controller registers every output).
module fa_xport_op
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Operation select (one-hot or none)
    input  logic                           op_txs_i,
    input  logic                           op_lrst_i,
    input  logic                           op_clo_i,
    input  logic                           op_rx_i,
    input  logic                           op_tx_i,
    // Contexts: as read for the operation, and the operation's working copy
    input  fa_ctx_t                        ctx_rd_i,
    input  fa_ctx_t                        ctx_work_i,
    // Transmit status and the frame it belongs to
    input  logic                           txs_ok_i,         // R_OK
    input  logic                           txk_cfis_i,       // command FIS
    input  logic                           txk_data_i,       // DMA Data FIS
    input  logic                           txk_pio_i,        // PIO Data FIS or ATAPI packet
    // Command whose CFIS is outstanding
    input  logic           [FA_SLOT_W-1:0] cmd_slot_i,
    input  logic                           cmd_queued_i,
    input  logic                           cmd_atapi_i,
    input  logic                           cmd_write_i,
    input  logic                           cmd_clr_busy_i,
    input  logic                           cmd_has_data_i,   // PRDTL != 0
    input  logic                           retry_last_i,     // no retransmission left
    // DMA answer
    input  fa_dma_result_e                 drsp_result_i,
    input  fa_dma_pos_t                    drsp_pos_i,
    input  logic           [         13:0] drsp_bytes_i,
    input  logic                           drsp_overflow_i,  // frame status overflow
    // Result
    output fa_ctx_t                        ctx_o,
    output logic                           wb_o,
    output logic                           rreq_en_o,
    output fa_cpl_action_t                 action_o,
    output logic                           prdbc_o,
    output logic           [FA_SLOT_W-1:0] prdbc_slot_o,
    output logic           [         31:0] prdbc_cnt_o,
    output logic                           release_o,
    // Transmit status outcome
    output logic                           cfis_retry_o,     // retransmit the CFIS
    output logic                           cfis_done_o,      // CFIS delivered
    output logic                           cfis_keep_o,      // keep its buffer for the packet
    output logic                           fail_o,           // transmit or DMA error: halt
    // Events (dev_err_pmp is the caller's)
    output fa_err_evt_t                    evt_o
);

  localparam logic [31:0] RemainUnknown = 32'hFFFF_FFFF;  // non-queued DMA: no count
  localparam logic [7:0] TfdAfterReset = 8'h7F;
  localparam logic [31:0] SigAfterReset = 32'hFFFF_FFFF;
  localparam logic [7:0] StsBsyDrq = 8'h88;

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_xport_op: invalid configuration");
  end

  // Result of a PIO end on context c (used by the transmit status and the RX answer).
  fa_ctx_t               pio_ctx_in;
  fa_ctx_t               pio_ctx;
  logic                  pio_rreq;
  fa_cpl_action_t        pio_action;
  logic                  pio_prdbc;
  logic                  pio_release;
  logic                  pio_dev_err;
  logic           [31:0] pio_bit;  // one-hot of the non-queued slot
  logic           [31:0] cmd_bit;  // one-hot of the outstanding command's slot
  fa_ctx_t               adv_ctx;  // working context after the DMA answer

  assign cmd_bit = 32'd1 << cmd_slot_i;

  // A received Data FIS may carry at most the bytes left of the transfer count (a non-queued
  // DMA command has no count).
  logic rx_over_count;
  assign rx_over_count = (ctx_work_i.dp_remain != RemainUnknown) &&
      (32'(drsp_bytes_i) > ctx_work_i.dp_remain);

  // Position after a DMA answer.
  always_comb begin
    adv_ctx        = ctx_work_i;
    adv_ctx.dp_pos = drsp_pos_i;
    if (ctx_work_i.dp_remain >= 32'(drsp_bytes_i)) begin
      adv_ctx.dp_remain = ctx_work_i.dp_remain - 32'(drsp_bytes_i);
    end else begin
      adv_ctx.dp_remain = '0;
    end
  end

  // PIO end: PxTFD = E_Status; E_Status with ERR puts the device in error; with BSY = DRQ = 0
  // the non-queued command completes (PRDBC first when it has a data phase).
  assign pio_ctx_in = op_rx_i ? adv_ctx : ctx_rd_i;
  assign pio_bit    = 32'd1 << pio_ctx_in.nq_slot;

  always_comb begin
    pio_ctx     = pio_ctx_in;
    pio_rreq    = 1'b0;
    pio_action  = '0;
    pio_prdbc   = 1'b0;
    pio_release = 1'b0;
    pio_dev_err = 1'b0;
    if (pio_ctx_in.pio_active) begin
      pio_ctx.pio_active             = 1'b0;
      // The PIO count ends with its block: a DMA data phase after an ATAPI packet has no count.
      pio_ctx.dp_remain              = RemainUnknown;
      pio_ctx.tfd_sts                = pio_ctx_in.pio_estatus;
      pio_rreq                       = 1'b1;
      pio_action.tfd_we              = 1'b1;
      pio_action.tfd_sts             = pio_ctx_in.pio_estatus;
      pio_action.tfd_err             = pio_ctx_in.tfd_err;
      pio_action.is_set[FA_PXIS_PSS] = pio_ctx_in.pio_irq;
      if (pio_ctx_in.pio_estatus[FA_ATA_STS_ERR]) begin
        pio_action.is_set[FA_PXIS_TFES] = 1'b1;
        pio_ctx.state                   = FA_DEV_ERROR;
        pio_dev_err                     = 1'b1;
      end else if (((pio_ctx_in.pio_estatus & StsBsyDrq) == 8'h00) &&
                   (pio_ctx_in.state == FA_DEV_BUSY) && pio_ctx_in.nq_active) begin
        pio_action.ci_clr = pio_bit;
        pio_prdbc         = pio_ctx_in.dp_valid && (pio_ctx_in.dp_slot == pio_ctx_in.nq_slot);
        pio_ctx.active    = pio_ctx_in.active & ~pio_bit;
        pio_ctx.nq_active = 1'b0;
        pio_ctx.dp_valid  = 1'b0;
        pio_ctx.state     = FA_DEV_IDLE;
        pio_release       = 1'b1;
      end
    end
  end

  always_comb begin
    ctx_o        = ctx_rd_i;
    wb_o         = 1'b0;
    rreq_en_o    = 1'b0;
    action_o     = '0;
    prdbc_o      = 1'b0;
    prdbc_slot_o = pio_ctx_in.nq_slot;
    prdbc_cnt_o  = pio_ctx_in.dp_pos.byte_cnt;
    release_o    = 1'b0;
    cfis_retry_o = 1'b0;
    cfis_done_o  = 1'b0;
    cfis_keep_o  = 1'b0;
    fail_o       = 1'b0;
    evt_o        = '0;

    if (op_txs_i) begin
      if (txk_cfis_i) begin
        if (!txs_ok_i) begin
          cfis_retry_o   = !retry_last_i;
          fail_o         = retry_last_i;
          evt_o.tx_r_err = retry_last_i;
          evt_o.tx_retry = !retry_last_i;
        end else if (cmd_clr_busy_i) begin
          // C bit: BSY cleared and the command complete at once.
          cfis_done_o                      = 1'b1;
          wb_o                             = 1'b1;
          ctx_o.tfd_sts[FA_ATA_STS_BSY]    = 1'b0;
          rreq_en_o                        = 1'b1;
          action_o.ci_clr                  = cmd_bit;
          action_o.tfd_we                  = 1'b1;
          action_o.tfd_sts                 = ctx_rd_i.tfd_sts;
          action_o.tfd_sts[FA_ATA_STS_BSY] = 1'b0;
          action_o.tfd_err                 = ctx_rd_i.tfd_err;
          release_o                        = 1'b1;
        end else begin
          // Command delivered: the device is busy with it.
          cfis_done_o                   = 1'b1;
          cfis_keep_o                   = cmd_atapi_i && !cmd_queued_i;
          wb_o                          = 1'b1;
          ctx_o.active                  = ctx_rd_i.active | cmd_bit;
          ctx_o.nq_slot                 = cmd_slot_i;
          ctx_o.nq_active               = !cmd_queued_i;
          ctx_o.tfd_sts[FA_ATA_STS_BSY] = 1'b1;
          if (ctx_rd_i.state != FA_DEV_ERROR) begin
            ctx_o.state = FA_DEV_BUSY;
          end
          if (!cmd_queued_i) begin
            ctx_o.pio_active = 1'b0;
            ctx_o.dp_valid   = cmd_has_data_i;
            ctx_o.dp_slot    = cmd_slot_i;
            ctx_o.dp_write   = cmd_write_i;
            ctx_o.dp_pos     = '0;
            ctx_o.dp_remain  = RemainUnknown;
          end
        end
      end else if (txk_data_i) begin
        fail_o         = !txs_ok_i;
        evt_o.tx_r_err = !txs_ok_i;
      end else if (txk_pio_i) begin
        if (txs_ok_i) begin
          ctx_o         = pio_ctx;
          wb_o          = 1'b1;
          rreq_en_o     = pio_rreq;
          action_o      = pio_action;
          prdbc_o       = pio_prdbc;
          release_o     = pio_release;
          evt_o.dev_err = pio_dev_err;
        end else begin
          fail_o         = 1'b1;
          evt_o.tx_r_err = 1'b1;
        end
      end
    end else if (op_lrst_i) begin
      ctx_o            = '0;
      ctx_o.tfd_sts    = TfdAfterReset;
      wb_o             = 1'b1;
      rreq_en_o        = 1'b1;
      action_o.tfd_we  = 1'b1;
      action_o.tfd_sts = TfdAfterReset;
      action_o.tfd_err = 8'h00;
      action_o.sig_we  = 1'b1;
      action_o.sig     = SigAfterReset;
    end else if (op_clo_i) begin
      ctx_o.tfd_sts    = ctx_rd_i.tfd_sts & ~StsBsyDrq;
      ctx_o.nq_active  = 1'b0;
      ctx_o.dp_valid   = 1'b0;
      ctx_o.pio_active = 1'b0;
      if (ctx_rd_i.state != FA_DEV_ERROR) begin
        ctx_o.state = FA_DEV_IDLE;
      end
      wb_o             = 1'b1;
      rreq_en_o        = 1'b1;
      action_o.tfd_we  = 1'b1;
      action_o.tfd_sts = ctx_rd_i.tfd_sts & ~StsBsyDrq;
      action_o.tfd_err = ctx_rd_i.tfd_err;
      release_o        = 1'b1;
    end else if (op_rx_i) begin
      ctx_o = ctx_work_i;
      unique case (drsp_result_i)
        FA_DMA_OK: begin
          if (rx_over_count) begin
            // More payload than the DMA Setup or PIO Setup transfer count left.
            fail_o          = 1'b1;
            evt_o.proto_err = 1'b1;
          end else begin
            ctx_o         = pio_ctx;
            wb_o          = 1'b1;
            rreq_en_o     = pio_rreq;
            action_o      = pio_action;
            prdbc_o       = pio_prdbc;
            release_o     = pio_release;
            evt_o.dev_err = pio_dev_err;
          end
        end
        FA_DMA_STOPPED: ;
        default: begin
          fail_o            = 1'b1;
          evt_o.rx_data_err = (drsp_result_i == FA_DMA_FRAME_ERR);
          evt_o.rx_overflow = (drsp_result_i == FA_DMA_FRAME_ERR) && drsp_overflow_i;
          evt_o.ovf         = (drsp_result_i == FA_DMA_OVERFLOW);
          evt_o.hbd         = (drsp_result_i == FA_DMA_DATA_ERR);
          evt_o.hbf         = (drsp_result_i == FA_DMA_PRD_ERR);
        end
      endcase
    end else if (op_tx_i) begin
      ctx_o = ctx_work_i;
      unique case (drsp_result_i)
        FA_DMA_OK: begin
          if (drsp_bytes_i == '0) begin
            // Nothing to send (PRD table used up): the Data FIS header is in the transmit
            // FIFO without payload. Halt; the port stop's transmit flush aborts the frame.
            fail_o          = 1'b1;
            evt_o.proto_err = 1'b1;
          end else begin
            ctx_o = adv_ctx;
            wb_o  = 1'b1;
          end
        end
        FA_DMA_STOPPED: ;
        default: begin
          fail_o    = 1'b1;
          evt_o.hbd = (drsp_result_i == FA_DMA_DATA_ERR);
          evt_o.hbf = (drsp_result_i == FA_DMA_PRD_ERR);
        end
      endcase
    end
  end

endmodule
