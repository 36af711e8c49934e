// fa_port_proxy_syn: the timing proxy of the storage-server top for synthesis only. One
// complete fa_port (port 0) with the register unit and the AXI arbiter of all NP ports, wired
// as in fa_ahci_top, so that the paths that cross units are mapped and timed together: command
// fetch into the transport, the AXI4-Lite path through fa_regs, fa_port_mem_mux into the
// arbiter's pick and the arbiter's request eligibility. Ports 1 to NP-1 are not built: their
// arbiter channel sets and register-unit inputs come from this module's ports and their
// register outputs leave through them (a registered boundary, as a real fa_port has on its
// side of those paths).
//
// Function, latency and handshakes: those of fa_ahci_top for port 0; none of its own logic.
`include "fa_axi_typedef.svh"

module fa_port_proxy_syn
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned DW = CFG.axi_data_w,
    // Widths of the FA_AXIL_TYPEDEF and FA_AXI_TYPEDEF request and response structs
    localparam int unsigned LAxW = CFG.axil_addr_w + 3,
    localparam int unsigned LReqW = 2 * LAxW + 41,
    localparam int unsigned LRspW = 41,
    localparam int unsigned AxW = CFG.axi_id_w + CFG.axi_addr_w + 24,
    localparam int unsigned ReqW = 2 * AxW + DW + DW / 8 + 6,
    localparam int unsigned RspW = 2 * CFG.axi_id_w + DW + 10
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate and AXI4 manager, packed structs
    input  logic [LReqW-1:0] s_axil_req_i,
    output logic [LRspW-1:0] s_axil_rsp_o,
    output logic [ ReqW-1:0] m_axi_req_o,
    input  logic [ RspW-1:0] m_axi_rsp_i,

    // Interrupts
    output logic irq_o,
    output logic irq_port_o[NP],

    // Port 0 PHY bundle, in phy_clk
    input  logic       phy_clk,
    output fa_phy_tx_t phy_tx_o,
    input  fa_phy_rx_t phy_rx_i,

    // Ports 1 to NP-1 (index p-1): register unit and arbiter channel sets at the boundary
    output fa_port_reg2hw_t            ext_reg2hw_o      [NP-1],
    input  fa_port_hw2reg_t            ext_hw2reg_i      [NP-1],
    input  logic                       ext_rd_req_valid_i[NP-1],
    output logic                       ext_rd_req_ready_o[NP-1],
    input  fa_mem_req_t                ext_rd_req_i      [NP-1],
    output logic                       ext_rd_valid_o    [NP-1],
    input  logic                       ext_rd_ready_i    [NP-1],
    output logic            [  DW-1:0] ext_rd_data_o     [NP-1],
    output fa_resp_e                   ext_rd_resp_o     [NP-1],
    output logic                       ext_rd_last_o     [NP-1],
    output fa_tag_t                    ext_rd_tag_o      [NP-1],
    input  logic                       ext_wr_req_valid_i[NP-1],
    output logic                       ext_wr_req_ready_o[NP-1],
    input  fa_mem_req_t                ext_wr_req_i      [NP-1],
    input  logic                       ext_wd_valid_i    [NP-1],
    output logic                       ext_wd_ready_o    [NP-1],
    input  logic            [  DW-1:0] ext_wd_data_i     [NP-1],
    input  logic            [DW/8-1:0] ext_wd_strb_i     [NP-1],
    input  logic                       ext_wd_last_i     [NP-1],
    output logic                       ext_wc_valid_o    [NP-1],
    output fa_resp_e                   ext_wc_resp_o     [NP-1],
    output fa_tag_t                    ext_wc_tag_o      [NP-1],
    input  logic                       ext_block_i       [NP-1],
    output logic                       ext_blocked_o     [NP-1],
    output logic                       ext_idle_o        [NP-1]
);

  `FA_AXIL_TYPEDEF(axil, CFG.axil_addr_w)
  `FA_AXI_TYPEDEF(axi, CFG.axi_addr_w, CFG.axi_data_w, CFG.axi_id_w)

  if (NP < 2) begin : g_check_np
    $error("fa_port_proxy_syn: needs at least two ports");
  end

  // Core reset
  logic core_rst_n;

  fa_rst_sync u_core_rst (
      .clk     (clk),
      .arst_n_i(rst_n),
      .rst_n_o (core_rst_n)
  );

  // Register unit
  axil_req_t       axil_req;
  axil_rsp_t       axil_rsp;
  axi_req_t        axi_req;
  axi_rsp_t        axi_rsp;
  fa_glb_reg2hw_t  glb_reg2hw;
  fa_glb_hw2reg_t  glb_hw2reg;
  fa_port_reg2hw_t port_reg2hw[NP];
  fa_port_hw2reg_t port_hw2reg[NP];
  fa_port_qos_t    port_qos   [NP];
  logic            axi_idle;

  assign axil_req     = s_axil_req_i;
  assign s_axil_rsp_o = axil_rsp;
  assign m_axi_req_o  = axi_req;
  assign axi_rsp      = m_axi_rsp_i;

  fa_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .axil_req_i(axil_req),
      .axil_rsp_o(axil_rsp),
      .glb_o     (glb_reg2hw),
      .glb_i     (glb_hw2reg),
      .port_o    (port_reg2hw),
      .port_i    (port_hw2reg),
      .irq_o     (irq_o),
      .irq_port_o(irq_port_o)
  );

  assign glb_hw2reg.axi_idle = axi_idle;

  // Port channel sets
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

  for (genvar p = 0; p < NP; p++) begin : g_qos
    assign port_qos[p] = port_reg2hw[p].qos;
  end

  fa_port #(
      .CFG(CFG)
  ) u_port (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .reg2hw_i          (port_reg2hw[0]),
      .hw2reg_o          (port_hw2reg[0]),
      .arb_rd_req_valid_o(rd_req_valid[0]),
      .arb_rd_req_ready_i(rd_req_ready[0]),
      .arb_rd_req_o      (rd_req[0]),
      .arb_rd_valid_i    (rd_valid[0]),
      .arb_rd_ready_o    (rd_ready[0]),
      .arb_rd_data_i     (rd_data[0]),
      .arb_rd_resp_i     (rd_resp[0]),
      .arb_rd_last_i     (rd_last[0]),
      .arb_rd_tag_i      (rd_tag[0]),
      .arb_wr_req_valid_o(wr_req_valid[0]),
      .arb_wr_req_ready_i(wr_req_ready[0]),
      .arb_wr_req_o      (wr_req[0]),
      .arb_wd_valid_o    (wd_valid[0]),
      .arb_wd_ready_i    (wd_ready[0]),
      .arb_wd_data_o     (wd_data[0]),
      .arb_wd_strb_o     (wd_strb[0]),
      .arb_wd_last_o     (wd_last[0]),
      .arb_wc_valid_i    (wc_valid[0]),
      .arb_wc_resp_i     (wc_resp[0]),
      .arb_wc_tag_i      (wc_tag[0]),
      .arb_block_o       (arb_block[0]),
      .arb_blocked_i     (arb_blocked[0]),
      .arb_idle_i        (arb_idle[0]),
      .phy_clk           (phy_clk),
      .arst_n            (rst_n),
      .phy_tx_o          (phy_tx_o),
      .phy_rx_i          (phy_rx_i)
  );

  for (genvar p = 1; p < NP; p++) begin : g_ext
    assign ext_reg2hw_o[p-1]       = port_reg2hw[p];
    assign port_hw2reg[p]          = ext_hw2reg_i[p-1];
    assign rd_req_valid[p]         = ext_rd_req_valid_i[p-1];
    assign ext_rd_req_ready_o[p-1] = rd_req_ready[p];
    assign rd_req[p]               = ext_rd_req_i[p-1];
    assign ext_rd_valid_o[p-1]     = rd_valid[p];
    assign rd_ready[p]             = ext_rd_ready_i[p-1];
    assign ext_rd_data_o[p-1]      = rd_data[p];
    assign ext_rd_resp_o[p-1]      = rd_resp[p];
    assign ext_rd_last_o[p-1]      = rd_last[p];
    assign ext_rd_tag_o[p-1]       = rd_tag[p];
    assign wr_req_valid[p]         = ext_wr_req_valid_i[p-1];
    assign ext_wr_req_ready_o[p-1] = wr_req_ready[p];
    assign wr_req[p]               = ext_wr_req_i[p-1];
    assign wd_valid[p]             = ext_wd_valid_i[p-1];
    assign ext_wd_ready_o[p-1]     = wd_ready[p];
    assign wd_data[p]              = ext_wd_data_i[p-1];
    assign wd_strb[p]              = ext_wd_strb_i[p-1];
    assign wd_last[p]              = ext_wd_last_i[p-1];
    assign ext_wc_valid_o[p-1]     = wc_valid[p];
    assign ext_wc_resp_o[p-1]      = wc_resp[p];
    assign ext_wc_tag_o[p-1]       = wc_tag[p];
    assign arb_block[p]            = ext_block_i[p-1];
    assign ext_blocked_o[p-1]      = arb_blocked[p];
    assign ext_idle_o[p-1]         = arb_idle[p];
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
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .axi_idle_o         (axi_idle)
  );

  // Elaboration checks: the port widths match the structs of the typedef macros.
  if ($bits(axil_req_t) != LReqW || $bits(axil_rsp_t) != LRspW) begin : g_check_axil_w
    $error("fa_port_proxy_syn: AXI4-Lite struct widths differ from the ports");
  end
  if ($bits(axi_req_t) != ReqW || $bits(axi_rsp_t) != RspW) begin : g_check_axi_w
    $error("fa_port_proxy_syn: AXI4 struct widths differ from the ports");
  end

endmodule
