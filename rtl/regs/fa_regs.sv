// Register and interrupt unit: AXI4-Lite register space, global and per-port registers,
// interrupt lines, command completion coalescing and the GHC.HR sequence.
//
// Function: fa_regs_axil serves one AXI4-Lite transaction at a time and hands a decoded access
// to the global bank (fa_regs_glb) or one port bank (fa_regs_port, one per port); fa_regs_ccc
// counts completions for coalescing. Register semantics: doc/registers.rst; structure and
// timing: doc/regs.rst.
//
// Latency: write handshake to B valid 3 cycles (reg2hw strobes pulse with B valid); read
// handshake to R valid 4 cycles; hw2reg is_set pulse to irq_port_o / irq_o 3 cycles; a
// completion reaching CC to irq_o 7 cycles.
//
// Handshakes: AXI4-Lite (aw and w accepted together); reg2hw and glb_o are flops; hw2reg and
// glb_i are registered on entry.

module fa_regs
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic,
    localparam int unsigned NP = CFG.num_ports
) (
    input  logic            clk,
    input  logic            rst_n,
    // AXI4-Lite subordinate
    input  axil_req_t       axil_req_i,
    output axil_rsp_t       axil_rsp_o,
    // Global registers to and from hardware
    output fa_glb_reg2hw_t  glb_o,
    input  fa_glb_hw2reg_t  glb_i,
    // Port registers to and from each port
    output fa_port_reg2hw_t port_o          [NP],
    input  fa_port_hw2reg_t port_i          [NP],
    // Interrupt lines
    output logic            irq_o,
    output logic            irq_port_o      [NP],
    // Strap: staggered spin-up supported (CAP.SSS), quasi-static
    input  logic            cap_sss_i = 1'b0       // unconnected: no staggered spin-up
);

  // Capabilities of features not yet built and tested: each reads 0 in CAP until then.
  localparam bit CAP_SNCQ = 1'b0;  // native command queuing
  localparam bit CAP_SSNTF = 1'b0;  // SNotification register
  localparam bit CAP_SPM = 1'b0;  // port multiplier
  localparam bit CAP_FBSS = 1'b0;  // FIS-based switching (also gates PxFBS.EN, PxCMD.FBSCP)
  localparam int unsigned TKW = FA_CCC_TICK_W;  // CCC_TICK width
  localparam bit CAP_CCCS = 1'b0;  // command completion coalescing (built, not yet tested)

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_regs: invalid configuration");
  end

  logic                 wr_en;
  logic                 rd_en;
  logic                 glb_sel;
  logic [ NP-1:0]       port_sel;
  logic [    5:0]       word;
  logic [   31:0]       wdata;
  logic [    3:0]       wstrb;
  logic [   31:0]       glb_rdata;
  logic [ NP-1:0][31:0] port_rdata;
  logic [ NP-1:0]       pend;
  logic [ NP-1:0]       stopped;
  logic [ NP-1:0][31:0] cpl;
  logic                 ccc_evt;
  logic                 ghc_ie;
  logic                 hr;
  logic                 hr_start;
  logic                 hr_restore;
  logic [ NP-1:0]       ccc_on;
  logic                 ccc_en;
  logic [    7:0]       ccc_cc;
  logic [   15:0]       ccc_tv;
  logic [TKW-1:0]       ccc_tick;

  // CAP.SSS strap, synchronized: it is stable from before reset release.
  logic                 sss;

  fa_sync_2ff #(
      .WIDTH(1)
  ) u_sss_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (cap_sss_i),
      .q_o  (sss)
  );

  fa_regs_axil #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil_req_i  (axil_req_i),
      .axil_rsp_o  (axil_rsp_o),
      .hr_i        (hr),
      .wr_en_o     (wr_en),
      .rd_en_o     (rd_en),
      .glb_sel_o   (glb_sel),
      .port_sel_o  (port_sel),
      .word_o      (word),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .glb_rdata_i (glb_rdata),
      .port_rdata_i(port_rdata)
  );

  fa_regs_glb #(
      .CFG      (CFG),
      .CAP_SNCQ (CAP_SNCQ),
      .CAP_SSNTF(CAP_SSNTF),
      .CAP_SPM  (CAP_SPM),
      .CAP_FBSS (CAP_FBSS),
      .CAP_CCCS (CAP_CCCS)
  ) u_glb (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en_i     (wr_en),
      .rd_en_i     (rd_en),
      .sel_i       (glb_sel),
      .word_i      (word),
      .wdata_i     (wdata),
      .wstrb_i     (wstrb),
      .rdata_o     (glb_rdata),
      .pend_i      (pend),
      .stopped_i   (stopped),
      .ccc_evt_i   (ccc_evt),
      .glb_i       (glb_i),
      .glb_o       (glb_o),
      .ghc_ie_o    (ghc_ie),
      .hr_o        (hr),
      .hr_start_o  (hr_start),
      .hr_restore_o(hr_restore),
      .ccc_on_o    (ccc_on),
      .ccc_en_o    (ccc_en),
      .ccc_cc_o    (ccc_cc),
      .ccc_tv_o    (ccc_tv),
      .ccc_tick_o  (ccc_tick),
      .sss_i       (sss),
      .irq_o       (irq_o)
  );

  for (genvar p = 0; p < NP; p++) begin : g_port
    fa_regs_port #(
        .CFG     (CFG),
        .CAP_FBSS(CAP_FBSS)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .wr_en_i     (wr_en),
        .rd_en_i     (rd_en),
        .sel_i       (port_sel[p]),
        .word_i      (word[4:0]),
        .wdata_i     (wdata),
        .wstrb_i     (wstrb),
        .rdata_o     (port_rdata[p]),
        .ghc_ie_i    (ghc_ie),
        .ccc_on_i    (ccc_on[p]),
        .sss_i       (sss),
        .hr_start_i  (hr_start),
        .hr_restore_i(hr_restore),
        .reg2hw_o    (port_o[p]),
        .hw2reg_i    (port_i[p]),
        .pend_o      (pend[p]),
        .stopped_o   (stopped[p]),
        .cpl_o       (cpl[p]),
        .irq_o       (irq_port_o[p])
    );
  end

  fa_regs_ccc #(
      .CFG(CFG)
  ) u_ccc (
      .clk      (clk),
      .rst_n    (rst_n),
      .en_i     (ccc_en),
      .on_i     (ccc_on),
      .cc_i     (ccc_cc),
      .tv_i     (ccc_tv),
      .tick_i   (ccc_tick),
      .restore_i(hr_restore),
      .cpl_i    (cpl),
      .evt_o    (ccc_evt)
  );

`ifndef SYNTHESIS
  // A port bank is only selected for an implemented port; the banks are never both selected.
  a_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({glb_sel, port_sel}));
`endif

endmodule
