// One port's register bank: PxCLB..PxDEVSLP and the vendor registers PxQOS..PxSCLS1.
//
// Function: applies software writes in the ACC cycle and hardware updates from hw2reg (taken
// through input flops), with the software write winning bit by bit; drives reg2hw from flops;
// registers the read word of the addressed register (0 when the bank is not selected); drives
// the port interrupt, the pending flag for IS, the stopped flag for GHC.HR and the mask of
// command completions for coalescing.
//
// Latency: hw2reg in cycle t is applied at the end of cycle t + 1 (reads back from t + 2);
// irq_o (GHC.IE & pending) is a flop of the register contents, so it rises in t + 3 after an
// is_set pulse. A write applied at the end of cycle c reads back from c + 1; its reg2hw
// strobes (ci_set, sact_set, fbs_dec) pulse in c + 1. Read word: registered on rd_en_i.
//
// GHC.HR: hr_start_i clears ST, FRE and FBS.SDE; hr_restore_i loads every reset value and
// port_reset pulses one cycle later.

module fa_regs_port
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    parameter bit CAP_FBSS = 1'b0  // FIS-based switching built: PxFBS.EN writable
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Register access (ACC cycle)
    input  logic                   wr_en_i,
    input  logic                   rd_en_i,
    input  logic                   sel_i,
    input  logic            [ 4:0] word_i,
    input  logic            [31:0] wdata_i,
    input  logic            [ 3:0] wstrb_i,
    output logic            [31:0] rdata_o,       // registered on rd_en_i; 0 when not selected
    // Global controls
    input  logic                   ghc_ie_i,      // GHC.IE
    input  logic                   ccc_on_i,      // coalescing on for this port
    input  logic                   sss_i,         // strap CAP.SSS: PxCMD.SUD writable
    input  logic                   hr_start_i,    // pulse: GHC.HR written
    input  logic                   hr_restore_i,  // pulse: GHC.HR restores the reset values
    // Port hardware
    output fa_port_reg2hw_t        reg2hw_o,
    input  fa_port_hw2reg_t        hw2reg_i,
    // To the global bank and the coalescing logic
    output logic                   pend_o,        // (PxIS & PxIE & ~coalesced) != 0
    output logic                   stopped_o,     // PxCMD.CR = 0 and PxCMD.FR = 0
    output logic            [31:0] cpl_o,         // command completions of this cycle
    // Port interrupt line
    output logic                   irq_o
);

  if (!fa_pkg::fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_regs_port: invalid configuration");
  end

  localparam int unsigned NS = CFG.num_slots;
  localparam logic [31:0] SLOT_MASK = 32'((64'd1 << NS) - 64'd1);

  // Word indices (byte offset / 4) of the port registers.
  localparam logic [4:0] W_CLB = FA_PREG_CLB[6:2];
  localparam logic [4:0] W_CLBU = FA_PREG_CLBU[6:2];
  localparam logic [4:0] W_FB = FA_PREG_FB[6:2];
  localparam logic [4:0] W_FBU = FA_PREG_FBU[6:2];
  localparam logic [4:0] W_IS = FA_PREG_IS[6:2];
  localparam logic [4:0] W_IE = FA_PREG_IE[6:2];
  localparam logic [4:0] W_CMD = FA_PREG_CMD[6:2];
  localparam logic [4:0] W_TFD = FA_PREG_TFD[6:2];
  localparam logic [4:0] W_SIG = FA_PREG_SIG[6:2];
  localparam logic [4:0] W_SSTS = FA_PREG_SSTS[6:2];
  localparam logic [4:0] W_SCTL = FA_PREG_SCTL[6:2];
  localparam logic [4:0] W_SERR = FA_PREG_SERR[6:2];
  localparam logic [4:0] W_SACT = FA_PREG_SACT[6:2];
  localparam logic [4:0] W_CI = FA_PREG_CI[6:2];
  localparam logic [4:0] W_SNTF = FA_PREG_SNTF[6:2];
  localparam logic [4:0] W_FBS = FA_PREG_FBS[6:2];
  localparam logic [4:0] W_QOS = FA_PREG_QOS[6:2];
  localparam logic [4:0] W_TB = FA_PREG_TB[6:2];
  localparam logic [4:0] W_SCLS0 = FA_PREG_SCLS0[6:2];
  localparam logic [4:0] W_SCLS1 = FA_PREG_SCLS1[6:2];

  // PxIS: bits cleared by writing 1, the mirrored bits and the coalesced bits.
  localparam logic [31:0] IS_W1C_MASK = 32'h7D80_002F;
  localparam logic [31:0] IE_MASK = 32'h7DC0_007F;
  localparam logic [31:0] SERR_MASK = 32'h07FF_0F03;
  localparam logic [31:0] COAL_MASK = (32'd1 << FA_PXIS_DHRS) | (32'd1 << FA_PXIS_SDBS) |
      (32'd1 << FA_PXIS_DPS);
  localparam logic [31:0] QOS_MASK = 32'hFFFF_3FFF;  // bits 15:14 reserved
  localparam logic [31:0] QOS_RESET = 32'h0000_0001;  // weight 1
  localparam logic [15:0] TFD_RESET = 16'h007F;
  localparam logic [31:0] SIG_RESET = 32'hFFFF_FFFF;

  // Slot-class masks: two bits per implemented slot.
  function automatic logic [31:0] scls_mask(int unsigned first);
    logic [31:0] m;
    m = '0;
    for (int unsigned s = 0; s < 16; s++) begin
      if (first + s < NS) m[2*s+:2] = 2'b11;
    end
    return m;
  endfunction
  localparam logic [31:0] SCLS0_MASK = scls_mask(0);
  localparam logic [31:0] SCLS1_MASK = scls_mask(16);

  // PxFBS.ADO: device contexts clipped to the AHCI range 2..15.
  localparam logic [3:0] FBS_ADO = (CFG.num_ctx < 2) ? 4'd2 :
      (CFG.num_ctx > 15) ? 4'd15 : 4'(CFG.num_ctx);

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  fa_port_hw2reg_t        hw_q;  // hw2reg_i, registered

  logic            [31:0] wmask;  // byte strobes as a bit mask
  logic            [31:0] wset;  // bits written as 1
  logic                   we_clb;
  logic                   we_clbu;
  logic                   we_fb;
  logic                   we_fbu;
  logic                   we_is;
  logic                   we_ie;
  logic                   we_cmd;
  logic                   we_sctl;
  logic                   we_serr;
  logic                   we_sact;
  logic                   we_ci;
  logic                   we_sntf;
  logic                   we_fbs;
  logic                   we_qos;
  logic                   we_tb;
  logic                   we_scls0;
  logic                   we_scls1;

  logic            [31:0] clb_q;
  logic            [31:0] clb_d;
  logic            [31:0] clbu_q;
  logic            [31:0] clbu_d;
  logic            [31:0] fb_q;
  logic            [31:0] fb_d;
  logic            [31:0] fbu_q;
  logic            [31:0] fbu_d;
  logic            [31:0] is_q;
  logic            [31:0] is_d;
  logic            [31:0] ie_q;
  logic            [31:0] ie_d;
  logic                   st_q;
  logic                   st_d;
  logic                   fre_q;
  logic                   fre_d;
  logic                   clo_q;
  logic                   clo_d;
  logic                   atapi_q;
  logic                   atapi_d;
  logic                   dlae_q;
  logic                   dlae_d;
  logic            [15:0] tfd_q;
  logic            [15:0] tfd_d;
  logic            [31:0] sig_q;
  logic            [31:0] sig_d;
  logic            [11:0] sctl_q;
  logic            [11:0] sctl_d;
  logic            [31:0] serr_q;
  logic            [31:0] serr_d;
  logic            [31:0] sact_q;
  logic            [31:0] sact_d;
  logic            [31:0] ci_q;
  logic            [31:0] ci_d;
  logic            [15:0] sntf_q;
  logic            [15:0] sntf_d;
  logic                   fbs_en_q;
  logic                   fbs_en_d;
  logic                   fbs_dec_q;
  logic                   fbs_dec_d;
  logic                   fbs_sde_q;
  logic                   fbs_sde_d;
  logic            [ 3:0] fbs_dev_q;
  logic            [ 3:0] fbs_dev_d;
  logic            [ 3:0] fbs_dwe_q;
  logic            [ 3:0] fbs_dwe_d;
  logic            [31:0] qos_q;
  logic            [31:0] qos_d;
  logic            [31:0] tb_q;
  logic            [31:0] tb_d;
  logic            [31:0] scls0_q;
  logic            [31:0] scls0_d;
  logic            [31:0] scls1_q;
  logic            [31:0] scls1_d;

  logic            [31:0] ci_set_d;  // issue strobes
  logic            [31:0] ci_set_q;
  logic            [31:0] sact_set_d;
  logic            [31:0] sact_set_q;
  logic                   dec_set;  // PxFBS.DEC written as 1 and accepted
  logic                   fbs_dec_pulse_q;
  logic                   port_reset_q;
  logic                   st_fall;  // software clears ST
  logic            [31:0] serr_set;  // hardware PxSERR set mask, with the PxIS mirrors
  logic            [31:0] is_rd;  // PxIS as read
  logic            [31:0] cmd_rd;
  logic            [31:0] fbs_rd;
  logic            [31:0] rword;
  logic            [31:0] rdata_q;
  logic                   pend;
  logic                   irq_q;

  // ---------------------------------------------------------------------------------------
  // hw2reg input flops: every hardware update applies one cycle after it reaches the port.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hw_q <= '0;
    else hw_q <= hw2reg_i;
  end

  // ---------------------------------------------------------------------------------------
  // Write decode (ACC cycle)
  // ---------------------------------------------------------------------------------------
  always_comb begin
    wmask = {{8{wstrb_i[3]}}, {8{wstrb_i[2]}}, {8{wstrb_i[1]}}, {8{wstrb_i[0]}}};
    wset  = wdata_i & wmask;
  end

  always_comb begin
    logic wr;
    wr       = wr_en_i && sel_i;
    // Base addresses are frozen while the engine that uses them runs.
    we_clb   = wr && (word_i == W_CLB) && !hw_q.cmd_cr;
    we_clbu  = wr && (word_i == W_CLBU) && !hw_q.cmd_cr;
    we_fb    = wr && (word_i == W_FB) && !hw_q.cmd_fr;
    we_fbu   = wr && (word_i == W_FBU) && !hw_q.cmd_fr;
    we_is    = wr && (word_i == W_IS);
    we_ie    = wr && (word_i == W_IE);
    we_cmd   = wr && (word_i == W_CMD);
    we_sctl  = wr && (word_i == W_SCTL);
    we_serr  = wr && (word_i == W_SERR);
    we_sact  = wr && (word_i == W_SACT);
    we_ci    = wr && (word_i == W_CI);
    we_sntf  = wr && (word_i == W_SNTF);
    we_fbs   = wr && (word_i == W_FBS);
    we_qos   = wr && (word_i == W_QOS);
    we_tb    = wr && (word_i == W_TB);
    we_scls0 = wr && (word_i == W_SCLS0);
    we_scls1 = wr && (word_i == W_SCLS1);
  end

  // ---------------------------------------------------------------------------------------
  // Next state: plain RW registers
  // ---------------------------------------------------------------------------------------
  function automatic logic [31:0] rw(logic [31:0] q, logic we, logic [31:0] m, logic [31:0] d,
                                     logic [31:0] fmask);
    return we ? (((q & ~m) | (d & m)) & fmask) : q;
  endfunction

  always_comb begin
    clb_d   = rw(clb_q, we_clb, wmask, wdata_i, 32'hFFFF_FC00);
    clbu_d  = rw(clbu_q, we_clbu, wmask, wdata_i, 32'hFFFF_FFFF);
    fb_d    = rw(fb_q, we_fb, wmask, wdata_i, 32'hFFFF_FF00);
    fbu_d   = rw(fbu_q, we_fbu, wmask, wdata_i, 32'hFFFF_FFFF);
    ie_d    = rw(ie_q, we_ie, wmask, wdata_i, IE_MASK);
    qos_d   = rw(qos_q, we_qos, wmask, wdata_i, QOS_MASK);
    tb_d    = rw(tb_q, we_tb, wmask, wdata_i, 32'hFFFF_FFFF);
    scls0_d = rw(scls0_q, we_scls0, wmask, wdata_i, SCLS0_MASK);
    scls1_d = rw(scls1_q, we_scls1, wmask, wdata_i, SCLS1_MASK);
    sctl_d  = 12'(rw(32'(sctl_q), we_sctl, wmask, wdata_i, 32'h0000_0FFF));
  end

  // ---------------------------------------------------------------------------------------
  // Next state: PxCMD. ST and FRE are forced to 0 by GHC.HR; CLO is write-1, cleared by
  // hardware unless software sets it in the same cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    st_d    = st_q;
    fre_d   = fre_q;
    atapi_d = atapi_q;
    dlae_d  = dlae_q;
    clo_d   = clo_q;
    st_fall = we_cmd && wmask[FA_PXCMD_ST] && !wdata_i[FA_PXCMD_ST] && st_q;
    if (we_cmd && wmask[FA_PXCMD_ST]) st_d = wdata_i[FA_PXCMD_ST];
    if (we_cmd && wmask[FA_PXCMD_FRE]) fre_d = wdata_i[FA_PXCMD_FRE];
    if (we_cmd && wmask[FA_PXCMD_ATAPI]) atapi_d = wdata_i[FA_PXCMD_ATAPI];
    if (we_cmd && wmask[FA_PXCMD_DLAE]) dlae_d = wdata_i[FA_PXCMD_DLAE];
    if (hw_q.cmd_clo_clr) clo_d = 1'b0;
    if (we_cmd && wset[FA_PXCMD_CLO]) clo_d = 1'b1;
    if (hr_start_i) begin
      st_d  = 1'b0;
      fre_d = 1'b0;
    end
  end

  // PxCMD.SUD: RW with staggered spin-up (CAP.SSS = 1; reset and GHC.HR give 0), else RO 1.
  logic sud_q;
  logic sud;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sud_q <= 1'b0;
    end else if (hr_restore_i) begin
      sud_q <= 1'b0;
    end else if (we_cmd && wmask[FA_PXCMD_SUD]) begin
      sud_q <= wdata_i[FA_PXCMD_SUD];
    end
  end

  assign sud = !sss_i || sud_q;

  // ---------------------------------------------------------------------------------------
  // Next state: write-1-to-clear status with hardware set. The PxIS bits UFS, PCS and PRCS
  // mirror PxSERR.DIAG.F, DIAG.X and DIAG.N; a hardware set of them sets the PxSERR bit.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    serr_set = hw_q.serr_set;
    serr_set[FA_SERR_DIAG_F] |= hw_q.is_set[FA_PXIS_UFS];
    serr_set[FA_SERR_DIAG_X] |= hw_q.is_set[FA_PXIS_PCS];
    serr_set[FA_SERR_DIAG_N] |= hw_q.is_set[FA_PXIS_PRCS];
    is_d   = ((is_q | hw_q.is_set) & ~(we_is ? wset : '0)) & IS_W1C_MASK;
    serr_d = ((serr_q | serr_set) & ~(we_serr ? wset : '0)) & SERR_MASK;
    sntf_d = (sntf_q | hw_q.sntf_set) & ~(we_sntf ? wset[15:0] : '0);
  end

  // ---------------------------------------------------------------------------------------
  // Next state: PxCI and PxSACT, write-1-to-set while ST = 1, cleared by hardware. A bit set
  // by software in the cycle hardware clears it stays 1 and is reported as a new issue.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [31:0] ci_w;
    logic [31:0] sact_w;
    ci_w       = (we_ci && st_q) ? (wset & SLOT_MASK) : '0;
    sact_w     = (we_sact && st_q) ? (wset & SLOT_MASK) : '0;
    ci_d       = (ci_q & ~hw_q.ci_clr) | ci_w;
    sact_d     = (sact_q & ~hw_q.sact_clr) | sact_w;
    ci_set_d   = ci_w & (~ci_q | hw_q.ci_clr);
    sact_set_d = sact_w & (~sact_q | hw_q.sact_clr);
  end

  // ---------------------------------------------------------------------------------------
  // Next state: loaded by hardware only
  // ---------------------------------------------------------------------------------------
  always_comb begin
    tfd_d = hw_q.tfd_we ? {hw_q.tfd_err, hw_q.tfd_sts} : tfd_q;
    sig_d = hw_q.sig_we ? hw_q.sig : sig_q;
  end

  // ---------------------------------------------------------------------------------------
  // Next state: PxFBS. EN only while ST = 0 (and only if FBS is built); DEC is write-1 when EN
  // and SDE are set, cleared by hardware; SDE set by hardware (set wins over a clear).
  // ---------------------------------------------------------------------------------------
  always_comb begin
    fbs_en_d  = fbs_en_q;
    fbs_dev_d = fbs_dev_q;
    fbs_dec_d = fbs_dec_q;
    fbs_sde_d = fbs_sde_q;
    fbs_dwe_d = fbs_dwe_q;
    dec_set   = we_fbs && wset[FA_FBS_DEC] && fbs_en_q && fbs_sde_q;
    if (CAP_FBSS && we_fbs && wmask[FA_FBS_EN] && !st_q) fbs_en_d = wdata_i[FA_FBS_EN];
    if (!CAP_FBSS) fbs_en_d = 1'b0;
    if (we_fbs && wmask[FA_FBS_DEV_LSB]) fbs_dev_d = wdata_i[FA_FBS_DEV_LSB+:4];
    if (hw_q.fbs_dec_clr) fbs_dec_d = 1'b0;
    if (dec_set) fbs_dec_d = 1'b1;
    if (hw_q.fbs_dec_clr || st_fall || hr_start_i) fbs_sde_d = 1'b0;
    if (hw_q.fbs_sde_set) begin
      fbs_sde_d = 1'b1;
      fbs_dwe_d = hw_q.fbs_dwe;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers. GHC.HR restore loads the reset values like rst_n.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clb_q           <= '0;
      clbu_q          <= '0;
      fb_q            <= '0;
      fbu_q           <= '0;
      is_q            <= '0;
      ie_q            <= '0;
      st_q            <= 1'b0;
      fre_q           <= 1'b0;
      clo_q           <= 1'b0;
      atapi_q         <= 1'b0;
      dlae_q          <= 1'b0;
      tfd_q           <= TFD_RESET;
      sig_q           <= SIG_RESET;
      sctl_q          <= '0;
      serr_q          <= '0;
      sact_q          <= '0;
      ci_q            <= '0;
      sntf_q          <= '0;
      fbs_en_q        <= 1'b0;
      fbs_dec_q       <= 1'b0;
      fbs_sde_q       <= 1'b0;
      fbs_dev_q       <= '0;
      fbs_dwe_q       <= '0;
      qos_q           <= QOS_RESET;
      tb_q            <= '0;
      scls0_q         <= '0;
      scls1_q         <= '0;
      ci_set_q        <= '0;
      sact_set_q      <= '0;
      fbs_dec_pulse_q <= 1'b0;
    end else if (hr_restore_i) begin
      clb_q           <= '0;
      clbu_q          <= '0;
      fb_q            <= '0;
      fbu_q           <= '0;
      is_q            <= '0;
      ie_q            <= '0;
      st_q            <= 1'b0;
      fre_q           <= 1'b0;
      clo_q           <= 1'b0;
      atapi_q         <= 1'b0;
      dlae_q          <= 1'b0;
      tfd_q           <= TFD_RESET;
      sig_q           <= SIG_RESET;
      sctl_q          <= '0;
      serr_q          <= '0;
      sact_q          <= '0;
      ci_q            <= '0;
      sntf_q          <= '0;
      fbs_en_q        <= 1'b0;
      fbs_dec_q       <= 1'b0;
      fbs_sde_q       <= 1'b0;
      fbs_dev_q       <= '0;
      fbs_dwe_q       <= '0;
      qos_q           <= QOS_RESET;
      tb_q            <= '0;
      scls0_q         <= '0;
      scls1_q         <= '0;
      ci_set_q        <= '0;
      sact_set_q      <= '0;
      fbs_dec_pulse_q <= 1'b0;
    end else begin
      clb_q           <= clb_d;
      clbu_q          <= clbu_d;
      fb_q            <= fb_d;
      fbu_q           <= fbu_d;
      is_q            <= is_d;
      ie_q            <= ie_d;
      st_q            <= st_d;
      fre_q           <= fre_d;
      clo_q           <= clo_d;
      atapi_q         <= atapi_d;
      dlae_q          <= dlae_d;
      tfd_q           <= tfd_d;
      sig_q           <= sig_d;
      sctl_q          <= sctl_d;
      serr_q          <= serr_d;
      sact_q          <= sact_d;
      ci_q            <= ci_d;
      sntf_q          <= sntf_d;
      fbs_en_q        <= fbs_en_d;
      fbs_dec_q       <= fbs_dec_d;
      fbs_sde_q       <= fbs_sde_d;
      fbs_dev_q       <= fbs_dev_d;
      fbs_dwe_q       <= fbs_dwe_d;
      qos_q           <= qos_d;
      tb_q            <= tb_d;
      scls0_q         <= scls0_d;
      scls1_q         <= scls1_d;
      ci_set_q        <= ci_set_d;
      sact_set_q      <= sact_set_d;
      fbs_dec_pulse_q <= dec_set;
    end
  end

  // port_reset follows the restore cycle, when the reset values are already in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_reset_q <= 1'b0;
    else port_reset_q <= hr_restore_i;
  end

  // ---------------------------------------------------------------------------------------
  // Read values and the registered read word
  // ---------------------------------------------------------------------------------------
  always_comb begin
    is_rd = is_q;
    is_rd[FA_PXIS_UFS] = serr_q[FA_SERR_DIAG_F];
    is_rd[FA_PXIS_PCS] = serr_q[FA_SERR_DIAG_X];
    is_rd[FA_PXIS_PRCS] = serr_q[FA_SERR_DIAG_N];

    cmd_rd = '0;
    cmd_rd[FA_PXCMD_ST] = st_q;
    cmd_rd[FA_PXCMD_SUD] = sud;
    cmd_rd[FA_PXCMD_POD] = 1'b1;
    cmd_rd[FA_PXCMD_CLO] = clo_q;
    cmd_rd[FA_PXCMD_FRE] = fre_q;
    cmd_rd[FA_PXCMD_CCS_LSB+:5] = hw_q.cmd_ccs;
    cmd_rd[FA_PXCMD_FR] = hw_q.cmd_fr;
    cmd_rd[FA_PXCMD_CR] = hw_q.cmd_cr;
    cmd_rd[FA_PXCMD_CPS] = hw_q.cmd_cps;
    cmd_rd[FA_PXCMD_FBSCP] = CAP_FBSS;
    cmd_rd[FA_PXCMD_ATAPI] = atapi_q;
    cmd_rd[FA_PXCMD_DLAE] = dlae_q;

    fbs_rd = '0;
    fbs_rd[FA_FBS_EN] = fbs_en_q;
    fbs_rd[FA_FBS_DEC] = fbs_dec_q;
    fbs_rd[FA_FBS_SDE] = fbs_sde_q;
    fbs_rd[FA_FBS_DEV_LSB+:4] = fbs_dev_q;
    fbs_rd[FA_FBS_ADO_LSB+:4] = FBS_ADO;
    fbs_rd[FA_FBS_DWE_LSB+:4] = fbs_dwe_q;
  end

  always_comb begin
    unique case (word_i)
      W_CLB:   rword = clb_q;
      W_CLBU:  rword = clbu_q;
      W_FB:    rword = fb_q;
      W_FBU:   rword = fbu_q;
      W_IS:    rword = is_rd;
      W_IE:    rword = ie_q;
      W_CMD:   rword = cmd_rd;
      W_TFD:   rword = {16'h0000, tfd_q};
      W_SIG:   rword = sig_q;
      W_SSTS:  rword = {20'h00000, hw_q.ssts_ipm, hw_q.ssts_spd, hw_q.ssts_det};
      W_SCTL:  rword = {20'h00000, sctl_q};
      W_SERR:  rword = serr_q;
      W_SACT:  rword = sact_q;
      W_CI:    rword = ci_q;
      W_SNTF:  rword = {16'h0000, sntf_q};
      W_FBS:   rword = fbs_rd;
      W_QOS:   rword = qos_q;
      W_TB:    rword = tb_q;
      W_SCLS0: rword = scls0_q;
      W_SCLS1: rword = scls1_q;
      default: rword = '0;
    endcase
  end

  // Datapath register: loaded on every read so that unselected banks output 0.
  always_ff @(posedge clk) begin
    if (rd_en_i) rdata_q <= sel_i ? rword : '0;
  end
  assign rdata_o = rdata_q;

  // ---------------------------------------------------------------------------------------
  // Interrupt, HR and coalescing outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    pend = |(is_rd & ie_q & ~(ccc_on_i ? COAL_MASK : '0));
    stopped_o = !hw_q.cmd_cr && !hw_q.cmd_fr;
    // A command completes when hardware clears its PxCI bit (non-queued: PxSACT bit 0) or
    // its PxSACT bit; clears while ST = 0 belong to the stop sequence.
    cpl_o = st_q ? (((hw_q.ci_clr & ci_q & ~sact_q) | (hw_q.sact_clr & sact_q)) & SLOT_MASK) : '0;
  end
  assign pend_o = pend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= ghc_ie_i && pend && !hr_restore_i;
  end
  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------------------
  // reg2hw: every field from a flop
  // ---------------------------------------------------------------------------------------
  always_comb begin
    reg2hw_o                = '0;
    reg2hw_o.clb            = {clbu_q, clb_q};
    reg2hw_o.fb             = {fbu_q, fb_q};
    reg2hw_o.st             = st_q;
    reg2hw_o.fre            = fre_q;
    reg2hw_o.sud            = sud;
    reg2hw_o.pod            = 1'b1;
    reg2hw_o.clo            = clo_q;
    reg2hw_o.ci_set         = ci_set_q;
    reg2hw_o.sact_set       = sact_set_q;
    reg2hw_o.sctl_det       = sctl_q[FA_SCTL_DET_LSB+:4];
    reg2hw_o.sctl_spd       = sctl_q[FA_SCTL_SPD_LSB+:4];
    reg2hw_o.sctl_ipm       = sctl_q[FA_SCTL_IPM_LSB+:4];
    reg2hw_o.fbs_en         = fbs_en_q;
    reg2hw_o.fbs_dec        = fbs_dec_pulse_q;
    // DEC clears the error of the device that has it (AHCI): report DWE.
    reg2hw_o.fbs_dev        = fbs_dwe_q;
    reg2hw_o.qos.weight     = qos_q[FA_QOS_WEIGHT_LSB+:8];
    reg2hw_o.qos.axqos      = qos_q[FA_QOS_AXQOS_LSB+:4];
    reg2hw_o.qos.urgent     = qos_q[FA_QOS_URG];
    reg2hw_o.qos.tb_en      = qos_q[FA_QOS_TBE];
    reg2hw_o.qos.rd_cap     = qos_q[FA_QOS_RDCAP_LSB+:5];
    reg2hw_o.qos.wr_cap     = qos_q[FA_QOS_WRCAP_LSB+:5];
    reg2hw_o.qos.age_thresh = qos_q[FA_QOS_AGE_LSB+:6];
    reg2hw_o.qos.tb_rate    = tb_q[FA_TB_RATE_LSB+:16];
    reg2hw_o.qos.tb_depth   = tb_q[FA_TB_DEPTH_LSB+:16];
    for (int unsigned s = 0; s < 16; s++) begin
      reg2hw_o.slot_class[s]    = scls0_q[2*s+:2];
      reg2hw_o.slot_class[s+16] = scls1_q[2*s+:2];
    end
    reg2hw_o.port_reset = port_reset_q;
  end

`ifndef SYNTHESIS
  // Issue strobes only for implemented slots and only while ST = 1.
  a_ci_set_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (ci_set_q & ~SLOT_MASK) == '0);
  a_sact_set_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (sact_set_q & ~SLOT_MASK) == '0);
  a_ci_set_st :
  assert property (@(posedge clk) disable iff (!rst_n) (ci_set_q != '0) |-> $past(st_q));
  // An issue strobe marks bits that read 1 in the same cycle.
  a_ci_set_shown :
  assert property (@(posedge clk) disable iff (!rst_n) (ci_set_q & ~ci_q) == '0);
  a_sact_set_shown :
  assert property (@(posedge clk) disable iff (!rst_n) (sact_set_q & ~sact_q) == '0);
  // PxCI and PxSACT never hold bits at or above the slot count.
  a_ci_range :
  assert property (@(posedge clk) disable iff (!rst_n) (ci_q & ~SLOT_MASK) == '0);
  a_sact_range :
  assert property (@(posedge clk) disable iff (!rst_n) (sact_q & ~SLOT_MASK) == '0);
  // DEC is only accepted with EN and SDE; EN stays 0 without FBS.
  a_dec_cond :
  assert property (@(posedge clk) disable iff (!rst_n) fbs_dec_pulse_q |-> $past(
      fbs_en_q && fbs_sde_q
  ));
  a_fbs_en_built :
  assert property (@(posedge clk) disable iff (!rst_n) !CAP_FBSS |-> !fbs_en_q);
  // ST is 0 while a GHC.HR sequence has started.
  a_hr_st :
  assert property (@(posedge clk) disable iff (!rst_n) $past(hr_start_i) |-> !st_q && !fre_q);
`endif

endmodule
