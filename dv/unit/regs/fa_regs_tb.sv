// Register unit testbench: fa_regs alone, with the AXI4-Lite driver on its register port, the
// hardware inputs (port_i, glb_i) driven directly by the tests, and the register reference
// model (fa_reg_model) run in lockstep, one model cycle per core clock edge.
//
// Cycle checker: the specification fixes the unit's timing (doc/regs.rst, access pipeline):
// a write accepted at edge H is dropped at H + 1 while GHC.HR is in progress and applies at
// H + 2; a read accepted at H returns the register contents of the cycle that ends at H + 2;
// hardware updates at port_i are registered and apply one edge later. The checker feeds the
// model accordingly and compares, in every cycle, irq_o, irq_port_o, glb_o and every port_o
// field with the model, and every read with the model's snapshot. GHC.HR: the restore edge
// is taken from glb_o.hr falling; the checker checks that it came at least 16 cycles after
// the HR write, in a cycle where every port was stopped and the AXI manager idle (registered
// inputs), not later than 2 cycles after that condition held for good, and that every port
// got exactly one port_reset pulse 1 or 2 cycles after it.
//
// Plusargs: +test=<name>[.<variant>] (tests below), +seed=N, +watchdog=N (core cycles).
// The last line is "PASS <+test value>" or "FAIL <+test value>: <reason>".
`timescale 1ns / 1ps
`include "fa_axi_typedef.svh"

module fa_regs_tb
  import fa_pkg::*;
  import fa_regs_tb_pkg::*;
#(
    parameter int unsigned CFG_SEL = 0  // 0 storage-server, 1 boot-drive
);

  localparam fa_cfg_t CFG = (CFG_SEL == 0) ? FA_CFG_STORAGE_SERVER : FA_CFG_BOOT_DRIVE;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NS = CFG.num_slots;
  localparam int unsigned LAW = CFG.axil_addr_w;
  localparam int unsigned MAXP = fa_reg_model::MAXP;
  localparam int unsigned HR_MIN_CYCLES = 16;
  localparam int unsigned HR_LATE_CYCLES = 2;
  localparam longint unsigned WATCHDOG_DEFAULT = 400_000;

  // Behavioural testbench: processes update their own state in program order.
  /* verilator lint_off BLKSEQ */

  `FA_AXIL_TYPEDEF(tb_axil, LAW)

  // ---------------------------------------------------------------------------------------
  // Clock and reset (the reset falls after time 0, before the first clock edge)
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------
  tb_axil_req_t    axil_req;
  tb_axil_rsp_t    axil_rsp;
  fa_glb_reg2hw_t  glb_o;
  fa_glb_hw2reg_t  glb_i;
  fa_port_reg2hw_t port_o   [NP];
  fa_port_hw2reg_t port_i   [NP];
  logic            irq;
  logic            irq_port [NP];

  fa_regs #(
      .CFG       (CFG),
      .axil_req_t(tb_axil_req_t),
      .axil_rsp_t(tb_axil_rsp_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .axil_req_i(axil_req),
      .axil_rsp_o(axil_rsp),
      .glb_o     (glb_o),
      .glb_i     (glb_i),
      .port_o    (port_o),
      .port_i    (port_i),
      .irq_o     (irq),
      .irq_port_o(irq_port),
      .cap_sss_i (1'b0)
  );

  // ---------------------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------------------
  logic [LAW-1:0] awaddr;
  logic [    2:0] awprot;
  logic           awvalid;
  logic [   31:0] wdata;
  logic [    3:0] wstrb;
  logic           wvalid;
  logic           bready;
  logic [LAW-1:0] araddr;
  logic [    2:0] arprot;
  logic           arvalid;
  logic           rready;

  assign axil_req.aw.addr  = awaddr;
  assign axil_req.aw.prot  = awprot;
  assign axil_req.aw_valid = awvalid;
  assign axil_req.w.data   = wdata;
  assign axil_req.w.strb   = wstrb;
  assign axil_req.w_valid  = wvalid;
  assign axil_req.b_ready  = bready;
  assign axil_req.ar.addr  = araddr;
  assign axil_req.ar.prot  = arprot;
  assign axil_req.ar_valid = arvalid;
  assign axil_req.r_ready  = rready;

  fa_axil_driver #(
      .ADDR_W(LAW)
  ) u_axil (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_awaddr (awaddr),
      .m_awprot (awprot),
      .m_awvalid(awvalid),
      .m_awready(axil_rsp.aw_ready),
      .m_wdata  (wdata),
      .m_wstrb  (wstrb),
      .m_wvalid (wvalid),
      .m_wready (axil_rsp.w_ready),
      .m_bresp  (axil_rsp.b_resp),
      .m_bvalid (axil_rsp.b_valid),
      .m_bready (bready),
      .m_araddr (araddr),
      .m_arprot (arprot),
      .m_arvalid(arvalid),
      .m_arready(axil_rsp.ar_ready),
      .m_rdata  (axil_rsp.r.data),
      .m_rresp  (axil_rsp.r.resp),
      .m_rvalid (axil_rsp.r_valid),
      .m_rready (rready)
  );

  // ---------------------------------------------------------------------------------------
  // Test name, seed, result, watchdog
  // ---------------------------------------------------------------------------------------
  string                  test_name = "";
  int unsigned            seed = 1;
  bit                     done = 1'b0;
  longint unsigned        wd_limit = WATCHDOG_DEFAULT;
  longint unsigned        cyc = 0;
  int unsigned            n_errors = 0;
  longint unsigned        n_checks = 0;
  bit              [31:0] rng_state = 32'h1;
  bit                     dbg = 1'b0;
  longint unsigned        dbg_until = 0;
  longint unsigned        dbg_from = 0;

  initial begin
    longint unsigned n;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", n)) wd_limit = n;
    if ($value$plusargs("dbg=%d", n)) begin
      dbg = 1'b1;
      dbg_until = n;
      if (!$value$plusargs("dbg_from=%d", dbg_from)) dbg_from = 0;
    end
    rng_state = (seed == 0) ? 32'h2545_f491 : (seed ^ 32'h9e37_79b9);
    $display("[tb] fa_regs unit, %s configuration: %0d ports, %0d slots; test %s seed %0d",
             (CFG_SEL == 0) ? "storage-server" : "boot-drive", NP, NS, test_name, seed);
  end

  function automatic void tb_finish(string why);
    if (done) return;
    done = 1'b1;
    if (why == "" && n_errors == 0) $display("PASS %s", test_name);
    else if (why == "") $display("FAIL %s: %0d mismatches (first above)", test_name, n_errors);
    else $display("FAIL %s: %s", test_name, why);
    $finish;
  endfunction

  function automatic void error(string msg);
    n_errors++;
    $display("[tb] cycle %0d: MISMATCH: %s", cyc, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    n_checks++;
    if (!ok) error(msg);
  endfunction

  always @(posedge clk) begin
    if (!done && cyc >= wd_limit) tb_finish($sformatf("watchdog: %0d core cycles", wd_limit));
  end

  // xorshift32, seeded by +seed.
  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Hardware side stimulus: levels persist, pulses last one cycle
  // ---------------------------------------------------------------------------------------
  fa_port_hw2reg_t hw_level [NP];
  logic            axi_idle;

  assign glb_i.axi_idle = axi_idle;

  function automatic fa_port_hw2reg_t with_levels(int unsigned p, fa_port_hw2reg_t v);
    fa_port_hw2reg_t r;
    r = v;
    r.ssts_det = hw_level[p].ssts_det;
    r.ssts_spd = hw_level[p].ssts_spd;
    r.ssts_ipm = hw_level[p].ssts_ipm;
    r.cmd_cr = hw_level[p].cmd_cr;
    r.cmd_fr = hw_level[p].cmd_fr;
    r.cmd_ccs = hw_level[p].cmd_ccs;
    r.cmd_cps = hw_level[p].cmd_cps;
    return r;
  endfunction

  initial begin
    for (int p = 0; p < NP; p++) begin
      hw_level[p] = '0;
      port_i[p]   = '0;
    end
    axi_idle = 1'b1;
  end

  // Sets the level fields of port p from the next edge on (called after a clock edge).
  task automatic hw_set_levels(int unsigned p, bit cr, bit fr, bit [4:0] ccs, bit cps,
                               bit [3:0] det, bit [3:0] spd, bit [3:0] ipm);
    hw_level[p].cmd_cr   = cr;
    hw_level[p].cmd_fr   = fr;
    hw_level[p].cmd_ccs  = ccs;
    hw_level[p].cmd_cps  = cps;
    hw_level[p].ssts_det = det;
    hw_level[p].ssts_spd = spd;
    hw_level[p].ssts_ipm = ipm;
    port_i[p] <= with_levels(p, '0);
  endtask

  task automatic hw_set_cr_fr(int unsigned p, bit cr, bit fr);
    hw_set_levels(p, cr, fr, hw_level[p].cmd_ccs, hw_level[p].cmd_cps, hw_level[p].ssts_det,
                  hw_level[p].ssts_spd, hw_level[p].ssts_ipm);
  endtask

  // Drives the pulse fields of v on port p for one cycle (from the next edge), then waits
  // for that edge to have sampled them.
  task automatic hw_pulse(int unsigned p, fa_port_hw2reg_t v);
    port_i[p] <= with_levels(p, v);
    @(posedge clk);
    port_i[p] <= with_levels(p, '0);
  endtask

  function automatic fa_port_hw2reg_t hw_none();
    fa_port_hw2reg_t v;
    v = '0;
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Software side
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned paddr(int unsigned p, int unsigned ofs);
    return int'(FA_PORT_BASE) + p * FA_PORT_STRIDE + ofs;
  endfunction

  task automatic wr(int unsigned a, bit [31:0] d, bit [3:0] s = 4'hF);
    u_axil.write(LAW'(a), d, s);
  endtask

  task automatic pwr(int unsigned p, int unsigned ofs, bit [31:0] d, bit [3:0] s = 4'hF);
    wr(paddr(p, ofs), d, s);
  endtask

  // A read; the checker compares it with the model. Returns the value read.
  task automatic rd(int unsigned a, output bit [31:0] d);
    logic [31:0] v;
    u_axil.read(LAW'(a), v);
    d = v;
  endtask

  // A read compared also with a value the test states (independent of the model).
  task automatic rd_expect(int unsigned a, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] v;
    rd(a, v);
    check(((v ^ exp) & mask) == 0, $sformatf(
          "%s (0x%03h): read %08h, expected %08h mask %08h", what, a, v, exp, mask));
  endtask

  task automatic prd_expect(int unsigned p, int unsigned ofs, bit [31:0] exp, bit [31:0] mask,
                            string what);
    rd_expect(paddr(p, ofs), exp, mask, $sformatf("port %0d %s", p, what));
  endtask

  task automatic idle(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Lockstep model and cycle checker
  // ---------------------------------------------------------------------------------------
  fa_reg_model model;

  typedef struct {
    int unsigned     addr;
    bit [31:0]       data;
    bit [3:0]        strb;
    longint unsigned hs;
    bit              drop;
    bit              applied;
  } wr_txn_t;

  typedef struct {
    int unsigned     addr;
    longint unsigned hs;
    bit [31:0]       snap;
    bit              have;
  } rd_txn_t;

  wr_txn_t wr_q[$];
  rd_txn_t rd_q[$];
  bit model_ready = 1'b0;
  bit hr_q = 1'b0;  // glb_o.hr sampled at the previous edge
  bit cond_hist[4];  // stopped-and-idle condition sampled at past edges
  longint unsigned hr_apply_cyc = 0;
  longint unsigned hr_restore_cyc = 0;
  longint unsigned cond_since = 0;  // first edge of the current run of the condition
  int unsigned hr_restores = 0;
  int unsigned port_reset_cnt[NP];
  bit reset_window = 1'b0;
  int unsigned last_hr_starts = 0;
  bit hr_stall_reported = 1'b0;
  longint unsigned last_wr_hs = 0;  // edge of the last write handshake
  longint unsigned last_pulse[NP];  // edge that sampled the last hardware pulse of a port
  bit [31:0] ci_set_seen[NP];  // OR of port_o.ci_set since the test cleared it
  bit [31:0] sact_set_seen[NP];

  // Coverage counters of the collision cases (same edge, same register).
  int unsigned cov_is_same = 0;  // PxIS: hardware set and software clear of one bit
  int unsigned cov_is_other = 0;  // PxIS: hardware set of one bit, software clear of another
  int unsigned cov_serr_same = 0;
  int unsigned cov_serr_other = 0;
  int unsigned cov_ci_same = 0;  // PxCI: hardware clear and software set of one bit
  int unsigned cov_ci_other = 0;  // PxCI: hardware clear of one bit, software set of another
  int unsigned cov_sact_same = 0;
  int unsigned cov_sact_other = 0;
  int unsigned cov_zero_write = 0;  // software write of 0 over a hardware update
  int unsigned cov_clo = 0;  // PxCMD.CLO software set and hardware clear
  int unsigned cov_sntf = 0;
  int unsigned cov_is_glb = 0;  // IS: software clear while the port is pending

  function automatic fa_reg_model::hw_t to_model(fa_port_hw2reg_t v);
    fa_reg_model::hw_t h;
    h.ci_clr = v.ci_clr;
    h.sact_clr = v.sact_clr;
    h.is_set = v.is_set;
    h.serr_set = v.serr_set;
    h.tfd_we = v.tfd_we;
    h.tfd_sts = v.tfd_sts;
    h.tfd_err = v.tfd_err;
    h.sig_we = v.sig_we;
    h.sig = v.sig;
    h.sntf_set = v.sntf_set;
    h.ssts_det = v.ssts_det;
    h.ssts_spd = v.ssts_spd;
    h.ssts_ipm = v.ssts_ipm;
    h.cmd_cr = v.cmd_cr;
    h.cmd_fr = v.cmd_fr;
    h.cmd_ccs = v.cmd_ccs;
    h.cmd_cps = v.cmd_cps;
    h.cmd_clo_clr = v.cmd_clo_clr;
    h.fbs_sde_set = v.fbs_sde_set;
    h.fbs_dwe = v.fbs_dwe;
    h.fbs_dec_clr = v.fbs_dec_clr;
    return h;
  endfunction

  function automatic void cmp(string what, longint unsigned exp, longint unsigned act);
    n_checks++;
    if (exp != act) error($sformatf("%s: expected %0h, got %0h", what, exp, act));
  endfunction

  // DUT outputs of the cycle that ends at this edge against the model state.
  function automatic void check_outputs(bit skip_irq_port);
    cmp("irq_o", model.irq(), irq);
    cmp("glb_o.ie", model.ghc_ie, glb_o.ie);
    cmp("glb_o.hr", model.hr, glb_o.hr);
    cmp("glb_o.axcache", model.axi_attr[3:0], glb_o.axcache);
    cmp("glb_o.axprot", model.axi_attr[6:4], glb_o.axprot);
    cmp("glb_o.qos_tick", model.qos_tick, glb_o.qos_tick);
    cmp("glb_o.urg_rd_ids", model.urg_ids[4:0], glb_o.urg_rd_ids);
    cmp("glb_o.urg_wr_ids", model.urg_ids[12:8], glb_o.urg_wr_ids);
    for (int p = 0; p < NP; p++) begin
      string n;
      bit [31:0] q;
      bit [31:0] t;
      n = $sformatf("port_o[%0d].", p);
      if (!skip_irq_port) cmp($sformatf("irq_port_o[%0d]", p), model.irq_port(p), irq_port[p]);
      cmp({n, "clb"}, model.clb64(p), port_o[p].clb);
      cmp({n, "fb"}, model.fb64(p), port_o[p].fb);
      cmp({n, "st"}, model.prt[p].st, port_o[p].st);
      cmp({n, "fre"}, model.prt[p].fre, port_o[p].fre);
      cmp({n, "sud"}, 1, port_o[p].sud);
      cmp({n, "pod"}, 1, port_o[p].pod);
      cmp({n, "clo"}, model.prt[p].clo, port_o[p].clo);
      cmp({n, "ci_set"}, model.ci_set_q[p], port_o[p].ci_set);
      cmp({n, "sact_set"}, model.sact_set_q[p], port_o[p].sact_set);
      cmp({n, "sctl_det"}, model.prt[p].sctl[3:0], port_o[p].sctl_det);
      cmp({n, "sctl_spd"}, model.prt[p].sctl[7:4], port_o[p].sctl_spd);
      cmp({n, "sctl_ipm"}, model.prt[p].sctl[11:8], port_o[p].sctl_ipm);
      cmp({n, "fbs_en"}, 0, port_o[p].fbs_en);
      cmp({n, "fbs_dec"}, model.fbs_dec_q[p], port_o[p].fbs_dec);
      q = model.read_port(p, fa_reg_model::P_QOS);
      t = model.read_port(p, fa_reg_model::P_TB);
      cmp({n, "qos.weight"}, q[7:0], port_o[p].qos.weight);
      cmp({n, "qos.axqos"}, q[11:8], port_o[p].qos.axqos);
      cmp({n, "qos.urgent"}, q[12], port_o[p].qos.urgent);
      cmp({n, "qos.tb_en"}, q[13], port_o[p].qos.tb_en);
      cmp({n, "qos.rd_cap"}, q[20:16], port_o[p].qos.rd_cap);
      cmp({n, "qos.wr_cap"}, q[25:21], port_o[p].qos.wr_cap);
      cmp({n, "qos.age_thresh"}, q[31:26], port_o[p].qos.age_thresh);
      cmp({n, "qos.tb_rate"}, t[15:0], port_o[p].qos.tb_rate);
      cmp({n, "qos.tb_depth"}, t[31:16], port_o[p].qos.tb_depth);
      for (int s = 0; s < NS; s++) begin
        cmp($sformatf("%sslot_class[%0d]", n, s), model.slot_class(p, s), port_o[p].slot_class[s]);
      end
    end
  endfunction

  // Collision coverage of the write applied at this edge (model state before the edge).
  function automatic void count_collisions(int unsigned addr, bit [31:0] data, bit [3:0] strb);
    int port;
    int unsigned ofs;
    bit [31:0] w1;
    bit [31:0] w0;
    fa_reg_model::hw_t h;
    model.decode(addr, port, ofs);
    w1 = data & fa_reg_model::strb_mask(strb);
    w0 = ~w1;
    if (port == -1 && ofs == fa_reg_model::G_IS) begin
      for (int p = 0; p < NP; p++) if (w1[p] && model.pend(p)) cov_is_glb++;
    end
    if (port < 0) return;
    h = model.hw_q[port];
    case (ofs)
      fa_reg_model::P_IS: begin
        if ((h.is_set & w1 & fa_reg_model::PXIS_W1C) != 0) cov_is_same++;
        if ((h.is_set & fa_reg_model::PXIS_W1C) != 0 && (w1 & ~h.is_set & 32'h7D80_002F) != 0) begin
          cov_is_other++;
        end
        if ((h.is_set & w0 & fa_reg_model::PXIS_W1C) != 0) cov_zero_write++;
      end
      fa_reg_model::P_SERR: begin
        if ((h.serr_set & w1 & fa_reg_model::SERR_IMPL) != 0) cov_serr_same++;
        if ((h.serr_set & fa_reg_model::SERR_IMPL) != 0 &&
            (w1 & ~h.serr_set & fa_reg_model::SERR_IMPL) != 0) begin
          cov_serr_other++;
        end
        if ((h.serr_set & w0 & fa_reg_model::SERR_IMPL) != 0) cov_zero_write++;
      end
      fa_reg_model::P_CI: begin
        if (model.prt[port].st) begin
          if ((h.ci_clr & w1 & model.prt[port].ci) != 0) cov_ci_same++;
          if ((h.ci_clr & model.prt[port].ci & ~w1) != 0 && (w1 & model.slot_mask) != 0) begin
            cov_ci_other++;
          end
        end
      end
      fa_reg_model::P_SACT: begin
        if (model.prt[port].st) begin
          if ((h.sact_clr & w1 & model.prt[port].sact) != 0) cov_sact_same++;
          if ((h.sact_clr & model.prt[port].sact & ~w1) != 0 && (w1 & model.slot_mask) != 0) begin
            cov_sact_other++;
          end
        end
      end
      fa_reg_model::P_CMD: if (w1[3] && h.cmd_clo_clr) cov_clo++;
      fa_reg_model::P_SNTF: if ((h.sntf_set & w1[15:0]) != 0) cov_sntf++;
      default: ;
    endcase
  endfunction

  function automatic bit has_pulse(fa_port_hw2reg_t v);
    return (v.ci_clr | v.sact_clr | v.is_set | v.serr_set | 32'(v.sntf_set)) != 0 ||
        v.tfd_we || v.sig_we || v.cmd_clo_clr || v.fbs_sde_set || v.fbs_dec_clr;
  endfunction

  function automatic bit stopped_and_idle();
    for (int p = 0; p < NP; p++) begin
      if (port_i[p].cmd_cr || port_i[p].cmd_fr) return 1'b0;
    end
    return glb_i.axi_idle;
  endfunction

  always @(posedge clk) begin
    fa_reg_model::hw_t hin[MAXP];
    bit wr_now;
    int unsigned wr_addr;
    bit [31:0] wr_data;
    bit [3:0] wr_strb;
    bit skip_irq_port;
    bit cond_now;
    cyc++;
    if (dbg && cyc >= dbg_from && cyc < dbg_until && model_ready) begin
      $display("[dbg] %0d rst %0b aw %0b/%0b w %0b/%0b b %0b/%0b ar %0b/%0b r %0b/%0b", cyc, rst_n,
               axil_req.aw_valid, axil_rsp.aw_ready, axil_req.w_valid, axil_rsp.w_ready,
               axil_rsp.b_valid, axil_req.b_ready, axil_req.ar_valid, axil_rsp.ar_ready,
               axil_rsp.r_valid, axil_req.r_ready);
      $display("[dbg]    irq %0b/%0b IS %03h ccc count %0d pipe %0d %0d %0d %0d evt %0b ctl %08h",
               irq, model.irq_q, model.is_q, model.ccc_count, model.ccc_pipe[0], model.ccc_pipe[1],
               model.ccc_pipe[2], model.ccc_pipe[3], model.ccc_evt_q, model.ccc_ctl);
    end
    if (!rst_n || !model_ready) begin
      if (model_ready) model.reset();
      wr_q.delete();
      rd_q.delete();
      hr_q = 1'b0;
      foreach (cond_hist[i]) cond_hist[i] = 1'b0;
    end else begin
      skip_irq_port = 1'b0;
      // GHC.HR restore at the previous edge: glb_o.hr fell.
      if (hr_q && !glb_o.hr && model.hr) begin
        longint unsigned r;
        r = cyc - 1;
        hr_restores++;
        hr_restore_cyc = r;
        check(r >= hr_apply_cyc + HR_MIN_CYCLES, $sformatf(
              "GHC.HR restored at cycle %0d, %0d cycles after the HR write (min %0d)",
              r,
              r - hr_apply_cyc,
              HR_MIN_CYCLES
              ));
        // Condition registered in cycle r: sampled at edge r - 1.
        check(cond_hist[1], "GHC.HR restored while a port was running or the AXI manager busy");
        model.registers_to_reset();
        model.irq_q   = 1'b0;
        skip_irq_port = 1'b1;
        for (int p = 0; p < NP; p++) port_reset_cnt[p] = 0;
        reset_window = 1'b1;
      end
      // HR must complete once the condition has held long enough.
      // (The earliest restore edge is the later of the HR write + 16 and the first cycle of
      // the current run of the registered condition.)
      if (model.hr && cond_hist[0] && !hr_stall_reported) begin
        longint unsigned k;
        k = hr_apply_cyc + HR_MIN_CYCLES;
        if (cond_since + 1 > k) k = cond_since + 1;
        if (cyc > k + HR_LATE_CYCLES + 1) begin
          error("GHC.HR not restored although every port is stopped and the AXI manager idle");
          hr_stall_reported = 1'b1;
        end
      end
      // port_reset pulses: one per port, 1 or 2 cycles after the restore edge.
      for (int p = 0; p < NP; p++) begin
        if (port_o[p].port_reset) begin
          if (!reset_window || cyc > hr_restore_cyc + 2 || cyc < hr_restore_cyc + 1) begin
            error($sformatf("port %0d: port_reset pulse outside the HR restore", p));
          end
          port_reset_cnt[p]++;
        end
      end
      if (reset_window && cyc == hr_restore_cyc + 3) begin
        reset_window = 1'b0;
        for (int p = 0; p < NP; p++) begin
          check(port_reset_cnt[p] == 1, $sformatf(
                "port %0d: %0d port_reset pulses after GHC.HR", p, port_reset_cnt[p]));
        end
      end

      check_outputs(skip_irq_port);

      // Responses.
      if (axil_rsp.r_valid && axil_req.r_ready) begin
        if (rd_q.size() == 0) begin
          error("read response without a read");
        end else begin
          rd_txn_t t;
          t = rd_q.pop_front();
          check(t.have, "read response before the read sampled the registers");
          check(axil_rsp.r.data == t.snap, $sformatf(
                "read %s (0x%03h): got %08h, model %08h",
                model.reg_name(
                    t.addr
                ),
                t.addr,
                axil_rsp.r.data,
                t.snap
                ));
          check(axil_rsp.r.resp == 2'b00, "read response not OKAY");
        end
      end
      if (axil_rsp.b_valid) begin
        check(wr_q.size() != 0, "write response without a write");
        if (wr_q.size() != 0) begin
          check(wr_q[0].applied, "write response offered before the write took effect");
          check(axil_rsp.b_resp == 2'b00, "write response not OKAY");
          if (axil_req.b_ready) void'(wr_q.pop_front());
        end
      end

      // Write pipeline: decode (dropped during HR), then access.
      wr_now  = 1'b0;
      wr_addr = 0;
      wr_data = '0;
      wr_strb = '0;
      foreach (wr_q[i]) begin
        if (wr_q[i].hs + 1 == cyc) wr_q[i].drop = model.hr;
        if (wr_q[i].hs + 2 == cyc) begin
          wr_q[i].applied = 1'b1;
          if (!wr_q[i].drop) begin
            wr_now  = 1'b1;
            wr_addr = wr_q[i].addr;
            wr_data = wr_q[i].data;
            wr_strb = wr_q[i].strb;
          end
        end
      end
      foreach (rd_q[i]) begin
        if (rd_q[i].hs + 2 == cyc) begin
          rd_q[i].snap = model.read(rd_q[i].addr);
          rd_q[i].have = 1'b1;
        end
      end

      // New transactions accepted at this edge.
      if (axil_req.aw_valid && axil_rsp.aw_ready && axil_req.w_valid && axil_rsp.w_ready) begin
        wr_txn_t t;
        t.addr = int'(axil_req.aw.addr);
        t.data = axil_req.w.data;
        t.strb = axil_req.w.strb;
        t.hs = cyc;
        t.drop = 1'b0;
        t.applied = 1'b0;
        wr_q.push_back(t);
        last_wr_hs = cyc;
      end else if ((axil_req.aw_valid && axil_rsp.aw_ready) ||
                   (axil_req.w_valid && axil_rsp.w_ready)) begin
        error("AW and W accepted in different cycles");
      end
      if (axil_req.ar_valid && axil_rsp.ar_ready) begin
        rd_txn_t t;
        t.addr = int'(axil_req.ar.addr);
        t.hs   = cyc;
        t.snap = '0;
        t.have = 1'b0;
        rd_q.push_back(t);
      end

      // Model edge.
      if (wr_now) count_collisions(wr_addr, wr_data, wr_strb);
      for (int p = 0; p < MAXP; p++) begin
        hin[p] = (p < NP) ? to_model(port_i[p]) : fa_reg_model::hw_zero();
      end
      model.cycle(wr_now, wr_addr, wr_data, wr_strb, hin);
      if (model.hr_starts != last_hr_starts) begin
        last_hr_starts = model.hr_starts;
        hr_apply_cyc = cyc;
        hr_stall_reported = 1'b0;
      end
      for (int p = 0; p < NP; p++) begin
        if (has_pulse(port_i[p])) last_pulse[p] = cyc;
        ci_set_seen[p] |= port_o[p].ci_set;
        sact_set_seen[p] |= port_o[p].sact_set;
      end
      hr_q = glb_o.hr;
      cond_now = stopped_and_idle();
      if (cond_now && !cond_hist[0]) cond_since = cyc;
      for (int i = 3; i > 0; i--) cond_hist[i] = cond_hist[i-1];
      cond_hist[0] = cond_now;
    end
  end

  // Waits until no transaction is in flight and the checker has seen every response.
  task automatic quiesce();
    idle(2);
    while (wr_q.size() != 0 || rd_q.size() != 0) @(posedge clk);
    idle(2);
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "fa_regs_test_reset.svh"
  `include "fa_regs_test_access.svh"
  `include "fa_regs_test_collision.svh"
  `include "fa_regs_test_hr.svh"
  `include "fa_regs_test_irq.svh"
  `include "fa_regs_test_ccc.svh"
  `include "fa_regs_test_random.svh"
  `include "fa_regs_test_urg.svh"
  `include "fa_regs_test_ccc_tmr.svh"

  function automatic string base_of(string s);
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ".") return s.substr(0, i - 1);
    end
    return s;
  endfunction

  initial begin
    string base;
    model = new(
        NP,
        NS,
        CFG.num_ctx,
        CFG.axi_data_w,
        CFG.max_rd_out,
        CFG.max_wr_out,
        CFG.rx_fifo_bytes,
        CFG.tx_fifo_bytes,
        CFG.cycles_per_ms
    );
    model_ready = 1'b1;
    u_axil.set_seed(seed * 32'h0002_0005 + 11);
    // The reset falls at time 1, before the first clock edge; wait for its release.
    do @(posedge clk); while (!rst_n);
    idle(2);
    base = base_of(test_name);
    case (base)
      "reg_unit_reset": test_reset();
      "reg_unit_access": test_access();
      "reg_collision": test_collision();
      "reg_unit_hr": test_hr();
      "reg_unit_irq": test_irq();
      "reg_unit_ccc": test_ccc();
      "reg_unit_random": test_random();
      "reg_unit_urg": test_urg();
      "reg_unit_ccc_tmr": test_ccc_tmr();
      default: tb_finish("unknown test name");
    endcase
    quiesce();
    if (u_axil.err_count != 0) tb_finish("AXI-Lite driver errors");
    if (n_checks == 0) tb_finish("no checks made");
    $display("[tb] %0d checks, %0d mismatches, %0d cycles", n_checks, n_errors, cyc);
    tb_finish("");
  end

endmodule
