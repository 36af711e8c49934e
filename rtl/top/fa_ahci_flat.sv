// fa_ahci_flat: fa_ahci_top with the AXI4-Lite and AXI4 structs bound to the widths of CFG
// and every AMBA signal as a flat port named as in the AMBA specification, for lint,
// synthesis, layout and SoC integration. No logic beyond the struct packing.
//
// Latency and handshakes: those of fa_ahci_top.
`include "fa_axi_typedef.svh"

module fa_ahci_flat
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic [CFG.axil_addr_w-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [               31:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [CFG.axil_addr_w-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [               31:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    // AXI4 manager
    output logic [    CFG.axi_id_w-1:0] m_axi_awid,
    output logic [  CFG.axi_addr_w-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic [                 3:0] m_axi_awqos,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [  CFG.axi_data_w-1:0] m_axi_wdata,
    output logic [CFG.axi_data_w/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic [    CFG.axi_id_w-1:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    output logic [    CFG.axi_id_w-1:0] m_axi_arid,
    output logic [  CFG.axi_addr_w-1:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    output logic [                 3:0] m_axi_arqos,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic [    CFG.axi_id_w-1:0] m_axi_rid,
    input  logic [  CFG.axi_data_w-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,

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

  `FA_AXIL_TYPEDEF(axil, CFG.axil_addr_w)
  `FA_AXI_TYPEDEF(axi, CFG.axi_addr_w, CFG.axi_data_w, CFG.axi_id_w)

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;

  // AXI4-Lite packing
  assign axil_req.aw.addr = s_axil_awaddr;
  assign axil_req.aw.prot = s_axil_awprot;
  assign axil_req.aw_valid = s_axil_awvalid;
  assign axil_req.w.data = s_axil_wdata;
  assign axil_req.w.strb = s_axil_wstrb;
  assign axil_req.w_valid = s_axil_wvalid;
  assign axil_req.b_ready = s_axil_bready;
  assign axil_req.ar.addr = s_axil_araddr;
  assign axil_req.ar.prot = s_axil_arprot;
  assign axil_req.ar_valid = s_axil_arvalid;
  assign axil_req.r_ready = s_axil_rready;
  assign s_axil_awready = axil_rsp.aw_ready;
  assign s_axil_wready = axil_rsp.w_ready;
  assign s_axil_bresp = axil_rsp.b_resp;
  assign s_axil_bvalid = axil_rsp.b_valid;
  assign s_axil_arready = axil_rsp.ar_ready;
  assign s_axil_rdata = axil_rsp.r.data;
  assign s_axil_rresp = axil_rsp.r.resp;
  assign s_axil_rvalid = axil_rsp.r_valid;

  // AXI4 packing
  assign m_axi_awid = axi_req.aw.id;
  assign m_axi_awaddr = axi_req.aw.addr;
  assign m_axi_awlen = axi_req.aw.len;
  assign m_axi_awsize = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot = axi_req.aw.prot;
  assign m_axi_awqos = axi_req.aw.qos;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata = axi_req.w.data;
  assign m_axi_wstrb = axi_req.w.strb;
  assign m_axi_wlast = axi_req.w.last;
  assign m_axi_wvalid = axi_req.w_valid;
  assign m_axi_bready = axi_req.b_ready;
  assign m_axi_arid = axi_req.ar.id;
  assign m_axi_araddr = axi_req.ar.addr;
  assign m_axi_arlen = axi_req.ar.len;
  assign m_axi_arsize = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot = axi_req.ar.prot;
  assign m_axi_arqos = axi_req.ar.qos;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready = axi_req.r_ready;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready = m_axi_wready;
  assign axi_rsp.b.id = m_axi_bid;
  assign axi_rsp.b.resp = m_axi_bresp;
  assign axi_rsp.b_valid = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id = m_axi_rid;
  assign axi_rsp.r.data = m_axi_rdata;
  assign axi_rsp.r.resp = m_axi_rresp;
  assign axi_rsp.r.last = m_axi_rlast;
  assign axi_rsp.r_valid = m_axi_rvalid;

  fa_ahci_top #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t)
  ) u_top (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axil_req_i(axil_req),
      .s_axil_rsp_o(axil_rsp),
      .m_axi_req_o (axi_req),
      .m_axi_rsp_i (axi_rsp),
      .irq_o       (irq_o),
      .irq_port_o  (irq_port_o),
      .phy_clk     (phy_clk),
      .phy_tx_o    (phy_tx_o),
      .phy_rx_i    (phy_rx_i),
      .cap_sss_i   (cap_sss_i)
  );

endmodule
