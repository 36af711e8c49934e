// Memory write path of the DMA engine: receive FIFO to write bursts (RX), and the PRD
// byte-count beat (PRDBC, pushed straight into the request queue and the write data FIFO).
//
// Function: while an RX operation is open, receive entries are popped into a staging FIFO
// up to and including the frame's eof entry; burst descriptors (one-cycle offers) are taken
// only when every byte is already popped or countable in the receive FIFO (both in
// fa_dma_wr_in). A two-stage generator turns each descriptor into beats: G1 decides pops and
// the beat's byte range and rotate amount, G2 rotates the current and previous staging
// entries to the memory lanes and builds the strobes. The burst's request enters the request
// queue together with its first beat, so a request is offered only once its first beat is
// ready. After the last descriptor (finish_i) the rest of the frame is dropped up to and
// including the eof entry.
// Latency: descriptor taken to its request offered: 3 cycles with data present; then one
// beat per cycle, and the next burst's beats follow without a gap when its descriptor is
// waiting (bursts of two beats or more).
// Handshakes: receive FIFO, write request and write data valid/ready; wd_valid_o only for
// beats of accepted requests; an accepted burst's beats are never interrupted by the source.
// flush_i: unaccepted requests and their beats are dropped; an accepted burst still streams.
module fa_dma_wr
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
    input logic finish_i,  // level: no more descriptors
    input logic flush_i,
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
    // Burst descriptors (one-cycle offers)
    input logic desc_valid_i,
    output logic desc_take_o,
    input logic [FA_ADDR_W-1:0] desc_addr_i,  // address of the first byte
    input logic [8:0] desc_bytes_i,  // 1 to 256
    input logic [FA_LEN_W-1:0] desc_len_i,  // beats - 1
    input logic desc_irq_i,  // ends a PRD entry with I = 1
    // PRDBC: one dword write, held until taken; only while the generator is idle
    input logic imm_valid_i,
    output logic imm_take_o,
    input logic [FA_ADDR_W-1:0] imm_addr_i,  // dword-aligned byte address
    input logic [31:0] imm_data_i,
    // Memory write
    output logic wr_req_valid_o,
    input logic wr_req_ready_i,
    output fa_mem_req_t wr_req_o,
    output logic wr_req_irq_o,  // with wr_req: DPS flag
    output logic wd_valid_o,
    input logic wd_ready_i,
    output logic [CFG.axi_data_w-1:0] wd_data_o,
    output logic [CFG.axi_data_w/8-1:0] wd_strb_o,
    output logic wd_last_o,
    // Status
    output logic all_acc_o,  // every taken desc accepted
    output logic gen_busy_acc_o,  // inside an accepted burst
    output logic gen_idle_o,  // nothing queued or generating
    output logic idle_o  // nothing pending at all
);

  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned DWB = DW / 8;
  localparam int unsigned NDW = DW / 32;
  localparam int unsigned LW = $clog2(DWB);
  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned WQ_DEPTH = 2;
  localparam int unsigned WD_DEPTH = 4;

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_dma_wr: invalid configuration");
  end
  if ((DW != 64) && (DW != 128)) begin : g_dw_check
    $error("fa_dma_wr: axi_data_w must be 64 or 128");
  end

  typedef logic [LW-1:0] lane_t;
  typedef logic [LW:0] lcnt_t;  // 0..DWB bytes

  typedef struct packed {
    logic [FA_ADDR_W-1:0] addr;
    logic [8:0]           bytes;
    logic [FA_LEN_W-1:0]  len;
    logic                 irq;
  } desc_t;

  typedef struct packed {
    fa_mem_req_t req;
    logic        irq;
  } wq_t;

  typedef struct packed {
    logic [DW-1:0]  data;
    logic [DWB-1:0] strb;
    logic           last;
  } wd_t;

  typedef enum logic [1:0] {
    G_IDLE  = 2'd0,
    G_BURST = 2'd1,
    G_DRAIN = 2'd2
  } gen_state_e;

  // Staging FIFO output
  logic                              stg_out_valid;
  logic                              stg_pop;
  logic       [              DW-1:0] stg_data;
  logic                              stg_eof;
  // Descriptor FIFO
  desc_t                             desc_in;
  logic                              desc_in_ready;
  logic                              desc_out_valid;
  logic                              desc_pop;
  desc_t                             desc_out;
  // Descriptor count: not needed by the logic.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(DESC_DEPTH):0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // Generator G1
  gen_state_e                        gst_q;
  gen_state_e                        gst_d;
  logic       [       FA_ADDR_W-1:0] g_addr_q;
  logic       [        FA_LEN_W-1:0] g_len_q;
  logic                              g_irq_q;
  lane_t                             g_a0_q;  // first lane of the burst
  logic       [                 8:0] g_bleft_q;  // bytes left
  logic       [        FA_LEN_W-1:0] g_beats_q;  // beats issued
  logic                              g_first_q;  // next beat is the burst's first
  logic                              g_pushed_q;  // the burst's request is in the queue
  lcnt_t                             avail_q;  // unconsumed bytes of cur_q
  logic                              drained_q;  // eof entry popped by the generator
  logic       [              DW-1:0] cur_q;  // last staging entry popped
  logic       [              DW-1:0] prev_q;  // the one before
  lane_t                             b_first;
  lcnt_t                             b_n;
  logic                              b_pop;
  logic                              b_span;
  lane_t                             b_rot;
  logic                              b_last;
  logic                              g_issue;
  logic                              g_credit;
  logic                              g_acc_q;  // the current burst's request was accepted
  logic                              g_hold;
  logic                              g_abort;
  // Generator G2
  logic                              g2_vld_q;
  logic                              g2_first_q;
  logic                              g2_last_q;
  logic                              g2_span_q;
  lane_t                             g2_rot_q;
  lane_t                             g2_lo_q;
  lane_t                             g2_hi_q;
  logic       [              DW-1:0] g2_data;
  logic       [             DWB-1:0] g2_strb;
  logic       [              DW-1:0] rot_cur;
  logic       [              DW-1:0] rot_prev;
  // PRDBC beat
  wq_t                               imm_wq;
  wd_t                               imm_wd;
  // Request queue and write data FIFO
  wq_t                               g2_wq;
  wq_t                               wq_in;
  logic                              wq_push;
  logic                              wq_in_ready;
  logic                              wq_out_valid;
  wq_t                               wq_out;
  logic       [  $clog2(WQ_DEPTH):0] wq_count;
  logic                              wq_pop;
  wd_t                               wd_in;
  logic                              wd_push;
  logic                              wd_in_ready;
  logic                              wd_out_valid;
  wd_t                               wd_out;
  logic       [  $clog2(WD_DEPTH):0] wd_count;
  logic                              wd_pop;
  logic                              wd_fire;
  logic                              wd_discard;
  logic                              flush_q;
  logic       [                 2:0] acc_open_q;  // accepted bursts with beats still to send

  // ---------------------------------------------------------------------------------------
  // Ingest: receive FIFO to staging, up to and including the eof entry
  // ---------------------------------------------------------------------------------------
  fa_dma_wr_in #(
      .CFG(CFG)
  ) u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_start_i      (rx_start_i),
      .rx_open_i       (rx_open_i),
      .flush_i         (flush_i),
      .gen_busy_acc_i  (gen_busy_acc_o),
      .rx_valid_i      (rx_valid_i),
      .rx_ready_o      (rx_ready_o),
      .rx_data_i       (rx_data_i),
      .rx_meta_i       (rx_meta_i),
      .rx_avail_i      (rx_avail_i),
      .rx_frame_avail_i(rx_frame_avail_i),
      .frame_end_o     (frame_end_o),
      .unplanned_o     (unplanned_o),
      .rx_status_o     (rx_status_o),
      .desc_valid_i    (desc_valid_i),
      .desc_bytes_i    (desc_bytes_i),
      .desc_in_ready_i (desc_in_ready),
      .desc_take_o     (desc_take_o),
      .stg_out_valid_o (stg_out_valid),
      .stg_pop_i       (stg_pop),
      .stg_data_o      (stg_data),
      .stg_eof_o       (stg_eof)
  );

  // ---------------------------------------------------------------------------------------
  // Descriptor FIFO
  // ---------------------------------------------------------------------------------------
  assign desc_in = '{addr: desc_addr_i, bytes: desc_bytes_i, len: desc_len_i, irq: desc_irq_i};

  fa_sync_fifo #(
      .WIDTH  ($bits(desc_t)),
      .DEPTH  (DESC_DEPTH),
      .USE_RAM(1'b0)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush_i),
      .in_valid_i (desc_take_o),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in),
      .out_valid_o(desc_out_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc_out),
      .count_o    (desc_count)
  );

  // ---------------------------------------------------------------------------------------
  // Generator G1: one beat decision per cycle
  // ---------------------------------------------------------------------------------------
  // Beat byte range: the first beat starts at the burst's first lane, later beats at lane 0.
  // The beat needs the next staging entry when its bytes exceed those left in cur_q; its
  // bytes then span cur_q and the new entry unless cur_q was used up. rot maps memory lane j
  // to stream lane (j + rot) mod DWB; it is the same for every beat of a burst.
  always_comb begin
    lcnt_t room;
    lane_t src_lane;
    b_first  = g_first_q ? g_a0_q : '0;
    room     = lcnt_t'(DWB) - lcnt_t'(b_first);
    b_n      = (10'(g_bleft_q) < 10'(room)) ? lcnt_t'(g_bleft_q) : room;
    b_pop    = (b_n > avail_q);
    b_span   = b_pop && (avail_q != '0);
    src_lane = lane_t'(lcnt_t'(DWB) - avail_q);
    b_rot    = src_lane - b_first;
    b_last   = (g_beats_q == g_len_q);
  end

  // Room for the beat in the data FIFO (counting the one in G2) and, for a first beat, for
  // the request in the request queue.
  assign g_credit  = (32'(wd_count) + 32'(g2_vld_q) < WD_DEPTH) &&
      (!g_first_q || (32'(wq_count) + 32'(g2_vld_q && g2_first_q) < WQ_DEPTH));
  // Flush: a burst whose request is not accepted is not generated further. Acceptance is
  // taken from g_acc_q (registered, no path from wr_req_ready_i into the generator): in the
  // first flush cycle the request may still be accepted, so G1 only holds; from the next
  // cycle on g_acc_q is final (the request queue was emptied) and an unaccepted burst ends.
  assign g_hold = (flush_i || flush_q) && !g_acc_q;
  assign g_abort = flush_q && !g_acc_q;
  assign g_issue = (gst_q == G_BURST) && !g_hold && g_credit && (!b_pop || stg_out_valid);

  always_comb begin
    gst_d    = gst_q;
    desc_pop = 1'b0;
    stg_pop  = 1'b0;
    unique case (gst_q)
      G_IDLE: begin
        if (!flush_i) begin
          if (desc_out_valid) begin
            desc_pop = 1'b1;
            gst_d    = G_BURST;
          end else if (finish_i && !drained_q) begin
            gst_d = G_DRAIN;
          end
        end
      end
      G_BURST: begin
        stg_pop = g_issue && b_pop;
        if (g_abort) begin
          gst_d = G_IDLE;
        end else if (g_issue && b_last) begin
          // The next descriptor is taken with the last beat, so bursts follow without a
          // bubble. Not after a one-beat burst: its request is built from the burst
          // registers when its first beat reaches G2, one cycle after this one.
          if (desc_out_valid && !g_first_q && !flush_i) begin
            desc_pop = 1'b1;
          end else begin
            gst_d = G_IDLE;
          end
        end
      end
      G_DRAIN: begin
        stg_pop = stg_out_valid && !drained_q && !flush_i;
        if (flush_i || drained_q || (stg_pop && stg_eof)) begin
          gst_d = G_IDLE;
        end
      end
      default: gst_d = G_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gst_q      <= G_IDLE;
      g_first_q  <= 1'b0;
      g_pushed_q <= 1'b0;
      g_acc_q    <= 1'b0;
      g_bleft_q  <= '0;
      g_beats_q  <= '0;
      avail_q    <= '0;
      drained_q  <= 1'b0;
    end else begin
      gst_q <= gst_d;
      if (desc_pop) begin
        g_first_q  <= 1'b1;
        g_pushed_q <= 1'b0;
        g_bleft_q  <= desc_out.bytes;
        g_beats_q  <= '0;
      end else if (g_issue) begin
        g_first_q <= 1'b0;
        g_bleft_q <= g_bleft_q - 9'(b_n);
        g_beats_q <= g_beats_q + FA_LEN_W'(1);
      end
      // The current burst's request leaves the queue: it is the newest entry, so the only one
      // when the queue holds one.
      if (desc_pop) begin
        g_acc_q <= 1'b0;
      end else if (g_pushed_q && wq_pop && (wq_count == 1)) begin
        g_acc_q <= 1'b1;
      end
      // A first-beat push in the cycle a new descriptor is taken belongs to the previous
      // burst: the new burst starts unpushed. (A descriptor taken with a last beat never
      // meets a first beat in G2: that beat was not its burst's first.)
      if (g2_vld_q && g2_first_q && !desc_pop) begin
        g_pushed_q <= 1'b1;
      end
      if (rx_start_i) begin
        avail_q   <= '0;
        drained_q <= 1'b0;
      end else begin
        if (g_issue) begin
          avail_q <= avail_q + (b_pop ? lcnt_t'(DWB) : '0) - b_n;
        end
        // A flush empties the staging FIFO: nothing of the frame is left to drop.
        if ((stg_pop && stg_eof) || (flush_i && !gen_busy_acc_o)) begin
          drained_q <= 1'b1;
        end
      end
    end
  end

  // Burst and data registers (datapath: enables, no reset).
  always_ff @(posedge clk) begin
    if (desc_pop) begin
      g_addr_q <= {desc_out.addr[FA_ADDR_W-1:LW], LW'(0)};
      g_len_q  <= desc_out.len;
      g_irq_q  <= desc_out.irq;
      g_a0_q   <= desc_out.addr[LW-1:0];
    end
    if (stg_pop && (gst_q == G_BURST)) begin
      prev_q <= cur_q;
      cur_q  <= stg_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Generator G2: rotate to memory lanes, strobes, push beat and request
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2_vld_q <= 1'b0;
    end else begin
      g2_vld_q <= g_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (g_issue) begin
      g2_first_q <= g_first_q;
      g2_last_q  <= b_last;
      g2_span_q  <= b_span;
      g2_rot_q   <= b_rot;
      g2_lo_q    <= b_first;
      g2_hi_q    <= lane_t'(lcnt_t'(b_first) + b_n - lcnt_t'(1));
    end
  end

  // Barrel rotators: lane j takes lane (j + rot) mod DWB.
  assign rot_cur  = DW'({cur_q, cur_q} >> {g2_rot_q, 3'b000});
  assign rot_prev = DW'({prev_q, prev_q} >> {g2_rot_q, 3'b000});

  always_comb begin
    for (int j = 0; j < DWB; j++) begin
      // Lanes j with j + rot < DWB come from the older entry when the beat spans two.
      if (g2_span_q && ((LW + 1)'(j) + (LW + 1)'(g2_rot_q) < (LW + 1)'(DWB))) begin
        g2_data[j*8+:8] = rot_prev[j*8+:8];
      end else begin
        g2_data[j*8+:8] = rot_cur[j*8+:8];
      end
      g2_strb[j] = (lane_t'(j) >= g2_lo_q) && (lane_t'(j) <= g2_hi_q);
    end
  end

  always_comb begin
    g2_wq          = '0;
    g2_wq.req.addr = g_addr_q;
    g2_wq.req.len  = g_len_q;
    g2_wq.req.tag  = '{src: FA_SRC_DATA, idx: 4'd0};
    g2_wq.irq      = g_irq_q;
  end

  // PRDBC: one beat, the dword replicated in every lane, strobes on its four bytes. It
  // enters the queues directly: the generator is idle (no burst of an earlier operation is
  // still to be generated), so it follows every earlier burst in request and data order.
  assign imm_take_o = imm_valid_i && !flush_i && wq_in_ready && wd_in_ready && !g2_vld_q;

  always_comb begin
    imm_wq          = '0;
    imm_wq.req.addr = {imm_addr_i[FA_ADDR_W-1:LW], LW'(0)};
    imm_wq.req.len  = '0;
    imm_wq.req.tag  = '{src: FA_SRC_PRDBC, idx: 4'd0};
    imm_wd.data     = {NDW{imm_data_i}};
    imm_wd.strb     = DWB'(4'hF) << imm_addr_i[LW-1:0];
    imm_wd.last     = 1'b1;
  end

  assign wq_push = (g2_vld_q && g2_first_q) || imm_take_o;
  assign wq_in   = imm_take_o ? imm_wq : g2_wq;
  assign wd_push = g2_vld_q || imm_take_o;
  assign wd_in   = imm_take_o ? imm_wd : '{data: g2_data, strb: g2_strb, last: g2_last_q};

  fa_sync_fifo #(
      .WIDTH  ($bits(wq_t)),
      .DEPTH  (WQ_DEPTH),
      .USE_RAM(1'b0)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush_i),
      .in_valid_i (wq_push),
      .in_ready_o (wq_in_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_out_valid),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wq_out),
      .count_o    (wq_count)
  );

  assign wr_req_valid_o = wq_out_valid;
  assign wr_req_o       = wq_out.req;
  assign wr_req_irq_o   = wq_out.irq;
  assign wq_pop         = wq_out_valid && wr_req_ready_i;

  fa_sync_fifo #(
      .WIDTH  ($bits(wd_t)),
      .DEPTH  (WD_DEPTH),
      .USE_RAM(1'b0)
  ) u_wd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wd_push),
      .in_ready_o (wd_in_ready),
      .in_data_i  (wd_in),
      .out_valid_o(wd_out_valid),
      .out_ready_i(wd_pop),
      .out_data_o (wd_out),
      .count_o    (wd_count)
  );

  // Beats leave only for accepted requests. Under flush, once no accepted burst is open, the
  // remaining beats belong to withdrawn requests and are dropped. flush_q delays the drop by
  // a cycle so that a request accepted in the first flush cycle is counted first.
  assign wd_valid_o = wd_out_valid && (acc_open_q != '0);
  assign wd_fire    = wd_valid_o && wd_ready_i;
  assign wd_discard = flush_i && flush_q && (acc_open_q == '0) && wd_out_valid;
  assign wd_pop     = wd_fire || wd_discard;
  assign wd_data_o  = wd_out.data;
  assign wd_strb_o  = wd_out.strb;
  assign wd_last_o  = wd_out.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_open_q <= '0;
      flush_q    <= 1'b0;
    end else begin
      flush_q    <= flush_i;
      acc_open_q <= acc_open_q + 3'(wq_pop) - 3'(wd_fire && wd_out.last);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------
  assign all_acc_o      = !desc_out_valid && (wq_count == '0) && !(g2_vld_q && g2_first_q) &&
      !((gst_q == G_BURST) && !g_pushed_q);
  // In the first flush cycle a burst may be accepted unseen: counted as busy then.
  assign gen_busy_acc_o = (gst_q == G_BURST) && (g_acc_q || !flush_q);
  assign gen_idle_o = (gst_q == G_IDLE) && !g2_vld_q && !desc_out_valid;
  assign idle_o = gen_idle_o && (wq_count == '0) && !wd_out_valid && (acc_open_q == '0);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_pop_after_eof :
  assert property (@(posedge clk) disable iff (!rst_n) stg_pop |-> !drained_q);
  a_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take_o |-> desc_in_ready);
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (g2_vld_q && g2_first_q) |-> wq_in_ready || flush_i);
  a_wd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) g2_vld_q |-> wd_in_ready);
  // No burst needs bytes past the frame's end: once the eof entry is in, a beat that needs
  // a staging entry always finds one (U + E never counted bytes that do not exist).
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gst_q == G_BURST) && !g_hold && !flush_i && b_pop && frame_end_o |-> stg_out_valid);
  // The PRDBC beat is injected only while the generator is idle.
  a_imm_gen_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    imm_take_o |-> (gst_q == G_IDLE) && !desc_out_valid && !g2_vld_q);
  a_strb_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid_o |-> (wd_strb_o != '0));
  // Once its request is accepted, a burst's beats follow without a bubble of our making.
  a_wd_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    wd_fire && !wd_last_o && !flush_i |=> wd_valid_o);
  a_wd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wd_valid_o && !wd_ready_i |=> wd_valid_o && $stable(
      wd_data_o
  ) && $stable(
      wd_strb_o
  ));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid_o && !wr_req_ready_i && !flush_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_acc_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) acc_open_q != 3'd7);
  a_avail_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) avail_q <= lcnt_t'(DWB));
`endif

endmodule
