// Top-level testbench of Fife-AHCI (module based, no UVM).
//
// Core clock 500 MHz and reset; fa_ahci_flat with a test configuration (storage-server, or
// boot-drive with FA_TB_BOOT_DRIVE; FA_TB_PORTS=N keeps the configuration but N ports) whose
// OOB times are shortened so that a link comes up in a few thousand cycles; the AXI4 memory
// model with its protocol monitor u_mem.u_mon; the AXI4-Lite driver; the interrupt monitor;
// one PHY model and one drive model per port; latency probes; the test dispatch (u_tests)
// and a cycle watchdog.
//
// Plusargs: +test=NAME (base name before the first '.', see fa_tb_tests), +seed=N,
// +watchdog=N (core cycles; overrides the test's own limit), +dump=FILE (waveform, with a
// --trace-fst build), +drv_idle_min=N (drive knob: SYNCp slots before its first X_RDYp),
// +phy_offset_ps=N and +phy_skew_ps=N (first PHY clock edge of port p; default 137 + 411 p),
// +sss=1 (strap: staggered spin-up supported, CAP.SSS).
//
// Results: every test ends through tb_pass() or tb_fail(), which print exactly one final line
// "PASS <name>" or "FAIL <name>: reason" and call $finish. The watchdog fails the test.
//
// Probes (core cycles count rising edges of clk from time 0, as the AXI models do): cfis_cyc_q[p]
// first dwords of H2D Register FISes entering port p's transmit FIFO; pin_cyc_q[p] first dwords
// after SOFp at its PHY transmit pins; rx_frame_q[p] frames of its drive at the receive pins.
`timescale 1ns / 1ps
module fa_tb_top;
  import fa_pkg::*;
  import fa_drive_pkg::*;

  // Behavioural testbench: processes update their own state in program order at a clock edge
  // (blocking assignments) and state starts at its declared value.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */

`ifdef FA_TB_BOOT_DRIVE
  localparam fa_cfg_t BASE_CFG = FA_CFG_BOOT_DRIVE;
  localparam string CFG_NAME = "boot-drive";
`else
  localparam fa_cfg_t BASE_CFG = FA_CFG_STORAGE_SERVER;
  localparam string CFG_NAME = "storage-server";
`endif

  // OOB timeouts in link cycles, shortened for simulation and sized against the PHY model's
  // defaults (COMINIT 64 cycles after a COMRESET ends, COMWAKE 64 after COMWAKE, ALIGNp burst
  // 256, phy_ready 64 cycles after a stable rate). COMRESET and COMWAKE keep the shipped
  // lengths: the PHY model checks their bursts against the Serial ATA OOB windows.
  localparam int unsigned TB_OOB_TIMEOUT = 4000;

  // First PHY clock edge of port 0, out of phase with the core clock; port p is later by p
  // skews. The PHY period (6,667 ps) drifts against the core period, so every phase between
  // the clocks is crossed in a long run whatever the offset.
  localparam int unsigned TB_PHY_OFFSET_PS = 137;
  localparam int unsigned TB_PHY_SKEW_PS = 411;

  function automatic fa_cfg_t tb_cfg(fa_cfg_t base);
    fa_cfg_t c;
    c = base;
`ifdef FA_TB_PORTS
    c.num_ports = `FA_TB_PORTS;
`endif
    c.cominit_timeout = TB_OOB_TIMEOUT;
    c.comwake_timeout = TB_OOB_TIMEOUT;
    c.rate_timeout = TB_OOB_TIMEOUT;
    c.align_timeout = TB_OOB_TIMEOUT;
    return c;
  endfunction

  localparam fa_cfg_t CFG = tb_cfg(BASE_CFG);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned DW = CFG.axi_data_w;
  localparam int unsigned AW = CFG.axi_addr_w;
  localparam int unsigned IW = CFG.axi_id_w;
  localparam int unsigned LAW = CFG.axil_addr_w;
  localparam int unsigned RESET_CYCLES = 64;
  localparam longint unsigned WATCHDOG_DEFAULT = 2_000_000;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, cycle count
  // ---------------------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  longint unsigned cyc = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Reset falls at 0.1 ns, before the first edge of any clock (the first PHY clock edge is at
  // 0.137 ns), so that every asynchronously reset flop and reset synchronizer sees a falling
  // edge whatever the random initial state; it rises after RESET_CYCLES core cycles.
  initial begin
    rst_n = 1'b1;
    #0.1ns;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) cyc <= cyc + 1;

  // Cycle number of the edge now being processed (edges counted from 1, as the models do).
  function automatic longint unsigned now_cyc();
    return cyc + 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test name, seed, final result, watchdog
  // ---------------------------------------------------------------------------------------
  string           test_name = "";
  int unsigned     seed = 1;
  bit              done = 1'b0;
  longint unsigned wd_limit = WATCHDOG_DEFAULT;
  bit              wd_forced = 1'b0;

  initial begin
    longint unsigned n;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", n)) begin
      wd_limit  = n;
      wd_forced = 1'b1;
    end
    $display("[tb] %s configuration: %0d ports, %0d slots, %0d-bit AXI; test %s seed %0d",
             CFG_NAME, NP, CFG.num_slots, DW, test_name, seed);
  end

  // A test sets its own limit (in core cycles); +watchdog=N wins.
  function automatic void set_watchdog(longint unsigned n);
    if (!wd_forced) wd_limit = n;
  endfunction

  function automatic void tb_pass();
    if (done) return;
    done = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  endfunction

  function automatic void tb_fail(string why);
    if (done) return;
    done = 1'b1;
    $display("FAIL %s: %s", test_name, why);
    $finish;
  endfunction

  // Waveform dump on request: +dump=FILE (a build with --trace-fst).
  initial begin
    string wave;
    if ($value$plusargs("dump=%s", wave)) begin
      $dumpfile(wave);
      $dumpvars(0, fa_tb_top);
    end
  end

  always @(posedge clk) begin
    if (!done && cyc >= wd_limit) tb_fail($sformatf("watchdog: %0d core cycles", wd_limit));
  end

  // ---------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------
  logic [ LAW-1:0] axil_awaddr;
  logic [     2:0] axil_awprot;
  logic            axil_awvalid;
  logic            axil_awready;
  logic [    31:0] axil_wdata;
  logic [     3:0] axil_wstrb;
  logic            axil_wvalid;
  logic            axil_wready;
  logic [     1:0] axil_bresp;
  logic            axil_bvalid;
  logic            axil_bready;
  logic [ LAW-1:0] axil_araddr;
  logic [     2:0] axil_arprot;
  logic            axil_arvalid;
  logic            axil_arready;
  logic [    31:0] axil_rdata;
  logic [     1:0] axil_rresp;
  logic            axil_rvalid;
  logic            axil_rready;

  logic [  IW-1:0] axi_awid;
  logic [  AW-1:0] axi_awaddr;
  logic [     7:0] axi_awlen;
  logic [     2:0] axi_awsize;
  logic [     1:0] axi_awburst;
  logic [     3:0] axi_awcache;
  logic [     2:0] axi_awprot;
  logic [     3:0] axi_awqos;
  logic            axi_awvalid;
  logic            axi_awready;
  logic [  DW-1:0] axi_wdata;
  logic [DW/8-1:0] axi_wstrb;
  logic            axi_wlast;
  logic            axi_wvalid;
  logic            axi_wready;
  logic [  IW-1:0] axi_bid;
  logic [     1:0] axi_bresp;
  logic            axi_bvalid;
  logic            axi_bready;
  logic [  IW-1:0] axi_arid;
  logic [  AW-1:0] axi_araddr;
  logic [     7:0] axi_arlen;
  logic [     2:0] axi_arsize;
  logic [     1:0] axi_arburst;
  logic [     3:0] axi_arcache;
  logic [     2:0] axi_arprot;
  logic [     3:0] axi_arqos;
  logic            axi_arvalid;
  logic            axi_arready;
  logic [  IW-1:0] axi_rid;
  logic [  DW-1:0] axi_rdata;
  logic [     1:0] axi_rresp;
  logic            axi_rlast;
  logic            axi_rvalid;
  logic            axi_rready;

  logic            irq;
  logic [  NP-1:0] irq_port;

  // Strap CAP.SSS (staggered spin-up): +sss=1, read at time 0, before reset is released.
  logic            cap_sss = 1'b0;
  initial begin
    int unsigned n;
    if ($value$plusargs("sss=%d", n)) cap_sss = (n != 0);
  end

  logic       phy_clk[NP];
  fa_phy_tx_t phy_tx [NP];
  fa_phy_rx_t phy_rx [NP];

  fa_ahci_flat #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awprot (axil_awprot),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arprot (axil_arprot),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .m_axi_awid    (axi_awid),
      .m_axi_awaddr  (axi_awaddr),
      .m_axi_awlen   (axi_awlen),
      .m_axi_awsize  (axi_awsize),
      .m_axi_awburst (axi_awburst),
      .m_axi_awcache (axi_awcache),
      .m_axi_awprot  (axi_awprot),
      .m_axi_awqos   (axi_awqos),
      .m_axi_awvalid (axi_awvalid),
      .m_axi_awready (axi_awready),
      .m_axi_wdata   (axi_wdata),
      .m_axi_wstrb   (axi_wstrb),
      .m_axi_wlast   (axi_wlast),
      .m_axi_wvalid  (axi_wvalid),
      .m_axi_wready  (axi_wready),
      .m_axi_bid     (axi_bid),
      .m_axi_bresp   (axi_bresp),
      .m_axi_bvalid  (axi_bvalid),
      .m_axi_bready  (axi_bready),
      .m_axi_arid    (axi_arid),
      .m_axi_araddr  (axi_araddr),
      .m_axi_arlen   (axi_arlen),
      .m_axi_arsize  (axi_arsize),
      .m_axi_arburst (axi_arburst),
      .m_axi_arcache (axi_arcache),
      .m_axi_arprot  (axi_arprot),
      .m_axi_arqos   (axi_arqos),
      .m_axi_arvalid (axi_arvalid),
      .m_axi_arready (axi_arready),
      .m_axi_rid     (axi_rid),
      .m_axi_rdata   (axi_rdata),
      .m_axi_rresp   (axi_rresp),
      .m_axi_rlast   (axi_rlast),
      .m_axi_rvalid  (axi_rvalid),
      .m_axi_rready  (axi_rready),
      .irq_o         (irq),
      .irq_port_o    (irq_port),
      .phy_clk       (phy_clk),
      .phy_tx_o      (phy_tx),
      .phy_rx_i      (phy_rx),
      .cap_sss_i     (cap_sss)
  );

  // ---------------------------------------------------------------------------------------
  // Host side models
  // ---------------------------------------------------------------------------------------
  fa_axi_mem #(
      .ADDR_W(AW),
      .DATA_W(DW),
      .ID_W  (IW)
  ) u_mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_awid   (axi_awid),
      .s_awaddr (axi_awaddr),
      .s_awlen  (axi_awlen),
      .s_awsize (axi_awsize),
      .s_awburst(axi_awburst),
      .s_awcache(axi_awcache),
      .s_awprot (axi_awprot),
      .s_awqos  (axi_awqos),
      .s_awvalid(axi_awvalid),
      .s_awready(axi_awready),
      .s_wdata  (axi_wdata),
      .s_wstrb  (axi_wstrb),
      .s_wlast  (axi_wlast),
      .s_wvalid (axi_wvalid),
      .s_wready (axi_wready),
      .s_bid    (axi_bid),
      .s_bresp  (axi_bresp),
      .s_bvalid (axi_bvalid),
      .s_bready (axi_bready),
      .s_arid   (axi_arid),
      .s_araddr (axi_araddr),
      .s_arlen  (axi_arlen),
      .s_arsize (axi_arsize),
      .s_arburst(axi_arburst),
      .s_arcache(axi_arcache),
      .s_arprot (axi_arprot),
      .s_arqos  (axi_arqos),
      .s_arvalid(axi_arvalid),
      .s_arready(axi_arready),
      .s_rid    (axi_rid),
      .s_rdata  (axi_rdata),
      .s_rresp  (axi_rresp),
      .s_rlast  (axi_rlast),
      .s_rvalid (axi_rvalid),
      .s_rready (axi_rready)
  );

  fa_axil_driver #(
      .ADDR_W(LAW)
  ) u_axil (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_awaddr (axil_awaddr),
      .m_awprot (axil_awprot),
      .m_awvalid(axil_awvalid),
      .m_awready(axil_awready),
      .m_wdata  (axil_wdata),
      .m_wstrb  (axil_wstrb),
      .m_wvalid (axil_wvalid),
      .m_wready (axil_wready),
      .m_bresp  (axil_bresp),
      .m_bvalid (axil_bvalid),
      .m_bready (axil_bready),
      .m_araddr (axil_araddr),
      .m_arprot (axil_arprot),
      .m_arvalid(axil_arvalid),
      .m_arready(axil_arready),
      .m_rdata  (axil_rdata),
      .m_rresp  (axil_rresp),
      .m_rvalid (axil_rvalid),
      .m_rready (axil_rready)
  );

  // The interrupt monitor checks that the lines are low from the second edge of reset on. With
  // a random initial state the interrupt flops hold random values until the first core edge
  // in reset, so the monitor sees reset from the second edge on (its check then starts at
  // the third).
  logic irq_mon_rst_n;
  assign irq_mon_rst_n = rst_n || (cyc == 0);

  fa_irq_mon #(
      .NP(NP)
  ) u_irq (
      .clk       (clk),
      .rst_n     (irq_mon_rst_n),
      .irq_o     (irq),
      .irq_port_o(irq_port)
  );

  // ---------------------------------------------------------------------------------------
  // Device side: one PHY model and one drive model per port, probes, per-port handles
  // ---------------------------------------------------------------------------------------
  // One frame the drive sent, seen at the design's PHY receive pins (probe rx_frame_q). Payload
  // dwords are the data dwords between the FIS header and the CRC; slots count the receive
  // strobes of the port.
  typedef struct {
    bit [7:0]        fis_type;    // FIS type, from the first data dword descrambled
    bit              aborted;     // ended by SYNCp instead of EOFp
    int unsigned     payload_dw;
    int unsigned     holda_in;    // HOLDAp slots between the first and the last payload dword
    longint unsigned first_cyc;   // core cycle of the first payload dword
    longint unsigned last_cyc;    // core cycle of the last payload dword
    longint unsigned first_slot;
    longint unsigned last_slot;
    longint unsigned eof_cyc;     // core cycle of EOFp
  } tb_rx_frame_t;

  // Handles and copies that tests reach with a run-time port index.
  fa_drive_media          media_h              [NP];
  fa_drive_link           link_h               [NP];
  dw_q_t                  ident_q              [NP];
  int unsigned            drv_errors           [NP];
  int unsigned            phy_errors           [NP];
  int unsigned            drv_sig_count        [NP];
  int unsigned            drv_cmd_count        [NP];
  int unsigned            drv_reset_count      [NP];
  int unsigned            phy_ready_count      [NP];
  int unsigned            phy_cerr_count       [NP];
  longint unsigned        cfis_cyc_q           [NP] [$];
  longint unsigned        pin_cyc_q            [NP] [$];
  tb_rx_frame_t           rx_frame_q           [NP] [$];
  bit                     handles_ready = 1'b0;

  // Drive knobs a test sets per port; applied when knob_seq[p] changes.
  int unsigned            knob_seq             [NP];
  int unsigned            knob_data_fis_bytes  [NP];
  int unsigned            knob_resp_delay      [NP];
  int unsigned            knob_rx_hold_every   [NP];
  int unsigned            knob_rx_hold_len     [NP];
  int unsigned            knob_tx_hold_every   [NP];
  int unsigned            knob_tx_hold_len     [NP];
  bit              [31:0] knob_signature       [NP];
  bit                     knob_sig_irq         [NP];
  // A change of knob_err_seq[p] arms one failing command in drive p (set_cmd_error).
  int unsigned            knob_err_seq         [NP];
  bit              [ 7:0] knob_err_status      [NP];
  bit              [ 7:0] knob_err_error       [NP];
  int unsigned            knob_err_after_dw    [NP];
  // A change of knob_inj_seq[p] arms the error injections whose fields are non-zero:
  // the drive corrupts the CRC of the next FIS of type knob_inj_crc_type[p] it sends; the PHY
  // flags a code error on dword knob_inj_cerr_dw[p] of the next received frame of FIS type
  // knob_inj_cerr_type[p], or on the knob_inj_cerr_after[p]-th received dword from now
  // (knob_inj_cerr_corrupt[p]: the flagged dwords are also corrupted).
  int unsigned            knob_inj_seq         [NP];
  bit              [ 7:0] knob_inj_crc_type    [NP];
  bit              [ 7:0] knob_inj_cerr_type   [NP];
  int unsigned            knob_inj_cerr_dw     [NP];
  int unsigned            knob_inj_cerr_after  [NP];
  bit                     knob_inj_cerr_corrupt[NP];

  initial begin
    for (int p = 0; p < NP; p++) begin
      knob_seq[p] = 0;
      knob_signature[p] = 32'h0000_0101;
      knob_sig_irq[p] = 1'b0;
      knob_err_seq[p] = 0;
      knob_err_status[p] = 8'h51;
      knob_err_error[p] = 8'h04;
      knob_err_after_dw[p] = 0;
      knob_inj_seq[p] = 0;
      knob_inj_crc_type[p] = 8'h00;
      knob_inj_cerr_type[p] = 8'h00;
      knob_inj_cerr_dw[p] = 0;
      knob_inj_cerr_after[p] = 0;
      knob_inj_cerr_corrupt[p] = 1'b1;
      knob_data_fis_bytes[p] = 8192;
      knob_resp_delay[p] = 16;
      knob_rx_hold_every[p] = 0;
      knob_rx_hold_len[p] = 32;
      knob_tx_hold_every[p] = 0;
      knob_tx_hold_len[p] = 8;
    end
    repeat (2) @(posedge clk);
    handles_ready = 1'b1;
  end

  for (genvar p = 0; p < NP; p++) begin : g_dev
    logic        dev_strobe;
    logic        dev_link_up;
    logic        dev_reset;
    logic        dev_rx_valid;
    logic [31:0] dev_rx_data;
    logic [ 3:0] dev_rx_charisk;
    logic [31:0] dev_tx_data;
    logic [ 3:0] dev_tx_charisk;
    logic [31:0] rx_data;
    logic [ 3:0] rx_charisk;
    logic        rx_valid;
    logic        rx_code_err;
    logic        tx_ready;
    logic        rx_cominit;
    logic        rx_comwake;
    logic        rx_signal_detect;
    logic        ready;

    assign phy_rx[p].data = rx_data;
    assign phy_rx[p].charisk = rx_charisk;
    assign phy_rx[p].valid = rx_valid;
    assign phy_rx[p].code_err = rx_code_err;
    assign phy_rx[p].tx_ready = tx_ready;
    assign phy_rx[p].cominit = rx_cominit;
    assign phy_rx[p].comwake = rx_comwake;
    assign phy_rx[p].signal_detect = rx_signal_detect;
    assign phy_rx[p].ready = ready;

    fa_phy_model #(
        .PORT         (p),
        .SEED         (1 + p),
        .CLK_OFFSET_PS(TB_PHY_OFFSET_PS + TB_PHY_SKEW_PS * p)
    ) u_phy (
        .phy_clk         (phy_clk[p]),
        .tx_data         (phy_tx[p].data),
        .tx_charisk      (phy_tx[p].charisk),
        .tx_ready        (tx_ready),
        .rx_data         (rx_data),
        .rx_charisk      (rx_charisk),
        .rx_valid        (rx_valid),
        .rx_code_err     (rx_code_err),
        .tx_comreset     (phy_tx[p].comreset),
        .tx_comwake      (phy_tx[p].comwake),
        .rate_sel        (phy_tx[p].rate_sel),
        .rx_cominit      (rx_cominit),
        .rx_comwake      (rx_comwake),
        .rx_signal_detect(rx_signal_detect),
        .phy_ready       (ready),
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
        .PORT(p),
        .SEED(1 + p)
    ) u_drive (
        .clk           (phy_clk[p]),
        .dev_strobe    (dev_strobe),
        .dev_link_up   (dev_link_up),
        .dev_reset     (dev_reset),
        .dev_rx_valid  (dev_rx_valid),
        .dev_rx_data   (dev_rx_data),
        .dev_rx_charisk(dev_rx_charisk),
        .dev_tx_data   (dev_tx_data),
        .dev_tx_charisk(dev_tx_charisk)
    );

    // Handles (the drive builds its objects at time 0) and the IDENTIFY data it will send.
    initial begin
      int unsigned n;
      @(posedge clk);
      media_h[p] = u_drive.media;
      link_h[p]  = u_drive.link;
      ident_q[p] = u_drive.identify_data();
      // +drv_idle_min=N: SYNCp slots the drive sends before X_RDYp (model default 1).
      if ($value$plusargs("drv_idle_min=%d", n)) u_drive.link.idle_min = n;
    end

    // Model counters, copied every core cycle for tests that index ports at run time.
    always @(posedge clk) begin
      drv_errors[p] = u_drive.errors();
      phy_errors[p] = u_phy.err_count;
      drv_sig_count[p] = u_drive.sig_count;
      drv_cmd_count[p] = u_drive.cmd_count;
      drv_reset_count[p] = u_drive.reset_count;
      phy_ready_count[p] = u_phy.ready_count;
      phy_cerr_count[p] = u_phy.code_err_count;
    end

    // Drive knobs.
    int unsigned knob_seen = 0;
    int unsigned knob_err_seen = 0;
    always @(posedge clk) begin
      if (knob_seq[p] != knob_seen) begin
        knob_seen = knob_seq[p];
        u_drive.data_fis_bytes = knob_data_fis_bytes[p];
        u_drive.resp_delay = knob_resp_delay[p];
        u_drive.set_hold_rx(knob_rx_hold_every[p], knob_rx_hold_len[p], 0);
        u_drive.set_hold_tx(knob_tx_hold_every[p], knob_tx_hold_len[p], 0);
        u_drive.signature = knob_signature[p];
        u_drive.sig_irq   = knob_sig_irq[p];
      end
      if (knob_err_seq[p] != knob_err_seen) begin
        knob_err_seen = knob_err_seq[p];
        u_drive.set_cmd_error(knob_err_status[p], knob_err_error[p], knob_err_after_dw[p]);
      end
    end

    // Error injections (knob_inj_*).
    int unsigned knob_inj_seen = 0;
    always @(posedge clk) begin
      if (knob_inj_seq[p] != knob_inj_seen) begin
        knob_inj_seen = knob_inj_seq[p];
        if (knob_inj_crc_type[p] != 8'h00) u_drive.corrupt_next_crc(1, knob_inj_crc_type[p]);
        u_phy.code_err_corrupt = knob_inj_cerr_corrupt[p];
        if (knob_inj_cerr_type[p] != 8'h00) begin
          u_phy.code_err_fis_dw   = knob_inj_cerr_dw[p];
          u_phy.code_err_fis_type = knob_inj_cerr_type[p];
        end
        if (knob_inj_cerr_after[p] != 0) u_phy.inject_code_err(knob_inj_cerr_after[p]);
      end
    end

    // Latency probe, transmit FIFO: first dword of an H2D Register FIS (sof entry, FIS type
    // 0x27 in lane 0) accepted by the port's clock-crossing FIFO.
    wire core_tx_hs = u_dut.u_top.g_port[p].u_port.u_cdc.tx_valid_i &&
        u_dut.u_top.g_port[p].u_port.u_cdc.tx_ready_o;
    wire core_tx_sof = u_dut.u_top.g_port[p].u_port.u_cdc.tx_meta_i.sof;
    wire [7:0] core_tx_type = u_dut.u_top.g_port[p].u_port.u_cdc.tx_data_i[7:0];
    always @(posedge clk) begin
      if (rst_n && core_tx_hs && core_tx_sof && core_tx_type == FA_FIS_REG_H2D) begin
        cfis_cyc_q[p].push_back(now_cyc());
      end
    end

    // Latency probe, PHY pins: the first data dword after SOFp taken by the PHY.
    bit pin_after_sof = 1'b0;
    always @(posedge phy_clk[p]) begin
      if (tx_ready) begin
        if (phy_tx[p].charisk == FA_PRIM_CHARISK && phy_tx[p].data == FA_PRIM_SOF) begin
          pin_after_sof = 1'b1;
        end else if (pin_after_sof && phy_tx[p].charisk == FA_DATA_CHARISK) begin
          pin_after_sof = 1'b0;
          pin_cyc_q[p].push_back(cyc);
        end
      end
    end

    // Frame probe, PHY receive pins: SOFp starts a record, EOFp (or SYNCp) ends it. The
    // scrambler restarts at SOFp and advances on data dwords only; the drive suppresses no
    // primitive with CONTp inside a frame. The cycle, slot and HOLDAp count of the two latest
    // data dwords are kept, since the last one is the CRC.
    bit                     rxp_in_frame = 1'b0;
    bit              [15:0] rxp_lfsr;
    int unsigned            rxp_ndata;
    int unsigned            rxp_holda;
    int unsigned            rxp_holda_first;
    longint unsigned        rxp_slot = 0;
    longint unsigned        rxp_cyc_q           [2];
    longint unsigned        rxp_slot_q          [2];
    int unsigned            rxp_holda_q         [2];
    tb_rx_frame_t           rxp_rec;
    always @(posedge phy_clk[p]) begin
      bit [47:0] s;
      bit prim;
      prim = (rx_charisk == fa_drive_pkg::CHARISK_PRIM);
      if (rx_valid) begin
        rxp_slot++;
        if (prim && rx_data == fa_drive_pkg::PRIM_SOF) begin
          rxp_in_frame = 1'b1;
          rxp_lfsr = fa_drive_pkg::SCR_SEED;
          rxp_ndata = 0;
          rxp_holda = 0;
          rxp_holda_first = 0;
          rxp_rec = '{default: 0};
        end else if (rxp_in_frame && rx_charisk == fa_drive_pkg::CHARISK_DATA) begin
          s = fa_drive_pkg::scr_step(rxp_lfsr);
          rxp_lfsr = s[47:32];
          if (rxp_ndata == 0) rxp_rec.fis_type = rx_data[7:0] ^ s[7:0];
          if (rxp_ndata == 1) begin
            rxp_rec.first_cyc = cyc;
            rxp_rec.first_slot = rxp_slot;
            rxp_holda_first = rxp_holda;
          end
          rxp_cyc_q[1]   = rxp_cyc_q[0];
          rxp_slot_q[1]  = rxp_slot_q[0];
          rxp_holda_q[1] = rxp_holda_q[0];
          rxp_cyc_q[0]   = cyc;
          rxp_slot_q[0]  = rxp_slot;
          rxp_holda_q[0] = rxp_holda;
          rxp_ndata++;
        end else if (rxp_in_frame && prim && rx_data == fa_drive_pkg::PRIM_HOLDA) begin
          rxp_holda++;
        end else if (rxp_in_frame && prim && (rx_data == fa_drive_pkg::PRIM_EOF ||
                                              rx_data == fa_drive_pkg::PRIM_SYNC)) begin
          rxp_in_frame = 1'b0;
          rxp_rec.aborted = (rx_data == fa_drive_pkg::PRIM_SYNC);
          rxp_rec.eof_cyc = cyc;
          rxp_rec.payload_dw = (rxp_ndata >= 2) ? rxp_ndata - 2 : 0;
          if (rxp_ndata >= 3) begin
            rxp_rec.last_cyc  = rxp_cyc_q[1];
            rxp_rec.last_slot = rxp_slot_q[1];
            rxp_rec.holda_in  = rxp_holda_q[1] - rxp_holda_first;
          end
          rx_frame_q[p].push_back(rxp_rec);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion-ordering and stray-write checker: the AXI4 port, and probes (checking only)
  // of the register unit's PxCI, PxSACT, PxIS and PxCMD.CR as software reads them.
  // ---------------------------------------------------------------------------------------
  logic [NP-1:0][31:0] prb_ci;
  logic [NP-1:0][31:0] prb_sact;
  logic [NP-1:0][31:0] prb_is;
  logic [NP-1:0]       prb_cr;

  for (genvar p = 0; p < NP; p++) begin : g_order_prb
    assign prb_ci[p]   = u_dut.u_top.u_regs.g_port[p].u_port.ci_q;
    assign prb_sact[p] = u_dut.u_top.u_regs.g_port[p].u_port.sact_q;
    assign prb_is[p]   = u_dut.u_top.u_regs.g_port[p].u_port.is_q;
    assign prb_cr[p]   = u_dut.u_top.u_regs.g_port[p].u_port.hw_q.cmd_cr;
  end

  fa_tb_order_chk #(
      .NP    (NP),
      .NS    (CFG.num_slots),
      .ADDR_W(AW),
      .DATA_W(DW),
      .ID_W  (IW)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .awid      (axi_awid),
      .awaddr    (axi_awaddr),
      .awlen     (axi_awlen),
      .awvalid   (axi_awvalid),
      .awready   (axi_awready),
      .wstrb     (axi_wstrb),
      .wlast     (axi_wlast),
      .wvalid    (axi_wvalid),
      .wready    (axi_wready),
      .bid       (axi_bid),
      .bvalid    (axi_bvalid),
      .bready    (axi_bready),
      .arvalid   (axi_arvalid),
      .arready   (axi_arready),
      .rlast     (axi_rlast),
      .rvalid    (axi_rvalid),
      .rready    (axi_rready),
      .ci_i      (prb_ci),
      .sact_i    (prb_sact),
      .is_i      (prb_is),
      .cr_i      (prb_cr),
      .irq_port_i(irq_port),
      .irq_i     (irq)
  );

  // ---------------------------------------------------------------------------------------
  // QoS probes at the AXI arbiter's port inputs (checking and measuring only).
  // Grant bound: a request that is eligible (valid, and the arbiter's block, cap, ID and token
  // terms allow it) must be granted within grant_bound eligible cycles; cycles in which it is
  // not allowed do not count, a grant or a withdrawn request restarts the count. A violation
  // fails the test. grant_wait_max[p][d] keeps the longest count (d: 0 read, 1 write).
  // Request-to-AxVALID: each new request (valid after an idle or granted cycle) is queued with
  // its cycle; the first cycle an AR or AW with its address is offered closes it, and the
  // wait goes to axv_wait_q[p][d] while axv_log_en is set. axv_full_q[p][d] records, per
  // sample, whether the other ports then held every ID they may take (the free IDs of the
  // pool at or below URG_IDS).
  // ---------------------------------------------------------------------------------------
  longint unsigned grant_bound = 4096;
  longint unsigned grant_wait_max     [NP][2];
  bit              axv_log_en = 1'b0;
  int unsigned     axv_wait_q         [NP][2] [$];
  bit              axv_full_q         [NP][2] [$];

  typedef struct {
    bit [AW-1:0]     addr;
    longint unsigned cyc;
    bit              full;
  } tb_axv_req_t;

  logic ar_offer_q = 1'b0;
  logic aw_offer_q = 1'b0;
  wire  ar_new = axi_arvalid && !ar_offer_q;
  wire  aw_new = axi_awvalid && !aw_offer_q;
  always @(posedge clk) begin
    ar_offer_q <= axi_arvalid && !axi_arready;
    aw_offer_q <= axi_awvalid && !axi_awready;
  end

  for (genvar p = 0; p < NP; p++) begin : g_qos_prb
    for (genvar d = 0; d < 2; d++) begin : g_dir
      wire req_v = (d == 0) ? u_dut.u_top.u_arb.port_rd_req_valid_i[p] :
          u_dut.u_top.u_arb.port_wr_req_valid_i[p];
      wire gnt = (d == 0) ? u_dut.u_top.u_arb.rd_gnt[p] : u_dut.u_top.u_arb.wr_gnt[p];
      wire allow = (d == 0) ? u_dut.u_top.u_arb.rd_allow[p] : u_dut.u_top.u_arb.wr_allow[p];
      wire [AW-1:0] req_addr = AW'((d == 0) ? u_dut.u_top.u_arb.port_rd_req_i[p].addr :
          u_dut.u_top.u_arb.port_wr_req_i[p].addr);
      wire [5:0] free_ids = 6'((d == 0) ? u_dut.u_top.u_arb.u_rd.u_outst.free_cnt_i :
          u_dut.u_top.u_arb.u_wr.u_outst.free_cnt_i);
      wire [4:0] urg_ids = (d == 0) ? u_dut.u_top.u_arb.glb_i.urg_rd_ids :
          u_dut.u_top.u_arb.glb_i.urg_wr_ids;
      longint unsigned elig_cnt = 0;
      bit wait_q = 1'b0;
      tb_axv_req_t pend_q[$];

      initial grant_wait_max[p][d] = 0;

      always @(posedge clk) begin
        if (!rst_n) begin
          elig_cnt = 0;
          wait_q   = 1'b0;
          pend_q.delete();
        end else begin
          // A request withdrawn before its grant (port stop) is dropped.
          if (wait_q && !req_v && pend_q.size() != 0) void'(pend_q.pop_back());
          if (req_v && !wait_q) begin
            pend_q.push_back('{addr: req_addr, cyc: now_cyc(), full: (free_ids <= 6'(urg_ids))});
          end
          wait_q = req_v && !gnt;
          if (!req_v || gnt) begin
            elig_cnt = 0;
          end else if (allow) begin
            elig_cnt++;
            if (elig_cnt > grant_wait_max[p][d]) grant_wait_max[p][d] = elig_cnt;
            if (elig_cnt > grant_bound) begin
              tb_fail($sformatf(
                      "port %0d %s request eligible for %0d cycles without a grant",
                      p,
                      (d == 0) ? "read" : "write",
                      elig_cnt
                      ));
            end
          end
          if (pend_q.size() != 0 && ((d == 0) ? (ar_new && axi_araddr == pend_q[0].addr) :
                                     (aw_new && axi_awaddr == pend_q[0].addr))) begin
            if (axv_log_en) begin
              axv_wait_q[p][d].push_back(int'(now_cyc() - pend_q[0].cyc));
              axv_full_q[p][d].push_back(pend_q[0].full);
            end
            void'(pend_q.pop_front());
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  fa_tb_tests #(
      .CFG(CFG)
  ) u_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on BLKSEQ */

endmodule
