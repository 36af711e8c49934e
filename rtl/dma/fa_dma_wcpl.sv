// Write completions of one port's DMA engine: outstanding count, host bus error pulses and
// the PxIS.DPS fences.
//
// Function: counts accepted write requests against their completions (which return in
// order); at each operation start it notes how many completions are still due to earlier
// operations, so that an error completion counts against the open operation only once those
// have returned. hbd_o/hbf_o pulse for every erroring DATA / PRDBC completion. A PRD entry's
// interrupt records the port's write sequence number of its last write (wseq_acc_i one cycle
// after the acceptance); DPS rises once wseq_done_i reaches the record. Two records are
// kept; a third merges into the newer one (the pulses merge).
// Latency: completion to hbd_o/hbf_o 1 cycle; record reached (or rd_dps_i) to dps_o 1 cycle.
// Handshakes: none; wr_fire_i and wc_valid_i are one-cycle events.
module fa_dma_wcpl
  import fa_pkg::*;
#(
    parameter int unsigned WOUT_W = 7  // write completions outstanding (at most 32 per port)
) (
    // Clock and reset
    input  logic                     clk,
    input  logic                     rst_n,
    // Operation start and flush
    input  logic                     start_i,
    input  logic                     flush_i,
    // Write requests accepted (wr_irq_i: the burst ends a PRD entry with its I bit)
    input  logic                     wr_fire_i,
    input  logic                     wr_irq_i,
    // Write completions
    input  logic                     wc_valid_i,
    input  fa_resp_e                 wc_resp_i,
    input  fa_src_e                  wc_src_i,
    // Port write sequence numbers
    input  logic     [FA_WSEQ_W-1:0] wseq_acc_i,
    input  logic     [FA_WSEQ_W-1:0] wseq_done_i,
    // DPS of the read path (its PRD entry's data has left for the transmit FIFO)
    input  logic                     rd_dps_i,
    // Results
    output logic                     data_err_o,   // erroring DATA completion of the open operation
    output logic                     wout_zero_o,  // no write completion outstanding
    output logic                     dps_o,
    output logic                     hbd_o,
    output logic                     hbf_o
);

  logic [   WOUT_W-1:0] wout_q;
  logic [   WOUT_W-1:0] wc_old_cnt_q;  // completions still due to writes of earlier operations
  logic                 wc_err;
  logic                 hbd_q;
  logic                 hbf_q;
  logic                 acc_irq_q;
  logic                 rec0_vld_q;
  logic [FA_WSEQ_W-1:0] rec0_q;
  logic                 rec1_vld_q;
  logic [FA_WSEQ_W-1:0] rec1_q;
  logic [FA_WSEQ_W-1:0] rec0_dist;
  logic                 rec0_reached;
  logic                 dps_q;

  assign wc_err = wc_valid_i && ((wc_resp_i == FA_RESP_SLVERR) || (wc_resp_i == FA_RESP_DECERR));
  assign data_err_o = wc_err && (wc_src_i == FA_SRC_DATA) && (wc_old_cnt_q == '0);
  assign wout_zero_o = (wout_q == '0);

  // reached: wseq_done_i is at or past the record (compare modulo: fewer than 128 open).
  assign rec0_dist = wseq_done_i - rec0_q;
  assign rec0_reached = rec0_vld_q && !rec0_dist[FA_WSEQ_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wout_q       <= '0;
      wc_old_cnt_q <= '0;
      hbd_q        <= 1'b0;
      hbf_q        <= 1'b0;
      acc_irq_q    <= 1'b0;
      dps_q        <= 1'b0;
    end else begin
      wout_q <= wout_q + WOUT_W'(wr_fire_i) - WOUT_W'(wc_valid_i);
      // Completions return in order: the first wc_old_cnt_q after a start belong to writes of
      // earlier operations, whose errors only pulse hbd_o/hbf_o.
      if (start_i) begin
        wc_old_cnt_q <= wout_q - WOUT_W'(wc_valid_i);
      end else if (wc_valid_i && (wc_old_cnt_q != '0)) begin
        wc_old_cnt_q <= wc_old_cnt_q - WOUT_W'(1);
      end
      hbd_q     <= wc_err && (wc_src_i == FA_SRC_DATA);
      hbf_q     <= wc_err && (wc_src_i == FA_SRC_PRDBC);
      // The port mux counts an accepted write in wseq_acc_i one cycle later, so the record
      // is taken then and includes the entry's last write.
      acc_irq_q <= wr_fire_i && wr_irq_i && !flush_i;
      dps_q     <= rec0_reached || rd_dps_i;
    end
  end

  // DPS records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec0_vld_q <= 1'b0;
      rec0_q     <= '0;
      rec1_vld_q <= 1'b0;
      rec1_q     <= '0;
    end else if (flush_i) begin
      rec0_vld_q <= 1'b0;
      rec1_vld_q <= 1'b0;
    end else begin
      // Oldest record reached: the next moves up. A new record goes into the first free
      // place after that; with both taken it replaces the newer one (the pulses merge).
      if (rec0_reached) begin
        rec0_vld_q <= rec1_vld_q;
        rec0_q     <= rec1_q;
        rec1_vld_q <= 1'b0;
        if (acc_irq_q) begin
          if (rec1_vld_q) begin
            rec1_vld_q <= 1'b1;
            rec1_q     <= wseq_acc_i;
          end else begin
            rec0_vld_q <= 1'b1;
            rec0_q     <= wseq_acc_i;
          end
        end
      end else if (acc_irq_q) begin
        if (!rec0_vld_q) begin
          rec0_vld_q <= 1'b1;
          rec0_q     <= wseq_acc_i;
        end else begin
          rec1_vld_q <= 1'b1;
          rec1_q     <= wseq_acc_i;
        end
      end
    end
  end

  assign dps_o = dps_q;
  assign hbd_o = hbd_q;
  assign hbf_o = hbf_q;

  if (WOUT_W < 7) begin : g_check_wout_w
    $error("fa_dma_wcpl: WOUT_W must count 64 outstanding writes");
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every completion answers an accepted write of this engine, DATA or PRDBC.
  a_wc_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    wc_valid_i |-> (wout_q != '0) &&
        ((wc_src_i == FA_SRC_DATA) || (wc_src_i == FA_SRC_PRDBC)));
  a_wout_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wout_q <= WOUT_W'(64));
  // Old completions are a part of the outstanding ones.
  a_old_within_wout :
  assert property (@(posedge clk) disable iff (!rst_n) wc_old_cnt_q <= wout_q);
  // The newer record is taken only with the older one.
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec1_vld_q |-> rec0_vld_q);
`endif

endmodule
