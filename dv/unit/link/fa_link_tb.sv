// Link-layer unit testbench: the design's fa_link and fa_port_cdc (transport FIFOs and clock
// crossing) against the drive model's own link layer through the PHY model.
//
// The testbench plays the core side of fa_port_cdc (writes frames into the transmit FIFO with
// random entry sizes and stalls, pops the receive FIFO with random stalls, takes every transmit
// result) and a minimal OOB sequencer (COMRESET, COMWAKE, rate_sel; the pins belong to the link
// once phy_ready is up). The drive model runs with its ATA device off: frames go straight to
// and from its link layer. fa_link_sb pairs both ends frame by frame.
// Test selection: +test=<name> (the case list at the end; a "_bd" suffix is ignored);
// +seed=<n> seeds the stimulus; +rate=<0..2> where a test takes the rate from the command line.
// A cycle watchdog (+max_cycles, core cycles) fails a test that hangs. The last line is
// "PASS <test>" or "FAIL <test>: <reason>".
`timescale 1ns / 1ps
module fa_link_tb
  import fa_pkg::*;
  import fa_drive_pkg::*;
  import fa_link_tb_pkg::*;
#(
    parameter int unsigned CFG_SEL = 0  // 0 storage-server, 1 boot-drive
);

  localparam fa_cfg_t CFG = (CFG_SEL == 0) ? FA_CFG_STORAGE_SERVER : FA_CFG_BOOT_DRIVE;
  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned NDW = DW / 32;
  localparam int unsigned RXA_W = $clog2(fa_rx_fifo_entries(CFG)) + 1;
  localparam int unsigned TXA_W = $clog2(fa_tx_fifo_entries(CFG)) + 1;
  localparam int unsigned COMRESET_CYCLES = 480;  // eight bursts (Serial ATA: six or more)
  localparam int unsigned COMWAKE_CYCLES = 240;
  localparam int unsigned OOB_TIMEOUT = 20000;

  // Behavioural testbench: processes update their own state in program order.
  /* verilator lint_off BLKSEQ */

  // -----------------------------------------------------------------------------------------------
  // Clocks and resets
  // -----------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic phy_clk;
  logic link_rst_n;

  initial begin
    clk = 1'b0;
    #0.37;
    forever #1.0 clk = !clk;
  end

  fa_rst_sync u_link_rst (
      .clk     (phy_clk),
      .arst_n_i(rst_n),
      .rst_n_o (link_rst_n)
  );

  // -----------------------------------------------------------------------------------------------
  // Design: fa_port_cdc and fa_link
  // -----------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // design outputs this test does not check
  logic          [RXA_W-1:0] rx_avail;
  logic          [TXA_W-1:0] tx_free;
  fa_link_evt_t              evt;  // only some bits are counted
  logic                      rx_frame_avail;
  fa_link_sts_t              lsts;
  logic                      tx_flush_done;
  fa_link_ctl_t              lctl;
  logic                      rx_comwake;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      rx_valid;
  logic                      rx_ready;
  logic          [   DW-1:0] rx_data;
  fa_rx_meta_t               rx_meta;
  logic                      tx_valid;
  logic                      tx_ready;
  logic          [   DW-1:0] tx_data;
  fa_tx_meta_t               tx_meta;
  logic                      txs_valid;
  fa_tx_status_t             txs;
  logic                      tx_flush;

  logic                      lrx_valid;
  logic          [     31:0] lrx_data;
  logic                      lrx_sof;
  logic                      lrx_eof;
  fa_rx_status_t             lrx_status;
  logic                      lrx_overflow;
  logic                      lrx_hold;
  logic                      lrx_can_start;
  logic                      ltx_valid;
  logic                      ltx_ready;
  logic          [     31:0] ltx_data;
  logic                      ltx_sof;
  logic                      ltx_eof;
  logic                      ltx_abort;
  logic                      ltxs_valid;
  fa_tx_status_t             ltxs;
  fa_link_evt_t              levt;
  fa_link_sts_t              link_sts;

  logic          [     31:0] phy_tx_data;
  logic          [      3:0] phy_tx_charisk;
  logic                      phy_tx_ready;
  logic          [     31:0] phy_rx_data;
  logic          [      3:0] phy_rx_charisk;
  logic                      phy_rx_valid;
  logic                      phy_rx_code_err;
  logic                      phy_ready;
  logic                      link_up;

  logic                      tx_comreset;
  logic                      tx_comwake;
  logic          [      1:0] rate_sel;
  logic                      rx_cominit;
  logic                      rx_signal_detect;

  assign tx_flush = 1'b0;
  assign link_sts = '{
          det: link_up ? FA_DET_ESTABLISHED : 4'h0,
          spd: {2'b00, rate_sel} + 4'd1,
          ipm: 4'h1,
          present: rx_signal_detect,
          up: link_up
      };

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
      .txs_ready_i     (1'b1),
      .txs_o           (txs),
      .evt_o           (evt),
      .lsts_o          (lsts),
      .lctl_i          ('0),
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
      .lsts_i          (link_sts),
      .lctl_o          (lctl)
  );

  fa_link #(
      .CFG(CFG)
  ) u_link (
      .clk              (phy_clk),
      .rst_n            (link_rst_n),
      .phy_tx_data_o    (phy_tx_data),
      .phy_tx_charisk_o (phy_tx_charisk),
      .phy_tx_ready_i   (phy_tx_ready),
      .phy_rx_data_i    (phy_rx_data),
      .phy_rx_charisk_i (phy_rx_charisk),
      .phy_rx_valid_i   (phy_rx_valid),
      .phy_rx_code_err_i(phy_rx_code_err),
      .oob_tx_en_i      (!phy_ready),
      .oob_tx_data_i    (FA_D10_2_DWORD),
      .oob_tx_charisk_i (FA_DATA_CHARISK),
      .phy_rdy_i        (phy_ready),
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
      .evt_o            (levt)
  );

  // -----------------------------------------------------------------------------------------------
  // PHY and drive models
  // -----------------------------------------------------------------------------------------------
  logic        dev_strobe;
  logic        dev_link_up;
  logic        dev_reset;
  logic        dev_rx_valid;
  logic [31:0] dev_rx_data;
  logic [ 3:0] dev_rx_charisk;
  logic [31:0] dev_tx_data;
  logic [ 3:0] dev_tx_charisk;

  fa_phy_model #(
      .PORT         (0),
      .SEED         (7),
      .CLK_OFFSET_PS(1234),
      .CLK_JITTER_PS(25)
  ) u_phy (
      .phy_clk         (phy_clk),
      .tx_data         (phy_tx_data),
      .tx_charisk      (phy_tx_charisk),
      .tx_ready        (phy_tx_ready),
      .rx_data         (phy_rx_data),
      .rx_charisk      (phy_rx_charisk),
      .rx_valid        (phy_rx_valid),
      .rx_code_err     (phy_rx_code_err),
      .tx_comreset     (tx_comreset),
      .tx_comwake      (tx_comwake),
      .rate_sel        (rate_sel),
      .rx_cominit      (rx_cominit),
      .rx_comwake      (rx_comwake),
      .rx_signal_detect(rx_signal_detect),
      .phy_ready       (phy_ready),
      .dev_strobe      (dev_strobe),
      .dev_link_up     (dev_link_up),
      .dev_reset       (dev_reset),
      .dev_rx_valid    (dev_rx_valid),
      .dev_rx_data     (dev_rx_data),
      .dev_rx_charisk  (dev_rx_charisk),
      .dev_tx_data     (dev_tx_data),
      .dev_tx_charisk  (dev_tx_charisk)
  );

  fa_drive_model #(
      .PORT(0),
      .SEED(7)
  ) u_drive (
      .clk           (phy_clk),
      .dev_strobe    (dev_strobe),
      .dev_link_up   (dev_link_up),
      .dev_reset     (dev_reset),
      .dev_rx_valid  (dev_rx_valid),
      .dev_rx_data   (dev_rx_data),
      .dev_rx_charisk(dev_rx_charisk),
      .dev_tx_data   (dev_tx_data),
      .dev_tx_charisk(dev_tx_charisk)
  );

  // -----------------------------------------------------------------------------------------------
  // Test state and stimulus functions
  // -----------------------------------------------------------------------------------------------
  fa_link_sb sb;
  string test_name;
  bit [31:0] tb_rng;
  int unsigned frame_seq;
  longint unsigned core_cycle;
  longint unsigned max_cycles;
  int unsigned plus_rate;

  // core-side knobs
  int unsigned tx_stall_pm;  // chance per cycle to start a transmit-write stall, per mille
  int unsigned tx_stall_len;  // core cycles of such a stall
  int unsigned rx_stall_pm;  // chance per cycle to start a receive-pop stall, per mille
  int unsigned rx_stall_len;  // core cycles of such a stall
  bit rx_pause;  // the core pops nothing while set
  bit tx_full_entries;  // write only full entries (otherwise random 1..NDW dwords)

  // transmit results at the link and at the core (diagnostics)
  int unsigned n_ltxs;
  int unsigned n_txs;

  // event counters (core domain)
  int unsigned ev_diag_b;
  int unsigned ev_diag_c;
  int unsigned ev_diag_h;
  int unsigned ev_diag_s;
  int unsigned ev_link_up;
  int unsigned ev_link_down;

  initial begin
    sb = new();
    tb_rng = 32'h1;
    frame_seq = 0;
    core_cycle = 0;
    n_ltxs = 0;
    n_txs = 0;
    tx_stall_pm = 0;
    tx_stall_len = 0;
    rx_stall_pm = 0;
    rx_stall_len = 0;
    rx_pause = 1'b0;
    tx_full_entries = 1'b0;
    ev_diag_b = 0;
    ev_diag_c = 0;
    ev_diag_h = 0;
    ev_diag_s = 0;
    ev_link_up = 0;
    ev_link_down = 0;
  end

  function automatic bit [31:0] rnd();
    tb_rng = rng_next(tb_rng);
    return tb_rng;
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return (per_mille != 0) && ((rnd() % 1000) < per_mille);
  endfunction

  // Frame length: 1 to 2049 dwords with the ends and the middle well represented.
  function automatic int unsigned rand_len();
    case (rnd() % 8)
      0: return rnd_range(1, 8);
      1: return rnd_range(2040, 2049);
      2: return 2049;
      3: return rnd_range(9, 300);
      default: return rnd_range(1, 2049);
    endcase
  endfunction

  // dword 0: sequence number, direction mark and a FIS type byte; the rest random.
  function automatic dw_q_t make_frame(int unsigned len, bit [7:0] ty, bit d2h);
    dw_q_t d;
    frame_seq++;
    d.push_back({frame_seq[15:0], 7'd0, d2h, ty});
    for (int unsigned i = 1; i < len; i++) d.push_back(rnd());
    return d;
  endfunction

  function automatic bit [7:0] rand_type();
    return chance(500) ? FIS_DATA : FIS_H2D_REG;
  endfunction

  always @(posedge phy_clk) if (ltxs_valid) n_ltxs++;
  always @(posedge clk) if (txs_valid) n_txs++;

  // +trace: state changes of both link layers.
  int unsigned trace_host_q;
  link_state_e trace_drive_q;
  logic trace_rdy_q;
  logic trace_rst_q;
  always @(posedge phy_clk) begin
    if ($test$plusargs("trace")) begin
      if (int'(u_link.u_fsm.state_q) != trace_host_q || u_drive.link.state != trace_drive_q)
        $display(
            "%0t trace: host %s drive %s ltxs %b",
            $time,
            u_link.u_fsm.state_q.name(),
            u_drive.link.state.name(),
            ltxs_valid
        );
      if (phy_ready != trace_rdy_q || link_rst_n != trace_rst_q)
        $display("%0t trace: phy_ready %b link_rst_n %b", $time, phy_ready, link_rst_n);
      trace_rdy_q   = phy_ready;
      trace_rst_q   = link_rst_n;
      trace_host_q  = int'(u_link.u_fsm.state_q);
      trace_drive_q = u_drive.link.state;
    end
  end

  function automatic void fail_now(string why);
    $display("%s: drive link %s, host link state %0d, link results %0d, core results %0d",
             test_name, u_drive.link.state.name(), u_link.u_fsm.state_q, n_ltxs, n_txs);
    if (sb.drv_rx.size() > 0)
      $display(
          "%s: first drive record: ok %0d aborted %0d crc %0d why '%s' %0d dwords",
          test_name,
          sb.drv_rx[0].answered_ok,
          sb.drv_rx[0].aborted,
          sb.drv_rx[0].crc_ok,
          sb.drv_rx[0].why,
          sb.drv_rx[0].dw.size()
      );
    $display("FAIL %s: %s", test_name, why);
    $finish;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Core side: transmit FIFO writer
  // -----------------------------------------------------------------------------------------------
  dw_q_t host_txq[$];
  dw_q_t tx_cur;
  bit tx_active;
  int unsigned tx_pos;
  int unsigned tx_ndw_out;
  int unsigned tx_stall;

  function automatic void host_send(dw_q_t f);
    sb.h2d_sent.push_back(f);
    host_txq.push_back(f);
  endfunction

  always @(posedge clk) begin
    int unsigned n;
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_active = 1'b0;
      tx_stall  = 0;
    end else begin
      if (tx_valid && tx_ready) begin
        tx_pos += tx_ndw_out;
        if (tx_pos >= tx_cur.size()) tx_active = 1'b0;
      end
      if (!tx_valid || tx_ready) begin
        if (tx_stall > 0) tx_stall--;
        else if (chance(tx_stall_pm)) tx_stall = tx_stall_len;
        if (!tx_active && host_txq.size() > 0) begin
          tx_cur = host_txq.pop_front();
          tx_pos = 0;
          tx_active = 1'b1;
        end
        if (tx_active && tx_stall == 0) begin
          n = tx_full_entries ? NDW : rnd_range(1, NDW);
          if (n > tx_cur.size() - tx_pos) n = tx_cur.size() - tx_pos;
          tx_ndw_out = n;
          for (int unsigned l = 0; l < NDW; l++) begin
            tx_data[32*l+:32] <= (l < n) ? tx_cur[tx_pos+l] : rnd();
          end
          tx_meta  <= '{sof: (tx_pos == 0), eof: (tx_pos + n == tx_cur.size()), ndw: FA_NDW_W'(n)};
          tx_valid <= 1'b1;
        end else begin
          tx_valid <= 1'b0;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Core side: receive FIFO reader, transmit results, events
  // -----------------------------------------------------------------------------------------------
  dw_q_t rx_cur;
  bit rx_open;
  int unsigned rx_stall;

  always @(posedge clk) begin
    core_cycle++;
    if (!rst_n) begin
      rx_ready <= 1'b0;
      rx_open  = 1'b0;
      rx_stall = 0;
    end else begin
      if (rx_valid && rx_ready) begin
        if (rx_meta.sof) begin
          if (rx_open) sb.fail("receive entry with sof inside an open frame");
          if (rx_meta.ndw != 1 || rx_meta.eof) sb.fail("sof entry not alone");
          rx_cur.delete();
          rx_open = 1'b1;
        end else if (!rx_open) begin
          sb.fail("receive entry outside a frame");
        end
        if (!rx_meta.sof && !rx_meta.eof && rx_meta.ndw != FA_NDW_W'(NDW))
          sb.fail($sformatf("receive data entry with %0d dwords", rx_meta.ndw));
        for (int unsigned l = 0; l < NDW; l++) begin
          if (l < rx_meta.ndw) rx_cur.push_back(rx_data[32*l+:32]);
        end
        if (rx_meta.eof && rx_open) begin
          sb.host_rx.push_back('{dw: rx_cur, status: rx_meta.status});
          rx_open = 1'b0;
        end
      end
      if (rx_stall > 0) rx_stall--;
      else if (chance(rx_stall_pm)) rx_stall = rx_stall_len;
      rx_ready <= !rx_pause && rx_stall == 0;
      if (txs_valid) sb.h2d_res.push_back(txs);
      if (evt.diag_b) ev_diag_b++;
      if (evt.diag_c) ev_diag_c++;
      if (evt.diag_h) ev_diag_h++;
      if (evt.diag_s) ev_diag_s++;
      if (evt.link_up) ev_link_up++;
      if (evt.link_down) ev_link_down++;
      sb.check();
    end
    if (core_cycle > max_cycles) fail_now($sformatf("watchdog: %0d core cycles", max_cycles));
  end

  // Drive link records go to the scoreboard (the ATA device of the model is off).
  always @(posedge phy_clk) begin
    while (u_drive.link.rx_q.size() > 0) sb.drv_rx.push_back(u_drive.link.rx_q.pop_front());
  end

  function automatic fa_drive_frame drive_send(dw_q_t f, bit corrupt = 1'b0,
                                               int unsigned escape_after = 0);
    fa_drive_frame fr;
    fr = new();
    fr.dw = f;
    fr.corrupt_crc = corrupt;
    fr.escape_after = escape_after;
    sb.d2h_sent.push_back(fr);
    u_drive.link.send(fr);
    return fr;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // OOB sequencer and test control
  // -----------------------------------------------------------------------------------------------
  task automatic bring_up(int unsigned rate);
    int unsigned n;
    if (rate > 2) fail_now($sformatf("rate %0d", rate));
    rate_sel = 2'(rate);
    tx_comreset = 1'b1;
    repeat (COMRESET_CYCLES) @(posedge phy_clk);
    tx_comreset = 1'b0;
    n = 0;
    while (!rx_cominit) begin
      @(posedge phy_clk);
      if (++n > OOB_TIMEOUT) fail_now("no COMINIT");
    end
    tx_comwake = 1'b1;
    repeat (COMWAKE_CYCLES) @(posedge phy_clk);
    tx_comwake = 1'b0;
    n = 0;
    while (!(link_up && u_drive.link.state == L_IDLE)) begin
      @(posedge phy_clk);
      if (++n > OOB_TIMEOUT) fail_now("link did not come up");
    end
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Wait until every frame sent has its result and was paired.
  task automatic wait_drained(longint unsigned limit = 5_000_000);
    longint unsigned n;
    n = 0;
    while (!(sb.drained() && host_txq.size() == 0 && !tx_active && !tx_valid &&
             u_drive.link.tx_q.size() == 0)) begin
      @(posedge clk);
      if (++n > limit) fail_now($sformatf("traffic did not drain: %s", sb.summary()));
    end
  endtask

  // Keep at most n frames waiting on each side.
  task automatic throttle(int unsigned n);
    while (host_txq.size() + (tx_active ? 1 : 0) > n || u_drive.link.tx_q.size() > n) begin
      @(posedge clk);
    end
  endtask

  // Both ends want to send at once: the drive's frame is queued once the host's X_RDYp is on
  // the PHY pins, so the two X_RDYp cross on the wire.
  task automatic collide(dw_q_t host_frame, dw_q_t drive_frame);
    int unsigned n;
    host_send(host_frame);
    n = 0;
    while (!(phy_tx_ready && phy_tx_data == PRIM_X_RDY && phy_tx_charisk == CHARISK_PRIM)) begin
      @(posedge phy_clk);
      if (++n > 4_000_000) fail_now("the host does not send X_RDYp");
    end
    void'(drive_send(drive_frame));
  endtask

  task automatic finish(string extra = "");
    int unsigned e;
    e = sb.errors + u_drive.errors() + u_phy.err_count;
    $display("%s: %s", test_name, sb.summary());
    $display("%s: drive CONTp rx/tx %0d/%0d, ALIGNp rx/tx %0d/%0d, collisions %0d", test_name,
             u_drive.link.cont_rx, u_drive.link.cont_tx, u_drive.link.align_rx,
             u_drive.link.align_tx, u_drive.link.collisions);
    $display(
        "%s: HOLDp host as receiver %0d, host as transmitter %0d, drive rx/tx %0d/%0d, DMATp %0d",
        test_name, u_drive.link.host_holds_tx, u_drive.link.host_holds_rx,
        u_drive.link.own_holds_rx, u_drive.link.own_holds_tx, u_drive.link.dmat_tx);
    $display("%s: events diag_b %0d diag_c %0d diag_h %0d diag_s %0d link_up %0d link_down %0d",
             test_name, ev_diag_b, ev_diag_c, ev_diag_h, ev_diag_s, ev_link_up, ev_link_down);
    if (extra != "") begin
      $display("FAIL %s: %s", test_name, extra);
    end else if (e != 0) begin
      $display("FAIL %s: %0d errors (scoreboard %0d, drive %0d, phy %0d)", test_name, e, sb.errors,
               u_drive.errors(), u_phy.err_count);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  endtask

  `include "fa_link_test_random.svh"
  `include "fa_link_test_crc.svh"
  `include "fa_link_test_code_err.svh"
  `include "fa_link_test_dmat.svh"
  `include "fa_link_test_escape.svh"
  `include "fa_link_test_collision_hold.svh"
  `include "fa_link_test_reset.svh"

  initial begin
    int unsigned seed;
    string test_case;
    // Reset rises then falls at time 0 so that every asynchronous reset sees an edge even
    // when the flops start from random values.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    tx_comreset = 1'b0;
    tx_comwake = 1'b0;
    rate_sel = 2'd2;
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_random_gen3";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40_000_000;
    if (!$value$plusargs("rate=%d", plus_rate)) plus_rate = 2;
    tb_rng = 32'h5EED_0000 ^ seed;
    u_drive.device_en = 1'b0;
    u_drive.link.fis_check_en = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    // A "_bd" suffix names the same test in the boot-drive build (CFG_SEL = 1).
    test_case = test_name;
    if (test_case.len() > 3 && test_case.substr(test_case.len() - 3, test_case.len() - 1) == "_bd")
      test_case = test_case.substr(0, test_case.len() - 4);
    case (test_case)
      "link_random_gen3": test_random(2);
      "link_random_gen2": test_random(1);
      "link_random_gen1": test_random(0);
      "link_random": test_random(plus_rate);
      "link_crc": test_crc(plus_rate);
      "link_code_err": test_code_err(plus_rate);
      "link_dmat": test_dmat(plus_rate);
      "link_escape": test_escape(plus_rate);
      "link_collision_hold": test_collision_hold(plus_rate);
      "link_reset": test_reset(plus_rate);
      default: fail_now("unknown test");
    endcase
  end

  /* verilator lint_on BLKSEQ */

endmodule
