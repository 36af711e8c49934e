// Effect of one received non-data FIS on its device context (combinational).
//
// Function: from the frame (buffer, length, end status) and the device context it belongs
// to, computes the new context, the fa_rfis request (posting, PxTFD, PxSIG, PxIS, PxCI,
// PxSACT, PxSNTF), whether a PRDBC write-back must precede the request, whether the device
// is released, the follow-up transmission (data out, PIO out, ATAPI packet) and the error
// events. Frames with a bad end status, a bad PMP or a wrong length have no effect but an
// event. A context in error, and every frame while quiesce_i, gets register effects only
// (no completion, no data phase, no follow-up); while quiesce_i the context is not written.
// Latency: none (the controller registers every output).
module fa_xport_fis
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Frame
    input logic [FA_UFIS_MAX_DW-1:0][31:0] frm_buf_i,
    input logic [5:0] frm_len_i,
    input fa_rx_status_t frm_status_i,
    input logic bad_pmp_i,  // PMP has no context
    // Context and port state
    input fa_ctx_t ctx_i,
    input logic fre_i,  // PxCMD.FRE: post the FIS
    input logic sig_armed_i,  // next D2H loads PxSIG
    input logic quiesce_i,  // flush or halt
    input logic acmd_hit_i,  // this device's packet pending
    // New context
    output logic wb_o,
    output fa_ctx_t ctx_o,
    // fa_rfis request (the FIS dwords come from the buffer)
    output logic rreq_en_o,
    output logic post_o,
    output fa_rfis_kind_e kind_o,
    output logic [4:0] ndw_o,
    output fa_cpl_action_t action_o,
    // PRDBC write-back before the request
    output logic prdbc_o,
    output logic [FA_SLOT_W-1:0] prdbc_slot_o,
    output logic [31:0] prdbc_cnt_o,
    // Device release and follow-ups
    output logic release_o,
    output logic fu_dout_o,  // Data FIS out (DMA)
    output logic fu_pout_o,  // Data FIS out (PIO)
    output logic fu_acmd_o,  // ATAPI packet out
    output logic [4:0] acmd_ndw_o,
    output logic acmd_cancel_o,  // pending packet dropped
    output logic sig_done_o,  // disarm the signature
    output logic rst_clear_o,  // after-reset busy ends
    // Events
    output logic evt_nondata_o,
    output logic evt_overflow_o,
    output logic evt_proto_o,
    output logic evt_unknown_o,
    output logic evt_dev_err_o
);

  localparam logic [31:0] SlotMask = (CFG.num_slots >= 32) ? 32'hFFFF_FFFF :
      ((32'd1 << CFG.num_slots) - 32'd1);
  // Register FIS dwords holding the signature fields (Serial ATA D2H Register FIS layout).
  localparam int unsigned D2hDwLba = 1;  // LBA low 7:0, mid 15:8, high 23:16
  localparam int unsigned D2hDwCount = 3;  // count 7:0
  // ATAPI packet: at most 16 bytes (4 dwords); a PIO count below that is rounded up to dwords.
  localparam logic [15:0] AcmdMaxBytes = 16'd16;
  localparam logic [4:0] AcmdMaxDw = 5'd4;
  localparam logic [4:0] DwRoundUp = 5'd3;  // bytes + 3, then shift by 2: whole dwords

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_xport_fis: invalid configuration");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  fa_fis_dw0_t        dw0;  // flag12 is reserved in every FIS handled here
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ 7:0] sts;  // status byte of dword 0
  logic        [ 7:0] err;  // error byte of dword 0
  logic               flag_i;  // interrupt bit
  logic               sts_err;
  logic               sts_idle;  // BSY = 0 and DRQ = 0
  logic               frame_bad;
  logic               len_ok;
  logic               ctx_err;  // the context is in error
  logic               live;  // full effects allowed (not quiescent, not in error)
  logic        [31:0] nq_bit;  // one-hot of nq_slot
  logic        [31:0] sdb_clr;  // SActive bits of this device
  logic        [ 4:0] ds_tag;
  logic               ds_tag_ok;
  logic        [ 7:0] estatus;
  logic        [15:0] pio_count;
  logic        [ 7:0] sdb_sts;
  logic               cpl_nq;  // a D2H completes the non-queued command

  assign dw0 = fa_fis_dw0_t'(frm_buf_i[0]);
  assign sts = dw0.byte2;
  assign err = dw0.byte3;
  assign flag_i = dw0.flag14;
  // ERR in the status: the I-bit interrupt (DHRS, SDBS, PSS) is not set; the AHCI port state
  // machine goes to its fatal task-file error state instead (TFES where the FIS reports it).
  assign sts_err = sts[FA_ATA_STS_ERR];
  assign sts_idle = !sts[FA_ATA_STS_BSY] && !sts[FA_ATA_STS_DRQ];
  assign frame_bad = frm_status_i.crc_err || frm_status_i.code_err || frm_status_i.overflow ||
      frm_status_i.aborted;
  assign ctx_err = (ctx_i.state == FA_DEV_ERROR);
  assign live = !quiesce_i && !ctx_err;
  assign nq_bit = 32'd1 << ctx_i.nq_slot;
  assign sdb_clr = frm_buf_i[FA_SDB_DW_SACTIVE] & ctx_i.active & SlotMask;
  assign ds_tag = frm_buf_i[FA_DSFIS_DW_BUFID_LO][4:0];
  assign ds_tag_ok = ctx_i.active[ds_tag] && (32'(ds_tag) < CFG.num_slots);
  assign estatus = frm_buf_i[FA_PSFIS_DW_ESTATUS][31:24];
  assign pio_count = frm_buf_i[FA_PSFIS_DW_XFER_COUNT][15:0];
  assign sdb_sts = {ctx_i.tfd_sts[7], sts[6:4], ctx_i.tfd_sts[3], sts[2:0]};
  assign cpl_nq = live && !sts_err && sts_idle && (ctx_i.state == FA_DEV_BUSY) && ctx_i.nq_active;

  // Expected length of the known types.
  always_comb begin
    unique case (dw0.fis_type)
      FA_FIS_REG_D2H:   len_ok = (frm_len_i == 6'(FA_FIS_LEN_REG_D2H));
      FA_FIS_SDB:       len_ok = (frm_len_i == 6'(FA_FIS_LEN_SDB));
      FA_FIS_PIO_SETUP: len_ok = (frm_len_i == 6'(FA_FIS_LEN_PIO_SETUP));
      FA_FIS_DMA_SETUP: len_ok = (frm_len_i == 6'(FA_FIS_LEN_DMA_SETUP));
      FA_FIS_DMA_ACT:   len_ok = (frm_len_i == 6'(FA_FIS_LEN_DMA_ACT));
      FA_FIS_DATA:      len_ok = 1'b0;  // a Data FIS without payload
      default:          len_ok = 1'b1;
    endcase
  end

  // State of a context that is not (or no longer) waiting for a release.
  function automatic fa_dev_state_e rest_state(input logic dp_valid, input logic dp_write);
    if (!dp_valid) begin
      return FA_DEV_IDLE;
    end
    return dp_write ? FA_DEV_DATA_OUT : FA_DEV_DATA_IN;
  endfunction

  always_comb begin
    wb_o           = 1'b0;
    ctx_o          = ctx_i;
    rreq_en_o      = 1'b0;
    post_o         = fre_i;
    kind_o         = FA_RFIS_UFIS;
    ndw_o          = 5'd1;
    action_o       = '0;
    prdbc_o        = 1'b0;
    prdbc_slot_o   = ctx_i.nq_slot;
    prdbc_cnt_o    = ctx_i.dp_pos.byte_cnt;
    release_o      = 1'b0;
    fu_dout_o      = 1'b0;
    fu_pout_o      = 1'b0;
    fu_acmd_o      = 1'b0;
    acmd_ndw_o     = AcmdMaxDw;
    acmd_cancel_o  = 1'b0;
    sig_done_o     = 1'b0;
    rst_clear_o    = 1'b0;
    evt_nondata_o  = 1'b0;
    evt_overflow_o = 1'b0;
    evt_proto_o    = 1'b0;
    evt_unknown_o  = 1'b0;
    evt_dev_err_o  = 1'b0;

    if (frame_bad) begin
      // Dropped: the link answered R_ERR; the error unit sets PxSERR and PxIS.INFS.
      evt_nondata_o  = 1'b1;
      evt_overflow_o = frm_status_i.overflow;
    end else if (bad_pmp_i || !len_ok) begin
      evt_proto_o = 1'b1;
    end else begin
      rreq_en_o = 1'b1;
      wb_o      = !quiesce_i;
      unique case (dw0.fis_type)
        // ---------------------------------------------------------------- D2H Register
        FA_FIS_REG_D2H: begin
          kind_o                        = FA_RFIS_RFIS;
          ndw_o                         = 5'(FA_FIS_LEN_REG_D2H);
          action_o.tfd_we               = 1'b1;
          action_o.tfd_sts              = sts;
          action_o.tfd_err              = err;
          action_o.is_set[FA_PXIS_DHRS] = flag_i && !sts_err;
          ctx_o.tfd_sts                 = sts;
          ctx_o.tfd_err                 = err;
          sig_done_o                    = sig_armed_i;
          rst_clear_o                   = sts_idle && !sts_err;
          if (sig_armed_i) begin
            action_o.sig_we = 1'b1;
            action_o.sig = {frm_buf_i[D2hDwLba][23:0], frm_buf_i[D2hDwCount][7:0]};
          end
          if (sts_err) begin
            action_o.is_set[FA_PXIS_TFES] = 1'b1;
            evt_dev_err_o                 = 1'b1;
            acmd_cancel_o                 = acmd_hit_i;
            if (!quiesce_i) begin
              ctx_o.state = FA_DEV_ERROR;
            end
          end else if (cpl_nq) begin
            // Non-queued command done: PRDBC first if it moved data.
            action_o.ci_clr  = nq_bit;
            prdbc_o          = ctx_i.dp_valid && (ctx_i.dp_slot == ctx_i.nq_slot);
            ctx_o.active     = ctx_i.active & ~nq_bit;
            ctx_o.nq_active  = 1'b0;
            ctx_o.dp_valid   = 1'b0;
            ctx_o.pio_active = 1'b0;
            ctx_o.state      = FA_DEV_IDLE;
            release_o        = 1'b1;
            acmd_cancel_o    = acmd_hit_i;
          end else if (live && sts_idle && (ctx_i.state == FA_DEV_BUSY)) begin
            // Queued command accepted: PxCI clears, PxSACT stays.
            action_o.ci_clr = nq_bit;
            ctx_o.state     = rest_state(ctx_i.dp_valid, ctx_i.dp_write);
            release_o       = 1'b1;
          end
        end
        // ---------------------------------------------------------------- Set Device Bits
        FA_FIS_SDB: begin
          kind_o                        = FA_RFIS_SDBFIS;
          ndw_o                         = 5'(FA_FIS_LEN_SDB);
          action_o.tfd_we               = 1'b1;
          action_o.tfd_sts              = sdb_sts;
          action_o.tfd_err              = err;
          action_o.is_set[FA_PXIS_SDBS] = flag_i && !sts_err;
          action_o.sntf_set             = dw0.flag15 ? (16'd1 << dw0.pmp) : '0;
          ctx_o.tfd_sts                 = sdb_sts;
          ctx_o.tfd_err                 = err;
          if (!quiesce_i && !ctx_err) begin
            action_o.sact_clr = sdb_clr;
            ctx_o.active      = ctx_i.active & ~sdb_clr;
            if (ctx_i.dp_valid && sdb_clr[ctx_i.dp_slot]) begin
              ctx_o.dp_valid = 1'b0;
              if (ctx_i.state != FA_DEV_BUSY) begin
                ctx_o.state = FA_DEV_IDLE;
              end
            end
          end
          if (sts_err) begin
            action_o.is_set[FA_PXIS_TFES] = 1'b1;
            evt_dev_err_o                 = 1'b1;
            acmd_cancel_o                 = acmd_hit_i;
            if (!quiesce_i) begin
              ctx_o.state = FA_DEV_ERROR;
            end
          end
        end
        // ---------------------------------------------------------------- PIO Setup
        FA_FIS_PIO_SETUP: begin
          kind_o           = FA_RFIS_PSFIS;
          ndw_o            = 5'(FA_FIS_LEN_PIO_SETUP);
          action_o.tfd_we  = 1'b1;
          action_o.tfd_sts = sts;
          action_o.tfd_err = err;
          ctx_o.tfd_sts    = sts;
          ctx_o.tfd_err    = err;
          if (live) begin
            if ((ctx_i.state == FA_DEV_BUSY) && ctx_i.nq_active) begin
              ctx_o.pio_active  = 1'b1;
              ctx_o.pio_estatus = estatus;
              // PxIS.PSS once the data of this PIO Setup has been transferred (PIO end).
              ctx_o.pio_irq     = flag_i && !sts_err;
              ctx_o.dp_remain   = {16'h0000, pio_count};
              if (!dw0.flag13) begin
                // Host to device: the ATAPI packet first, else the PIO data.
                if (pio_count == '0) begin
                  evt_proto_o = 1'b1;  // no Data FIS without payload is started
                end else if (acmd_hit_i) begin
                  fu_acmd_o = 1'b1;
                  acmd_ndw_o = (pio_count >= AcmdMaxBytes) ? AcmdMaxDw :
                      5'(pio_count[4:0] + DwRoundUp) >> 2;
                end else begin
                  fu_pout_o = 1'b1;
                end
              end
            end else begin
              evt_proto_o = 1'b1;
            end
          end
        end
        // ---------------------------------------------------------------- DMA Setup
        FA_FIS_DMA_SETUP: begin
          kind_o                       = FA_RFIS_DSFIS;
          ndw_o                        = 5'(FA_FIS_LEN_DMA_SETUP);
          action_o.is_set[FA_PXIS_DSS] = flag_i;
          if (live) begin
            if (ds_tag_ok) begin
              ctx_o.dp_valid        = 1'b1;
              ctx_o.dp_slot         = ds_tag;
              ctx_o.dp_write        = !dw0.flag13;
              ctx_o.dp_pos.prd_idx  = '0;
              ctx_o.dp_pos.prd_off  = frm_buf_i[FA_DSFIS_DW_BUF_OFFSET];
              ctx_o.dp_pos.byte_cnt = '0;
              ctx_o.dp_remain       = frm_buf_i[FA_DSFIS_DW_XFER_COUNT];
              ctx_o.pio_active      = 1'b0;
              if (ctx_i.state != FA_DEV_BUSY) begin
                ctx_o.state = dw0.flag13 ? FA_DEV_DATA_IN : FA_DEV_DATA_OUT;
              end
              // Auto-activate: a write starts without waiting for DMA Activate.
              fu_dout_o = dw0.flag15 && !dw0.flag13 && (frm_buf_i[FA_DSFIS_DW_XFER_COUNT] != '0);
            end else begin
              evt_proto_o = 1'b1;
            end
          end
        end
        // ---------------------------------------------------------------- DMA Activate
        FA_FIS_DMA_ACT: begin
          rreq_en_o = 1'b0;  // not posted
          wb_o      = 1'b0;
          if (live) begin
            if (ctx_i.dp_valid && ctx_i.dp_write && (ctx_i.dp_remain != '0)) begin
              fu_dout_o = 1'b1;
            end else begin
              evt_proto_o = 1'b1;
            end
          end
        end
        // ---------------------------------------------------------------- Unknown
        default: begin
          kind_o = FA_RFIS_UFIS;
          ndw_o = (frm_len_i > 6'(FA_UFIS_MAX_DW)) ? 5'(FA_UFIS_MAX_DW) : frm_len_i[4:0];
          action_o.is_set[FA_PXIS_UFS] = 1'b1;
          evt_unknown_o = 1'b1;
          wb_o = 1'b0;
        end
      endcase
      // A device in error keeps its state; only its status fields follow the FIS.
      if (ctx_err) begin
        ctx_o.state = FA_DEV_ERROR;
      end
    end
  end

endmodule
