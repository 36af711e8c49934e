// Global register bank: CAP..BOHC, the vendor registers 0xA0-0xB4, IS, the GHC.HR sequence
// and the global interrupt line.
//
// Function: applies software writes in the ACC cycle; sets IS bit p in every cycle in which
// port p has an interrupt pending and IS bit NP on a coalescing event (software write-1-clear
// wins); runs GHC.HR: hr_start_o in the cycle the HR write applies, then at least 16 cycles of
// settling, then waits for every port stopped and the AXI manager idle, then hr_restore_o
// (one cycle) restores every register. Registers the read word of the addressed register.
//
// Latency: pend_i in cycle t sets IS in t + 1. irq_o is a flop of IE_next & |IS_next, so it
// always equals GHC.IE & |IS. glb_i is registered on entry. All glb_o fields are flops.

module fa_regs_glb
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    // CAP bits of features that are not yet built (set by fa_regs)
    parameter bit CAP_SNCQ = 1'b0,
    parameter bit CAP_SSNTF = 1'b0,
    parameter bit CAP_SPM = 1'b0,
    parameter bit CAP_FBSS = 1'b0,
    parameter bit CAP_CCCS = 1'b0,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned TKW = FA_CCC_TICK_W  // CCC_TICK width
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Register access (ACC cycle)
    input  logic                     wr_en_i,
    input  logic                     rd_en_i,
    input  logic                     sel_i,
    input  logic           [    5:0] word_i,
    input  logic           [   31:0] wdata_i,
    input  logic           [    3:0] wstrb_i,
    output logic           [   31:0] rdata_o,       // registered on rd_en_i; 0 when not selected
    // From the port banks and the coalescing logic
    input  logic           [ NP-1:0] pend_i,        // port interrupt pending (sets IS bit p)
    input  logic           [ NP-1:0] stopped_i,     // port CR = 0 and FR = 0
    input  logic                     ccc_evt_i,     // pulse: set IS bit NP
    input  logic                     sss_i,         // strap CAP.SSS (synchronized)
    // Global hardware
    input  fa_glb_hw2reg_t           glb_i,
    output fa_glb_reg2hw_t           glb_o,
    // To the port banks, the coalescing logic and the front end
    output logic                     ghc_ie_o,
    output logic                     hr_o,          // GHC.HR in progress
    output logic                     hr_start_o,    // pulse: HR written
    output logic                     hr_restore_o,  // pulse: restore every reset value
    output logic           [ NP-1:0] ccc_on_o,      // coalescing on per port (EN & CCC_PORTS)
    output logic                     ccc_en_o,
    output logic           [    7:0] ccc_cc_o,
    output logic           [   15:0] ccc_tv_o,
    output logic           [TKW-1:0] ccc_tick_o,    // CCC_TICK
    // Global interrupt line
    output logic                     irq_o
);

  if (!fa_pkg::fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_regs_glb: invalid configuration");
  end

  // Word indices (byte offset / 4).
  localparam logic [5:0] W_CAP = FA_REG_CAP[7:2];
  localparam logic [5:0] W_GHC = FA_REG_GHC[7:2];
  localparam logic [5:0] W_IS = FA_REG_IS[7:2];
  localparam logic [5:0] W_PI = FA_REG_PI[7:2];
  localparam logic [5:0] W_VS = FA_REG_VS[7:2];
  localparam logic [5:0] W_CCC_CTL = FA_REG_CCC_CTL[7:2];
  localparam logic [5:0] W_CCC_PORTS = FA_REG_CCC_PORTS[7:2];
  localparam logic [5:0] W_CAP2 = FA_REG_CAP2[7:2];
  localparam logic [5:0] W_BOHC = FA_REG_BOHC[7:2];
  localparam logic [5:0] W_QOS_TICK = FA_REG_QOS_TICK[7:2];
  localparam logic [5:0] W_AXI_ATTR = FA_REG_AXI_ATTR[7:2];
  localparam logic [5:0] W_URG_IDS = FA_REG_URG_IDS[7:2];
  localparam logic [5:0] W_CFG0 = FA_REG_CFG0[7:2];
  localparam logic [5:0] W_CFG1 = FA_REG_CFG1[7:2];
  localparam logic [5:0] W_CCC_TICK = FA_REG_CCC_TICK[7:2];

  // Constant registers.
  localparam logic [31:0] CAP_VALUE = (32'(NP - 1) << FA_CAP_NP_LSB) |
      (32'(CAP_CCCS) << FA_CAP_CCCS) | (32'(CFG.num_slots - 1) << FA_CAP_NCS_LSB) |
      (32'd1 << FA_CAP_PMD) | (32'(CAP_FBSS) << FA_CAP_FBSS) | (32'(CAP_SPM) << FA_CAP_SPM) |
      (32'd1 << FA_CAP_SAM) | (32'd3 << FA_CAP_ISS_LSB) | (32'd1 << FA_CAP_SCLO) |
      (32'(CAP_SSNTF) << FA_CAP_SSNTF) | (32'(CAP_SNCQ) << FA_CAP_SNCQ) | (32'd1 << FA_CAP_S64A);
  localparam logic [31:0] PI_VALUE = 32'((64'd1 << NP) - 64'd1);
  localparam logic [31:0] CAP2_VALUE = 32'h0000_0001;  // BOH
  localparam logic [31:0] CFG0_VALUE = 32'(NP) | (32'(CFG.num_slots) << 4) |
      (32'(CFG.num_ctx) << 10) | (32'(CFG.axi_data_w == 128) << 15);
  localparam logic [31:0] CFG1_VALUE = 32'(CFG.max_rd_out) | (32'(CFG.max_wr_out) << 8) |
      (32'($clog2(
      CFG.rx_fifo_bytes
  )) << 16) | (32'($clog2(
      CFG.tx_fifo_bytes
  )) << 20);

  // Reset values of the vendor registers.
  localparam logic [15:0] QOS_TICK_RESET = 16'd64;
  localparam logic [3:0] AXCACHE_RESET = 4'b0011;
  localparam logic [4:0] URG_RD_RESET = 5'((CFG.max_rd_out / 8 < 1) ? 1 : CFG.max_rd_out / 8);
  localparam logic [4:0] URG_WR_RESET = 5'((CFG.max_wr_out / 8 < 1) ? 1 : CFG.max_wr_out / 8);
  localparam logic [7:0] CC_RESET = 8'h01;
  localparam logic [15:0] TV_RESET = 16'h0001;
  localparam logic [4:0] CCC_INT = 5'(NP);  // IS bit of the coalescing interrupt
  localparam logic [TKW-1:0] CCC_TICK_RESET = TKW'(CFG.cycles_per_ms);
  localparam logic [TKW-1:0] CCC_TICK_MIN = TKW'(1);
  // URG_IDS is WARL: at most the pool less one, so one ID stays open to non-urgent ports.
  localparam logic [4:0] URG_RD_MAX = 5'(CFG.max_rd_out - 1);
  localparam logic [4:0] URG_WR_MAX = 5'(CFG.max_wr_out - 1);

  localparam logic [3:0] SETTLE_CYCLES = 4'd15;  // HR: cycles before the idle check, minus 1

  typedef enum logic [1:0] {
    HR_IDLE   = 2'd0,  // no reset in progress
    HR_SETTLE = 2'd1,  // ports see ST = 0; wait for any CR rise caused by an earlier ST = 1
    HR_WAIT   = 2'd2   // wait for every port stopped and the AXI manager idle
  } hr_state_e;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic      [   31:0] wmask;
  logic      [   31:0] wset;
  logic                we_ghc;
  logic                we_is;
  logic                we_ccc_ctl;
  logic                we_ccc_ports;
  logic                we_bohc;
  logic                we_qos_tick;
  logic                we_axi_attr;
  logic                we_urg_ids;
  logic                we_ccc_tick;

  logic                ie_q;
  logic                ie_d;
  logic      [   NP:0] is_q;
  logic      [   NP:0] is_d;
  logic                ccc_en_q;
  logic                ccc_en_d;
  logic      [    7:0] ccc_cc_q;
  logic      [    7:0] ccc_cc_d;
  logic      [   15:0] ccc_tv_q;
  logic      [   15:0] ccc_tv_d;
  logic      [ NP-1:0] ccc_ports_q;
  logic      [ NP-1:0] ccc_ports_d;
  logic      [    4:0] bohc_q;  // BB, OOC, SOOE, OOS, BOS
  logic      [    4:0] bohc_d;
  logic      [   15:0] qos_tick_q;
  logic      [   15:0] qos_tick_d;
  logic      [    3:0] axcache_q;
  logic      [    3:0] axcache_d;
  logic      [    2:0] axprot_q;
  logic      [    2:0] axprot_d;
  logic      [    4:0] urg_rd_q;
  logic      [    4:0] urg_rd_d;
  logic      [    4:0] urg_wr_q;
  logic      [    4:0] urg_wr_d;
  logic      [TKW-1:0] ccc_tick_q;
  logic      [TKW-1:0] ccc_tick_d;
  logic      [TKW-1:0] ccc_tick_w;  // written value before the WARL fix-up

  hr_state_e           hr_state_q;
  hr_state_e           hr_state_d;
  logic      [    3:0] settle_q;
  logic      [    3:0] settle_d;
  logic                hr_q;
  logic                hr_start;
  logic                hr_restore;
  logic                axi_idle_q;
  logic                irq_q;
  logic      [   31:0] rword;
  logic      [   31:0] rdata_q;

  // ---------------------------------------------------------------------------------------
  // Write decode (ACC cycle)
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic wr;
    wmask        = {{8{wstrb_i[3]}}, {8{wstrb_i[2]}}, {8{wstrb_i[1]}}, {8{wstrb_i[0]}}};
    wset         = wdata_i & wmask;
    wr           = wr_en_i && sel_i;
    we_ghc       = wr && (word_i == W_GHC);
    we_is        = wr && (word_i == W_IS);
    we_ccc_ctl   = wr && (word_i == W_CCC_CTL);
    we_ccc_ports = wr && (word_i == W_CCC_PORTS);
    we_bohc      = wr && (word_i == W_BOHC);
    we_qos_tick  = wr && (word_i == W_QOS_TICK);
    we_axi_attr  = wr && (word_i == W_AXI_ATTR);
    we_urg_ids   = wr && (word_i == W_URG_IDS);
    we_ccc_tick  = wr && (word_i == W_CCC_TICK);
  end

  // ---------------------------------------------------------------------------------------
  // Next state: read-write registers
  // ---------------------------------------------------------------------------------------
  always_comb begin
    ie_d        = ie_q;
    ccc_en_d    = ccc_en_q;
    ccc_cc_d    = ccc_cc_q;
    ccc_tv_d    = ccc_tv_q;
    ccc_ports_d = ccc_ports_q;
    qos_tick_d  = qos_tick_q;
    axcache_d   = axcache_q;
    axprot_d    = axprot_q;
    urg_rd_d    = urg_rd_q;
    urg_wr_d    = urg_wr_q;
    if (we_ghc && wmask[FA_GHC_IE]) ie_d = wdata_i[FA_GHC_IE];
    if (we_ccc_ctl && wmask[FA_CCC_EN]) ccc_en_d = wdata_i[FA_CCC_EN];
    if (we_ccc_ctl && wstrb_i[1]) ccc_cc_d = wdata_i[FA_CCC_CC_LSB+:8];
    if (we_ccc_ctl && wstrb_i[2]) ccc_tv_d[7:0] = wdata_i[FA_CCC_TV_LSB+:8];
    if (we_ccc_ctl && wstrb_i[3]) ccc_tv_d[15:8] = wdata_i[FA_CCC_TV_LSB+8+:8];
    if (we_ccc_ports) ccc_ports_d = (ccc_ports_q & ~wmask[NP-1:0]) | wset[NP-1:0];
    if (we_qos_tick && wstrb_i[0]) qos_tick_d[7:0] = wdata_i[7:0];
    if (we_qos_tick && wstrb_i[1]) qos_tick_d[15:8] = wdata_i[15:8];
    if (we_axi_attr && wstrb_i[0]) begin
      axcache_d = wdata_i[3:0];
      axprot_d  = wdata_i[6:4];
    end
    // With a pool of 32 IDs the 5-bit field cannot exceed the limit and the compare is
    // constant; the same code serves the smaller pools.
    /* verilator lint_off CMPCONST */
    if (we_urg_ids && wstrb_i[0]) begin
      urg_rd_d = (wdata_i[4:0] > URG_RD_MAX) ? URG_RD_MAX : wdata_i[4:0];
    end
    if (we_urg_ids && wstrb_i[1]) begin
      urg_wr_d = (wdata_i[12:8] > URG_WR_MAX) ? URG_WR_MAX : wdata_i[12:8];
    end
    /* verilator lint_on CMPCONST */
  end

  // CCC_TICK: bytes 0..2 by strobe; a value of 0 is stored as 1.
  always_comb begin
    ccc_tick_w = ccc_tick_q;
    for (int unsigned b = 0; b < TKW / 8; b++) begin
      if (wstrb_i[b]) ccc_tick_w[8*b+:8] = wdata_i[8*b+:8];
    end
    ccc_tick_d = ccc_tick_q;
    if (we_ccc_tick) ccc_tick_d = (ccc_tick_w == '0) ? CCC_TICK_MIN : ccc_tick_w;
  end

  // BOHC: OOC is set by a write that changes OOS from 0 to 1, else cleared by writing 1.
  always_comb begin
    bohc_d = bohc_q;
    if (we_bohc && wstrb_i[0]) begin
      bohc_d[FA_BOHC_BOS]  = wdata_i[FA_BOHC_BOS];
      bohc_d[FA_BOHC_OOS]  = wdata_i[FA_BOHC_OOS];
      bohc_d[FA_BOHC_SOOE] = wdata_i[FA_BOHC_SOOE];
      bohc_d[FA_BOHC_BB]   = wdata_i[FA_BOHC_BB];
      if (!bohc_q[FA_BOHC_OOS] && wdata_i[FA_BOHC_OOS]) bohc_d[FA_BOHC_OOC] = 1'b1;
      else if (wdata_i[FA_BOHC_OOC]) bohc_d[FA_BOHC_OOC] = 1'b0;
    end
  end

  // IS: hardware sets every cycle the condition holds; a software 1 in the same cycle wins.
  always_comb begin
    is_d = is_q | {ccc_evt_i, pend_i};
    if (we_is) is_d = is_d & ~wset[NP:0];
    if (hr_restore) is_d = '0;
  end

  // ---------------------------------------------------------------------------------------
  // GHC.HR sequence
  // ---------------------------------------------------------------------------------------
  always_comb begin
    hr_state_d = hr_state_q;
    settle_d   = settle_q;
    hr_start   = 1'b0;
    hr_restore = 1'b0;
    unique case (hr_state_q)
      HR_IDLE: begin
        if (we_ghc && wset[FA_GHC_HR]) begin
          hr_start   = 1'b1;
          settle_d   = SETTLE_CYCLES;
          hr_state_d = HR_SETTLE;
        end
      end
      HR_SETTLE: begin
        settle_d = settle_q - 4'd1;
        if (settle_q == 4'd0) hr_state_d = HR_WAIT;
      end
      HR_WAIT: begin
        if ((&stopped_i) && axi_idle_q) begin
          hr_restore = 1'b1;
          hr_state_d = HR_IDLE;
        end
      end
      default: hr_state_d = HR_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ie_q        <= 1'b0;
      is_q        <= '0;
      ccc_en_q    <= 1'b0;
      ccc_cc_q    <= CC_RESET;
      ccc_tv_q    <= TV_RESET;
      ccc_ports_q <= '0;
      bohc_q      <= '0;
      qos_tick_q  <= QOS_TICK_RESET;
      axcache_q   <= AXCACHE_RESET;
      axprot_q    <= '0;
      urg_rd_q    <= URG_RD_RESET;
      urg_wr_q    <= URG_WR_RESET;
      ccc_tick_q  <= CCC_TICK_RESET;
    end else if (hr_restore) begin
      ie_q        <= 1'b0;
      is_q        <= '0;
      ccc_en_q    <= 1'b0;
      ccc_cc_q    <= CC_RESET;
      ccc_tv_q    <= TV_RESET;
      ccc_ports_q <= '0;
      bohc_q      <= '0;
      qos_tick_q  <= QOS_TICK_RESET;
      axcache_q   <= AXCACHE_RESET;
      axprot_q    <= '0;
      urg_rd_q    <= URG_RD_RESET;
      urg_wr_q    <= URG_WR_RESET;
      ccc_tick_q  <= CCC_TICK_RESET;
    end else begin
      ie_q        <= ie_d;
      is_q        <= is_d;
      ccc_en_q    <= ccc_en_d;
      ccc_cc_q    <= ccc_cc_d;
      ccc_tv_q    <= ccc_tv_d;
      ccc_ports_q <= ccc_ports_d;
      bohc_q      <= bohc_d;
      qos_tick_q  <= qos_tick_d;
      axcache_q   <= axcache_d;
      axprot_q    <= axprot_d;
      urg_rd_q    <= urg_rd_d;
      urg_wr_q    <= urg_wr_d;
      ccc_tick_q  <= ccc_tick_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hr_state_q <= HR_IDLE;
      settle_q   <= '0;
      hr_q       <= 1'b0;
      axi_idle_q <= 1'b0;
      irq_q      <= 1'b0;
    end else begin
      hr_state_q <= hr_state_d;
      settle_q   <= settle_d;
      hr_q       <= (hr_state_d != HR_IDLE);
      axi_idle_q <= glb_i.axi_idle;
      // Equal to GHC.IE & |IS in every cycle (computed from the next-state values).
      irq_q      <= !hr_restore && ie_d && (|is_d);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read word
  // ---------------------------------------------------------------------------------------
  always_comb begin
    unique case (word_i)
      W_CAP:       rword = CAP_VALUE | (32'(sss_i) << FA_CAP_SSS);
      W_GHC:       rword = (32'd1 << FA_GHC_AE) | (32'(ie_q) << FA_GHC_IE) | 32'(hr_q);
      W_IS:        rword = 32'(is_q);
      W_PI:        rword = PI_VALUE;
      W_VS:        rword = FA_AHCI_VERSION;
      W_CCC_CTL:   rword = {ccc_tv_q, ccc_cc_q, CCC_INT, 2'b00, ccc_en_q};
      W_CCC_PORTS: rword = 32'(ccc_ports_q);
      W_CAP2:      rword = CAP2_VALUE;
      W_BOHC:      rword = 32'(bohc_q);
      W_QOS_TICK:  rword = 32'(qos_tick_q);
      W_AXI_ATTR:  rword = {25'h0, axprot_q, axcache_q};
      W_URG_IDS:   rword = {19'h0, urg_wr_q, 3'b000, urg_rd_q};
      W_CFG0:      rword = CFG0_VALUE;
      W_CFG1:      rword = CFG1_VALUE;
      W_CCC_TICK:  rword = 32'(ccc_tick_q);
      default:     rword = '0;  // EM_LOC, EM_CTL and reserved words
    endcase
  end

  always_ff @(posedge clk) begin
    if (rd_en_i) rdata_q <= sel_i ? rword : '0;
  end
  assign rdata_o = rdata_q;

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    glb_o            = '0;
    glb_o.ie         = ie_q;
    glb_o.hr         = hr_q;
    glb_o.axcache    = axcache_q;
    glb_o.axprot     = axprot_q;
    glb_o.qos_tick   = qos_tick_q;
    glb_o.urg_rd_ids = urg_rd_q;
    glb_o.urg_wr_ids = urg_wr_q;
  end

  assign ghc_ie_o     = ie_q;
  assign hr_o         = hr_q;
  assign hr_start_o   = hr_start;
  assign hr_restore_o = hr_restore;
  assign ccc_on_o     = ccc_en_q ? ccc_ports_q : '0;
  assign ccc_en_o     = ccc_en_q;
  assign ccc_cc_o     = ccc_cc_q;
  assign ccc_tv_o     = ccc_tv_q;
  assign ccc_tick_o   = ccc_tick_q;
  assign irq_o        = irq_q;

`ifndef SYNTHESIS
  // irq_o always equals GHC.IE & |IS.
  a_irq_eq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_q == (ie_q && (|is_q)));
  // The restore happens only from the wait state and only with every port stopped.
  a_restore_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      hr_restore |-> (hr_state_q == HR_WAIT) && (&stopped_i) && axi_idle_q);
  // HR reads 1 from the start pulse until the restore.
  a_hr_level :
  assert property (@(posedge clk) disable iff (!rst_n) hr_start |=> hr_q);
  // URG_IDS never closes a pool to non-urgent ports; CCC_TICK is never 0.
  /* verilator lint_off CMPCONST */  // constant with a pool of 32 IDs, as above
  a_urg_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (urg_rd_q <= URG_RD_MAX) && (urg_wr_q <= URG_WR_MAX));
  /* verilator lint_on CMPCONST */
  a_tick_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) ccc_tick_q != '0);
  a_no_write_in_hr :
  assert property (@(posedge clk) disable iff (!rst_n) hr_q |-> !wr_en_i);
`endif

endmodule
