// fa_ahci_top: Fife-AHCI host bus adapter. The register and interrupt unit on the AXI4-Lite
// subordinate, one fa_port per configured port, and the AXI arbiter and QoS regulator on the
// AXI4 manager.
//
// Clocks: clk is the core clock; phy_clk[p] is port p's link clock from its PHY. rst_n is
// asserted asynchronously and released through a reset synchronizer in every domain (the
// core one here, each link one inside fa_port, each fed by rst_n itself).
//
// Handshakes: AXI4-Lite and AXI4 per the AMBA specification; the manager keeps RREADY and
// BREADY high. Interrupts are levels. Latencies: see doc/architecture.rst.
module fa_ahci_top
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic,
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate: register space
    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,

    // AXI4 manager: command lists, PRDs, data, received FISes
    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,

    // Interrupts
    output logic                     irq_o,
    output logic [CFG.num_ports-1:0] irq_port_o,

    // PHY bundles, one per port, each in its own phy_clk
    input  logic       phy_clk [CFG.num_ports],
    output fa_phy_tx_t phy_tx_o[CFG.num_ports],
    input  fa_phy_rx_t phy_rx_i[CFG.num_ports],

    // Strap: staggered spin-up supported (CAP.SSS); stable from before rst_n is released
    input logic cap_sss_i
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned DW = CFG.axi_data_w;

  if (!fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_ahci_top: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Core reset
  // ---------------------------------------------------------------------------------------
  logic core_rst_n;

  fa_rst_sync u_core_rst (
      .clk     (clk),
      .arst_n_i(rst_n),
      .rst_n_o (core_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Register unit
  // ---------------------------------------------------------------------------------------
  fa_glb_reg2hw_t  glb_reg2hw;
  fa_glb_hw2reg_t  glb_hw2reg;
  fa_port_reg2hw_t port_reg2hw[NP];
  fa_port_hw2reg_t port_hw2reg[NP];
  fa_port_qos_t    port_qos   [NP];
  logic            axi_idle;
  logic            irq_port   [NP];

  fa_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .axil_req_i(s_axil_req_i),
      .axil_rsp_o(s_axil_rsp_o),
      .glb_o     (glb_reg2hw),
      .glb_i     (glb_hw2reg),
      .port_o    (port_reg2hw),
      .port_i    (port_hw2reg),
      .irq_o     (irq_o),
      .irq_port_o(irq_port),
      .cap_sss_i (cap_sss_i)
  );

  for (genvar p = 0; p < NP; p++) begin : g_irq
    assign irq_port_o[p] = irq_port[p];
  end

  assign glb_hw2reg.axi_idle = axi_idle;

  // ---------------------------------------------------------------------------------------
  // Ports and the arbiter
  // ---------------------------------------------------------------------------------------
  logic                   rd_req_valid[NP];
  logic                   rd_req_ready[NP];
  fa_mem_req_t            rd_req      [NP];
  logic                   rd_valid    [NP];
  logic                   rd_ready    [NP];
  logic        [  DW-1:0] rd_data     [NP];
  fa_resp_e               rd_resp     [NP];
  logic                   rd_last     [NP];
  fa_tag_t                rd_tag      [NP];
  logic                   wr_req_valid[NP];
  logic                   wr_req_ready[NP];
  fa_mem_req_t            wr_req      [NP];
  logic                   wd_valid    [NP];
  logic                   wd_ready    [NP];
  logic        [  DW-1:0] wd_data     [NP];
  logic        [DW/8-1:0] wd_strb     [NP];
  logic                   wd_last     [NP];
  logic                   wc_valid    [NP];
  fa_resp_e               wc_resp     [NP];
  fa_tag_t                wc_tag      [NP];
  logic                   arb_block   [NP];
  logic                   arb_blocked [NP];
  logic                   arb_idle    [NP];

  for (genvar p = 0; p < NP; p++) begin : g_port
    assign port_qos[p] = port_reg2hw[p].qos;

    fa_port #(
        .CFG(CFG)
    ) u_port (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .cap_sss_i         (cap_sss_i),
        .reg2hw_i          (port_reg2hw[p]),
        .hw2reg_o          (port_hw2reg[p]),
        .arb_rd_req_valid_o(rd_req_valid[p]),
        .arb_rd_req_ready_i(rd_req_ready[p]),
        .arb_rd_req_o      (rd_req[p]),
        .arb_rd_valid_i    (rd_valid[p]),
        .arb_rd_ready_o    (rd_ready[p]),
        .arb_rd_data_i     (rd_data[p]),
        .arb_rd_resp_i     (rd_resp[p]),
        .arb_rd_last_i     (rd_last[p]),
        .arb_rd_tag_i      (rd_tag[p]),
        .arb_wr_req_valid_o(wr_req_valid[p]),
        .arb_wr_req_ready_i(wr_req_ready[p]),
        .arb_wr_req_o      (wr_req[p]),
        .arb_wd_valid_o    (wd_valid[p]),
        .arb_wd_ready_i    (wd_ready[p]),
        .arb_wd_data_o     (wd_data[p]),
        .arb_wd_strb_o     (wd_strb[p]),
        .arb_wd_last_o     (wd_last[p]),
        .arb_wc_valid_i    (wc_valid[p]),
        .arb_wc_resp_i     (wc_resp[p]),
        .arb_wc_tag_i      (wc_tag[p]),
        .arb_block_o       (arb_block[p]),
        .arb_blocked_i     (arb_blocked[p]),
        .arb_idle_i        (arb_idle[p]),
        .phy_clk           (phy_clk[p]),
        .arst_n            (rst_n),
        .phy_tx_o          (phy_tx_o[p]),
        .phy_rx_i          (phy_rx_i[p])
    );
  end

  fa_axi_arb #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_arb (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .glb_i              (glb_reg2hw),
      .qos_i              (port_qos),
      .port_rd_req_valid_i(rd_req_valid),
      .port_rd_req_ready_o(rd_req_ready),
      .port_rd_req_i      (rd_req),
      .port_rd_valid_o    (rd_valid),
      .port_rd_ready_i    (rd_ready),
      .port_rd_data_o     (rd_data),
      .port_rd_resp_o     (rd_resp),
      .port_rd_last_o     (rd_last),
      .port_rd_tag_o      (rd_tag),
      .port_wr_req_valid_i(wr_req_valid),
      .port_wr_req_ready_o(wr_req_ready),
      .port_wr_req_i      (wr_req),
      .port_wd_valid_i    (wd_valid),
      .port_wd_ready_o    (wd_ready),
      .port_wd_data_i     (wd_data),
      .port_wd_strb_i     (wd_strb),
      .port_wd_last_i     (wd_last),
      .port_wc_valid_o    (wc_valid),
      .port_wc_resp_o     (wc_resp),
      .port_wc_tag_o      (wc_tag),
      .block_i            (arb_block),
      .blocked_o          (arb_blocked),
      .port_idle_o        (arb_idle),
      .axi_req_o          (m_axi_req_o),
      .axi_rsp_i          (m_axi_rsp_i),
      .axi_idle_o         (axi_idle)
  );

endmodule
