// Scatter-gather DMA engine of one port: executes fa_xport's operations one at a time, each
// answered by one response.
//
// Function: FA_DMA_OP_RX writes one received Data FIS payload to the PRD buffers,
// FA_DMA_OP_TX reads one Data FIS payload from them into the transmit FIFO, FA_DMA_OP_PRDBC
// writes the byte count to the command header. The position (PRD index, offset, byte count)
// comes with the command and returns normalised in the response. Sub-units: fa_dma_prd (PRD
// window), fa_dma_plan (position walk, burst split), fa_dma_wr (receive to write bursts),
// fa_dma_rd (read bursts to transmit). This module sequences the operation, selects the read
// request (PRD before data, a choice held while offered), counts write completions, raises
// PxIS.DPS behind the write responses (wseq fences) and builds the response.
// Latency: command handshake to start: 1 cycle; answer condition to drsp_valid_o: 1 cycle.
// RX is answered once its eof entry is popped and its write bursts are accepted, TX once its
// last entry left for the transmit FIFO, PRDBC once its write is accepted.
// Handshakes: dcmd valid/ready; drsp_valid_o one-cycle pulse; memory channels per
// doc/interfaces.rst. flush_i: ungranted requests withdrawn, accepted write bursts stream to
// their end, arriving read data dropped, the open operation answered FA_DMA_STOPPED.
// hbd_o/hbf_o: one-cycle pulses for every erroring data / PRDBC write completion.
module fa_dma
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Clock and reset
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Registers (PxCLB)
    input  fa_port_reg2hw_t                                     reg2hw_i,
    // Transport: operations and responses
    input  logic                                                dcmd_valid_i,
    output logic                                                dcmd_ready_o,
    input  fa_dma_cmd_t                                         dcmd_i,
    output logic                                                drsp_valid_o,
    output fa_dma_rsp_t                                         drsp_o,
    // Receive FIFO read port
    input  logic                                                rx_valid_i,
    output logic                                                rx_ready_o,
    input  logic            [               CFG.axi_data_w-1:0] rx_data_i,
    input  fa_rx_meta_t                                         rx_meta_i,
    input  logic            [$clog2(fa_rx_fifo_entries(CFG)):0] rx_avail_i,
    input  logic                                                rx_frame_avail_i,
    // Transmit FIFO write port
    output logic                                                tx_valid_o,
    input  logic                                                tx_ready_i,
    output logic            [               CFG.axi_data_w-1:0] tx_data_o,
    output fa_tx_meta_t                                         tx_meta_o,
    input  logic            [$clog2(fa_tx_fifo_entries(CFG)):0] tx_free_i,
    // Memory read (src PRD and DATA)
    output logic                                                rd_req_valid_o,
    input  logic                                                rd_req_ready_i,
    output fa_mem_req_t                                         rd_req_o,
    input  logic                                                rd_valid_i,
    input  logic            [               CFG.axi_data_w-1:0] rd_data_i,
    input  fa_resp_e                                            rd_resp_i,
    input  logic                                                rd_last_i,
    input  fa_tag_t                                             rd_tag_i,
    // Memory write (src DATA and PRDBC)
    output logic                                                wr_req_valid_o,
    input  logic                                                wr_req_ready_i,
    output fa_mem_req_t                                         wr_req_o,
    output logic                                                wd_valid_o,
    input  logic                                                wd_ready_i,
    output logic            [               CFG.axi_data_w-1:0] wd_data_o,
    output logic            [             CFG.axi_data_w/8-1:0] wd_strb_o,
    output logic                                                wd_last_o,
    input  logic                                                wc_valid_i,
    input  fa_resp_e                                            wc_resp_i,
    input  fa_tag_t                                             wc_tag_i,
    // Write ordering and PRD interrupt
    input  logic            [                    FA_WSEQ_W-1:0] wseq_acc_i,
    input  logic            [                    FA_WSEQ_W-1:0] wseq_done_i,
    output logic                                                dps_o,
    // Host bus errors of completions (pulses)
    output logic                                                hbd_o,
    output logic                                                hbf_o,
    // Stop
    input  logic                                                flush_i,
    output logic                                                idle_o
);

  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned WOUT_W = 7;  // write completions outstanding (at most 32 per port)

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_dma: invalid configuration");
  end
  if ((DW != 64) && (DW != 128)) begin : g_dw_check
    $error("fa_dma: axi_data_w must be 64 or 128");
  end

  typedef enum logic [1:0] {
    T_IDLE  = 2'd0,  // no operation
    T_START = 2'd1,  // start pulses to the sub-units
    T_RUN   = 2'd2,  // operation open
    T_STOP  = 2'd3   // flushed: answer STOPPED when safe
  } op_state_e;

  // Operation
  op_state_e state_q;
  op_state_e state_d;
  fa_dma_cmd_t cmd_q;
  logic op_rx;
  logic op_tx;
  logic op_prdbc;
  logic start;
  logic dcmd_fire;
  logic plan_done_q;
  logic data_err_q;
  logic imm_taken_q;
  logic answer;
  logic answer_stop;
  fa_dma_result_e result;
  logic drsp_valid_q;
  fa_dma_rsp_t drsp_q;
  // Planner
  logic plan_abort;
  logic plan_next;
  logic plan_active;
  logic plan_offer;
  logic plan_take;
  logic [FA_ADDR_W-1:0] plan_addr;
  logic [8:0] plan_bytes;
  logic [FA_LEN_W-1:0] plan_len;
  logic plan_irq;
  logic plan_last;
  logic plan_idle;
  logic plan_ended;
  logic plan_done;
  logic [FA_PRDTL_W-1:0] plan_idx;
  logic [31:0] plan_off;
  logic [13:0] plan_planned;
  logic plan_prd_end;
  logic plan_prd_err;
  logic plan_ovf;
  // PRD window
  logic ent_valid;
  logic ent_err;
  logic [FA_ADDR_W-1:0] ent_dba;
  logic [FA_PRD_DBC_W:0] ent_size;
  logic ent_irq;
  logic prd_req_valid;
  logic prd_req_ready;
  fa_mem_req_t prd_req;
  logic prd_beat;
  logic prd_idle;
  // Write path
  logic wr_desc_valid;
  logic wr_desc_take;
  logic imm_valid;
  logic imm_take;
  logic [FA_ADDR_W-1:0] imm_addr;
  logic wr_frame_end;
  logic [15:0] wr_unplanned;
  fa_rx_status_t wr_status;
  logic wr_req_irq;
  logic wr_all_acc;
  logic wr_gen_busy_acc;
  logic wr_gen_idle;
  logic wr_idle;
  logic wr_fire;
  // Read path
  logic rdu_take;
  logic rdu_req_valid;
  logic rdu_req_ready;
  fa_mem_req_t rdu_req;
  logic data_beat;
  logic rdu_dps;
  logic rdu_err;
  logic rdu_done;
  logic rdu_idle;
  // Read request select
  logic [1:0] rsel_vec;  // bit 0: PRD window, bit 1: data reads
  logic [1:0] rsel;
  logic [1:0] rlock_q;
  logic rd_fire;
  // Write completions and DPS
  logic wcpl_data_err;
  logic wout_zero;
  logic idle_q;

  // reg2hw_i: only PxCLB is used. Tags: routing needs only the source; this unit always
  // sends idx = 0.
  /* verilator lint_off UNUSEDSIGNAL */
  fa_port_reg2hw_t reg2hw_unused;
  logic [7:0] tag_idx_unused;
  assign reg2hw_unused = reg2hw_i;
  assign tag_idx_unused = {rd_tag_i.idx, wc_tag_i.idx};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Operation sequencing
  // ---------------------------------------------------------------------------------------
  assign op_rx = (cmd_q.op == FA_DMA_OP_RX);
  assign op_tx = (cmd_q.op == FA_DMA_OP_TX);
  assign op_prdbc = !op_rx && !op_tx;
  assign start = (state_q == T_START);
  assign dcmd_ready_o = (state_q == T_IDLE) && !flush_i && plan_idle && wr_gen_idle && rdu_done &&
      rdu_idle;
  assign dcmd_fire = dcmd_valid_i && dcmd_ready_o;

  // A flush in the cycle an operation would be answered wins: the operation goes to T_STOP
  // and is answered once, STOPPED.
  always_comb begin
    answer = 1'b0;
    if ((state_q == T_RUN) && !flush_i) begin
      // RX: the eof entry has left the receive FIFO (the rest of the frame sits in the
      // staging FIFO; the generator finishes the last burst and drops the rest afterwards,
      // before the next operation is taken) and every burst's request is accepted.
      if (op_rx) begin
        answer = (plan_done || plan_done_q) && wr_all_acc && wr_frame_end;
      end else if (op_tx) begin
        answer = (plan_done || plan_done_q) && rdu_done;
      end else begin
        // PRDBC: answered in the cycle its request is accepted (the only write request of
        // the engine in flight during a PRDBC operation).
        answer = imm_taken_q && (wr_all_acc || wr_fire);
      end
    end
    // A flushed RX or PRDBC operation is answered once no accepted write burst is still being
    // generated: until then the generator may need receive entries (fa_xport hands the
    // receive FIFO back at the response).
    answer_stop = (state_q == T_STOP) && (op_tx || !wr_gen_busy_acc);
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      T_IDLE:  if (dcmd_fire) state_d = T_START;
      T_START: state_d = flush_i ? T_STOP : T_RUN;
      T_RUN: begin
        if (flush_i) begin
          state_d = T_STOP;
        end else if (answer) begin
          state_d = T_IDLE;
        end
      end
      T_STOP:  if (answer_stop) state_d = T_IDLE;
      default: state_d = T_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= T_IDLE;
      cmd_q       <= '0;
      plan_done_q <= 1'b0;
      data_err_q  <= 1'b0;
      imm_taken_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (dcmd_fire) begin
        cmd_q <= dcmd_i;
      end
      // Cleared at the handshake, so nothing of the previous operation is seen in T_START.
      if (dcmd_fire) begin
        plan_done_q <= 1'b0;
        data_err_q  <= 1'b0;
        imm_taken_q <= 1'b0;
      end else begin
        if (plan_done) begin
          plan_done_q <= 1'b1;
        end
        if ((state_q == T_RUN) && ((op_rx && wcpl_data_err) || (op_tx && rdu_err))) begin
          data_err_q <= 1'b1;
        end
        if (imm_take) begin
          imm_taken_q <= 1'b1;
        end
      end
    end
  end


  // ---------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------
  always_comb begin
    result = FA_DMA_OK;
    if (state_q == T_STOP) begin
      result = FA_DMA_STOPPED;
    end else if (op_prdbc) begin
      result = FA_DMA_OK;
    end else if (plan_prd_err) begin
      result = FA_DMA_PRD_ERR;
    end else if (data_err_q || (op_tx && rdu_err)) begin
      result = FA_DMA_DATA_ERR;
    end else if (op_rx && (wr_status != '0)) begin
      result = FA_DMA_FRAME_ERR;
    end else if (op_rx && plan_ovf) begin
      result = FA_DMA_OVERFLOW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drsp_valid_q <= 1'b0;
    end else begin
      drsp_valid_q <= answer || answer_stop;
    end
  end

  always_ff @(posedge clk) begin
    if (answer || answer_stop) begin
      drsp_q.result <= result;
      if ((state_q == T_STOP) || op_prdbc) begin
        drsp_q.rx_status <= '0;
        drsp_q.pos       <= cmd_q.pos;
        drsp_q.prd_end   <= 1'b0;
        drsp_q.bytes     <= '0;
      end else begin
        drsp_q.rx_status    <= op_rx ? wr_status : '0;
        drsp_q.pos.prd_idx  <= plan_idx;
        drsp_q.pos.prd_off  <= plan_off;
        drsp_q.pos.byte_cnt <= cmd_q.pos.byte_cnt + 32'(plan_planned);
        drsp_q.prd_end      <= plan_prd_end;
        drsp_q.bytes        <= plan_planned;
      end
    end
  end

  assign drsp_valid_o = drsp_valid_q;
  assign drsp_o       = drsp_q;

  // ---------------------------------------------------------------------------------------
  // Planner and PRD window
  // ---------------------------------------------------------------------------------------
  assign plan_abort   = flush_i || data_err_q || (op_tx && rdu_err);
  assign plan_take    = op_rx ? wr_desc_take : rdu_take;

  fa_dma_plan #(
      .CFG(CFG)
  ) u_plan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (start && !op_prdbc),
      .tx_i       (op_tx),
      .prdtl_i    (cmd_q.prdtl),
      .idx_i      (cmd_q.pos.prd_idx),
      .off_i      (cmd_q.pos.prd_off),
      .lim_i      (op_tx ? cmd_q.max_bytes : 14'(FA_DATA_FIS_MAX_BYTES)),
      .abort_i    (plan_abort),
      .frame_end_i(wr_frame_end),
      .unplanned_i(wr_unplanned),
      .ent_valid_i(ent_valid),
      .ent_err_i  (ent_err),
      .ent_dba_i  (ent_dba),
      .ent_size_i (ent_size),
      .ent_irq_i  (ent_irq),
      .next_o     (plan_next),
      .active_o   (plan_active),
      .offer_o    (plan_offer),
      .take_i     (plan_take),
      .b_addr_o   (plan_addr),
      .b_bytes_o  (plan_bytes),
      .b_len_o    (plan_len),
      .b_irq_o    (plan_irq),
      .b_last_o   (plan_last),
      .idle_o     (plan_idle),
      .ended_o    (plan_ended),
      .done_o     (plan_done),
      .idx_o      (plan_idx),
      .off_o      (plan_off),
      .planned_o  (plan_planned),
      .prd_end_o  (plan_prd_end),
      .prd_err_o  (plan_prd_err),
      .ovf_o      (plan_ovf)
  );

  assign prd_beat = rd_valid_i && (rd_tag_i.src == FA_SRC_PRD);

  fa_dma_prd #(
      .CFG(CFG)
  ) u_prd (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (start && !op_prdbc),
      .slot_i        (cmd_q.slot),
      .ctba_i        (cmd_q.ctba),
      .prdtl_i       (cmd_q.prdtl),
      .idx_i         (cmd_q.pos.prd_idx),
      .new_cmd_i     (cmd_q.pos.byte_cnt == '0),
      .active_i      (plan_active),
      .next_i        (plan_next),
      .ent_valid_o   (ent_valid),
      .ent_err_o     (ent_err),
      .ent_dba_o     (ent_dba),
      .ent_size_o    (ent_size),
      .ent_irq_o     (ent_irq),
      .rd_req_valid_o(prd_req_valid),
      .rd_req_ready_i(prd_req_ready),
      .rd_req_o      (prd_req),
      .rd_valid_i    (prd_beat),
      .rd_data_i     (rd_data_i),
      .rd_resp_i     (rd_resp_i),
      .rd_last_i     (rd_last_i),
      .flush_i       (flush_i),
      .idle_o        (prd_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Write path: RX bursts from the planner, or the PRDBC beat
  // ---------------------------------------------------------------------------------------
  // PxCLB is 1 KB aligned: clb + slot * 32 + 4 needs no adder. The PRDBC beat is offered
  // from the start cycle on (the generator is idle: a command is taken only then).
  assign wr_desc_valid = op_rx && plan_offer;
  assign imm_valid = op_prdbc && ((state_q == T_START) || (state_q == T_RUN)) && !imm_taken_q &&
      !flush_i;
  assign imm_addr = {reg2hw_i.clb[FA_ADDR_W-1:10], cmd_q.slot, 5'(FA_CMD_HDR_PRDBC_OFS)};

  fa_dma_wr #(
      .CFG(CFG)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_start_i      (start && op_rx),
      .rx_open_i       (op_rx && ((state_q == T_RUN) || (state_q == T_STOP))),
      .finish_i        (op_rx && (plan_done_q || plan_ended)),
      .flush_i         (flush_i),
      .rx_valid_i      (rx_valid_i),
      .rx_ready_o      (rx_ready_o),
      .rx_data_i       (rx_data_i),
      .rx_meta_i       (rx_meta_i),
      .rx_avail_i      (rx_avail_i),
      .rx_frame_avail_i(rx_frame_avail_i),
      .frame_end_o     (wr_frame_end),
      .unplanned_o     (wr_unplanned),
      .rx_status_o     (wr_status),
      .desc_valid_i    (wr_desc_valid),
      .desc_take_o     (wr_desc_take),
      .desc_addr_i     (plan_addr),
      .desc_bytes_i    (plan_bytes),
      .desc_len_i      (plan_len),
      .desc_irq_i      (plan_irq),
      .imm_valid_i     (imm_valid),
      .imm_take_o      (imm_take),
      .imm_addr_i      (imm_addr),
      .imm_data_i      (cmd_q.pos.byte_cnt),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_req_irq_o    (wr_req_irq),
      .wd_valid_o      (wd_valid_o),
      .wd_ready_i      (wd_ready_i),
      .wd_data_o       (wd_data_o),
      .wd_strb_o       (wd_strb_o),
      .wd_last_o       (wd_last_o),
      .all_acc_o       (wr_all_acc),
      .gen_busy_acc_o  (wr_gen_busy_acc),
      .gen_idle_o      (wr_gen_idle),
      .idle_o          (wr_idle)
  );

  assign wr_fire   = wr_req_valid_o && wr_req_ready_i;

  // ---------------------------------------------------------------------------------------
  // Read path: TX bursts
  // ---------------------------------------------------------------------------------------
  assign data_beat = rd_valid_i && (rd_tag_i.src == FA_SRC_DATA);

  fa_dma_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_start_i    (start && op_tx),
      .flush_i       (flush_i),
      .offer_i       (op_tx && plan_offer),
      .take_o        (rdu_take),
      .b_addr_i      (plan_addr),
      .b_bytes_i     (plan_bytes),
      .b_len_i       (plan_len),
      .b_irq_i       (plan_irq),
      .b_last_i      (plan_last),
      .rd_req_valid_o(rdu_req_valid),
      .rd_req_ready_i(rdu_req_ready),
      .rd_req_o      (rdu_req),
      .rd_valid_i    (data_beat),
      .rd_data_i     (rd_data_i),
      .rd_resp_i     (rd_resp_i),
      .rd_last_i     (rd_last_i),
      .tx_valid_o    (tx_valid_o),
      .tx_ready_i    (tx_ready_i),
      .tx_data_o     (tx_data_o),
      .tx_meta_o     (tx_meta_o),
      .tx_free_i     (tx_free_i),
      .dps_o         (rdu_dps),
      .err_o         (rdu_err),
      .done_o        (rdu_done),
      .idle_o        (rdu_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Read request select: the PRD window first; a source offered and not yet accepted stays
  // selected (its request must not change while valid).
  // ---------------------------------------------------------------------------------------
  assign rsel_vec = {rdu_req_valid, prd_req_valid};
  always_comb begin
    if (rlock_q != '0) begin
      rsel = rlock_q;
    end else if (prd_req_valid) begin
      rsel = 2'b01;
    end else if (rdu_req_valid) begin
      rsel = 2'b10;
    end else begin
      rsel = 2'b00;
    end
  end

  assign rd_req_valid_o = |(rsel & rsel_vec);
  assign rd_req_o       = rsel[0] ? prd_req : rdu_req;
  assign prd_req_ready  = rsel[0] && rd_req_ready_i;
  assign rdu_req_ready  = rsel[1] && rd_req_ready_i;
  assign rd_fire        = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlock_q <= '0;
    end else begin
      // Released on acceptance, and when the held source withdraws under flush.
      rlock_q <= rd_fire ? '0 : (rsel & rsel_vec);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write completions, host bus error pulses, DPS fences
  // ---------------------------------------------------------------------------------------
  fa_dma_wcpl #(
      .WOUT_W(WOUT_W)
  ) u_wcpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (start),
      .flush_i    (flush_i),
      .wr_fire_i  (wr_fire),
      .wr_irq_i   (wr_req_irq),
      .wc_valid_i (wc_valid_i),
      .wc_resp_i  (wc_resp_i),
      .wc_src_i   (wc_tag_i.src),
      .wseq_acc_i (wseq_acc_i),
      .wseq_done_i(wseq_done_i),
      .rd_dps_i   (rdu_dps),
      .data_err_o (wcpl_data_err),
      .wout_zero_o(wout_zero),
      .dps_o      (dps_o),
      .hbd_o      (hbd_o),
      .hbf_o      (hbf_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= (state_q == T_IDLE) && plan_idle && prd_idle && rdu_idle && wr_idle && wout_zero &&
          (rlock_q == '0);
    end
  end

  assign idle_o = idle_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid_o && !rd_req_ready_i && !flush_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid_o && !wr_req_ready_i && !flush_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_rsel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsel) && $onehot0(rlock_q));
  a_rd_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid_i |-> (rd_tag_i.src == FA_SRC_PRD) || (rd_tag_i.src == FA_SRC_DATA));
  a_rsp_with_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    (answer || answer_stop) |-> (state_q == T_RUN) || (state_q == T_STOP));
  // One response per command: none in the cycle after a response.
  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) drsp_valid_q |-> !(answer || answer_stop));
  a_dcmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dcmd_valid_i && !dcmd_ready_o && !flush_i |=> dcmd_valid_i);
`endif

endmodule
