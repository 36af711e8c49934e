// Ingest of the DMA write path: receive FIFO to the staging FIFO, frame state and the
// byte accounting that decides when a burst descriptor may be taken.
//
// Function: while an RX operation is open (rx_open_i), receive entries are popped into the
// staging FIFO up to and including the frame's eof entry. U (unplanned_o) counts payload
// bytes popped and not yet planned, E the bytes known to be full payload entries still in the
// receive FIFO; a descriptor is taken (desc_take_o, a one-cycle pulse) only when U + E of the
// previous cycle covers its bytes, so a burst never waits for data once its request is out.
// The staging FIFO is emptied at each RX start and, under flush, once no accepted burst
// needs it (gen_busy_acc_i low).
// Latency: receive entry to the staging output 1 cycle; a pop counts in U one cycle later.
// Handshakes: receive FIFO valid/ready; staging output valid with stg_pop_i as ready;
// desc_valid_i is a one-cycle offer, taken or not in that cycle.
module fa_dma_wr_in
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    localparam int unsigned RxCntW = $clog2(fa_rx_fifo_entries(CFG)) + 1
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Operation control
    input logic rx_start_i,  // pulse: an RX operation starts
    input logic rx_open_i,  // level: receive pops allowed
    input logic flush_i,
    input logic gen_busy_acc_i,  // the generator is inside an accepted burst
    // Receive FIFO
    input logic rx_valid_i,
    output logic rx_ready_o,
    input logic [CFG.axi_data_w-1:0] rx_data_i,
    input fa_rx_meta_t rx_meta_i,
    input logic [RxCntW-1:0] rx_avail_i,
    input logic rx_frame_avail_i,
    // Frame state
    output logic frame_end_o,  // eof entry popped into staging
    output logic [15:0] unplanned_o,  // payload bytes not yet planned
    output fa_rx_status_t rx_status_o,  // eof entry status
    // Burst descriptor offers (bytes only) and the room of the descriptor FIFO
    input logic desc_valid_i,
    input logic [8:0] desc_bytes_i,  // 1 to 256
    input logic desc_in_ready_i,
    output logic desc_take_o,
    // Staging FIFO output
    output logic stg_out_valid_o,
    input logic stg_pop_i,
    output logic [CFG.axi_data_w-1:0] stg_data_o,
    output logic stg_eof_o
);

  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned DWB = DW / 8;
  localparam int unsigned LW = $clog2(DWB);
  localparam int unsigned MAXB = fa_max_beats(CFG);
  localparam int unsigned STG_DEPTH = MAXB + 4;
  localparam int unsigned UNPL_SAT = 16383;  // U saturation (bytes)

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_dma_wr_in: invalid configuration");
  end

  typedef struct packed {
    logic [DW-1:0] data;
    logic          eof;
  } stg_t;

  // Ingest and frame state
  logic                                rx_pop;
  logic                                frame_end_q;  // eof entry popped
  logic                                frame_end_d;
  fa_rx_status_t                       status_q;
  logic          [               15:0] unpl_q;  // U, two's complement
  logic          [               15:0] ext_q;  // E: payload bytes countable in the receive FIFO
  logic          [         RxCntW-1:0] rx_left;
  logic          [         RxCntW-1:0] cnt1_q;  // entries of the count one cycle ago, left
  logic          [         RxCntW-1:0] cnt2_q;  // entries of the count two cycles ago, left
  logic          [         RxCntW-1:0] cnt1_left;
  logic          [         RxCntW-1:0] cnt2_left;
  logic          [         RxCntW-1:0] full_left;  // the smallest of the three
  logic          [                5:0] pop_bytes;
  logic          [               16:0] have_q;  // U + E of the previous cycle, two's complement
  logic          [               15:0] unpl_pop;  // U after this cycle's pop
  logic          [               15:0] unpl_take;  // and after a take
  // Staging FIFO
  logic                                stg_in_ready;
  stg_t                                stg_in;
  // Staging count: not needed by the logic (room comes from in_ready_o).
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(STG_DEPTH):0] stg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                stg_flush;
  stg_t                                stg_out;

  // ---------------------------------------------------------------------------------------
  // Ingest: receive FIFO to staging, up to and including the eof entry
  // ---------------------------------------------------------------------------------------
  // A payload entry never has sof; only the assertions read it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                meta_sof_unused;
  assign meta_sof_unused = rx_meta_i.sof;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_ready_o = rx_open_i && !frame_end_q && stg_in_ready;
  assign rx_pop = rx_valid_i && rx_ready_o;
  assign frame_end_d = frame_end_q || (rx_pop && rx_meta_i.eof);
  assign pop_bytes = rx_pop ? {1'(0), rx_meta_i.ndw, 2'b00} : '0;
  assign stg_in = '{data: rx_data_i, eof: rx_meta_i.eof};
  // U saturates at 16383: past the planning limit a long frame is popped to its end and
  // only U > 0 (overflow) matters; 16383 + one entry stays clear of the sign bit.
  assign unpl_pop = (!unpl_q[15] && (unpl_q >= 16'(UNPL_SAT))) ? unpl_q : unpl_q + 16'(pop_bytes);
  assign unpl_take = unpl_q + 16'(pop_bytes) - 16'(desc_bytes_i);
  // Entries still countable in the receive FIFO after this cycle's pop. rx_frame_avail_i = 1
  // says an eof entry is among the counted entries, but it may rise up to two cycles after
  // the eof entry is first counted (the frame token and the entry pointer cross separately,
  // doc/fifo.rst), and a lower-bound count need not grow monotonically. While it is 0 the
  // entries known to be full payload entries of this frame are the fewest of the counts of
  // this cycle and of the two before (less the pops since). The chain restarts at each RX
  // start, so the transport's pops before the operation are all counted.
  assign rx_left = (rx_avail_i > RxCntW'(rx_pop)) ? (rx_avail_i - RxCntW'(rx_pop)) : '0;
  assign cnt1_left = (cnt1_q > RxCntW'(rx_pop)) ? (cnt1_q - RxCntW'(rx_pop)) : '0;
  assign cnt2_left = (cnt2_q > RxCntW'(rx_pop)) ? (cnt2_q - RxCntW'(rx_pop)) : '0;
  always_comb begin
    full_left = rx_left;
    if (cnt1_left < full_left) begin
      full_left = cnt1_left;
    end
    if (cnt2_left < full_left) begin
      full_left = cnt2_left;
    end
  end
  // U is signed: a burst may take bytes still in the receive FIFO (counted in E), which
  // makes U negative until they are popped. have_q = U + E of the previous cycle: still a
  // lower bound now, because only a take lowers it and the planner never offers in two
  // consecutive cycles (entries popped meanwhile move from E to U).

  assign desc_take_o = desc_valid_i && desc_in_ready_i && !flush_i && !have_q[16] &&
      (17'(desc_bytes_i) <= have_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end_q <= 1'b0;
      status_q    <= '0;
      unpl_q      <= '0;
      ext_q       <= '0;
      have_q      <= '0;
      cnt1_q      <= '0;
      cnt2_q      <= '0;
    end else if (rx_start_i) begin
      frame_end_q <= 1'b0;
      status_q    <= '0;
      unpl_q      <= '0;
      ext_q       <= '0;
      have_q      <= '0;
      cnt1_q      <= rx_left;
      cnt2_q      <= '0;
    end else begin
      frame_end_q <= frame_end_d;
      cnt1_q <= rx_left;
      cnt2_q <= cnt1_left;
      // Both sums are formed beside the take decision, which only selects.
      unpl_q <= desc_take_o ? unpl_take : unpl_pop;
      have_q <= {unpl_q[15], unpl_q} + {1'b0, ext_q};
      // With an eof entry among the counted entries (rx_frame_avail_i) or already popped,
      // nothing in the receive FIFO is known to be a full payload entry.
      if (rx_open_i && !frame_end_d && !rx_frame_avail_i) begin
        ext_q <= 16'({full_left, LW'(0)});
      end else begin
        ext_q <= '0;
      end
      if (rx_pop && rx_meta_i.eof) begin
        status_q <= rx_meta_i.status;
      end
    end
  end

  assign frame_end_o = frame_end_q;
  assign unplanned_o = unpl_q;
  assign rx_status_o = status_q;

  // Staging is emptied at each RX start and, under flush, once no accepted burst needs it.
  assign stg_flush   = rx_start_i || (flush_i && !gen_busy_acc_i);

  fa_sync_fifo #(
      .WIDTH  ($bits(stg_t)),
      .DEPTH  (STG_DEPTH),
      .USE_RAM(1'b0)
  ) u_stg (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (stg_flush),
      .in_valid_i (rx_pop),
      .in_ready_o (stg_in_ready),
      .in_data_i  (stg_in),
      .out_valid_o(stg_out_valid_o),
      .out_ready_i(stg_pop_i),
      .out_data_o (stg_out),
      .count_o    (stg_count)
  );


  assign stg_data_o = stg_out.data;
  assign stg_eof_o  = stg_out.eof;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_stg_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rx_pop |-> stg_in_ready);
  a_stg_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) stg_pop_i |-> stg_out_valid_o);
  a_rx_full_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_pop && !rx_meta_i.eof |-> (32'(rx_meta_i.ndw) == DW / 32) && !rx_meta_i.sof);
  // have_q is valid only because data takes never come in consecutive cycles.
  a_takes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take_o |=> !desc_take_o);
`endif

endmodule
