// Test dispatch of the top-level testbench, instantiated in fa_tb_top as u_tests.
//
// Every test is one file dv/tests/fa_test_<name>.svh, included below, that defines
// task test_<name>() and ends with the line `FA_TB_TEST(<name>). The macro adds an initial
// block that claims the run when the base of +test matches <name> and then runs
// tb_begin(), the test task and tb_end(). The base of +test is the part before the first '.';
// the rest names a variant (configuration, seed, knobs), so tests.list rows such as
// "dma_rw_random.s3" or "link_up.bd" run the same task and print their full name.
// An unknown base name fails at the first clock edge.
//
// Register tests plug in the same way: dv/tests/fa_test_reg_*.svh files, included through
// dv/tests/fa_test_reg_all.svh in every top-level build (their register model class
// dv/model/fa_reg_model.sv is part of fa_tb_model_pkg). They use the same software layer
// (fa_sw.svh: reg_rd/reg_wr, preg, fa_tb_top handles), tb_begin/tb_end and the watchdog.
//
// Common end of every test (tb_end): the AXI manager port has no open transaction (after a
// short drain); a final comparison of all watched memory, FIS regions and media; the drive,
// PHY, AXI-Lite driver, AXI monitor and scoreboard report no error; then PASS.
`define FA_TB_TEST(NAME) \
  initial if (tb_claim(`"NAME`")) begin \
    tb_begin(); \
    test_``NAME(); \
    tb_end(); \
  end

module fa_tb_tests
  import fa_pkg::*;
  import fa_drive_pkg::*;
  import fa_tb_model_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER
) (
    // Core clock and reset of the testbench
    input logic clk,
    input logic rst_n
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NS = CFG.num_slots;
  localparam int unsigned DWB = CFG.axi_data_w / 8;
  localparam int unsigned LAW = CFG.axil_addr_w;
  localparam bit IS_BOOT_DRIVE = (CFG.num_slots == FA_CFG_BOOT_DRIVE.num_slots) &&
      (CFG.axi_data_w == FA_CFG_BOOT_DRIVE.axi_data_w);

  fa_tb_model model;
  fa_tb_sb    sb;
  fa_tb_cov   cov;
  fa_tb_rng   rng;

  // ---------------------------------------------------------------------------------------
  // Claiming the run
  // ---------------------------------------------------------------------------------------
  int unsigned claims = 0;

  function automatic string base_of(string s);
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] == ".") return s.substr(0, i - 1);
    end
    return s;
  endfunction

  function automatic bit tb_claim(string name);
    string arg;
    if (!$value$plusargs("test=%s", arg)) arg = "";
    if (base_of(arg) != name) return 1'b0;
    claims++;
    return claims == 1;
  endfunction

  initial begin
    @(posedge clk);
    if (claims == 0) fa_tb_top.tb_fail("unknown test name");
    else if (claims > 1) fa_tb_top.tb_fail("test name claimed by more than one test file");
  end

  function automatic void fail(string why);
    fa_tb_top.tb_fail(why);
  endfunction

  // Testbench arithmetic zero-extends 32-bit counts and offsets into 64-bit addresses and
  // compares narrow fields as integers; register values are read whole and used in part.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Software layer
  // ---------------------------------------------------------------------------------------
  `include "fa_sw.svh"
  `include "fa_sw_ncq.svh"
  for (genvar gp = 0; gp < NP; gp++) begin : g_drv_link
    fa_tb_drv_link #(.PORT(gp)) u_drv_link (.clk(clk));
  end

  // ---------------------------------------------------------------------------------------
  // Common start and end
  // ---------------------------------------------------------------------------------------
  task automatic tb_begin();
    model = new(NP, NS);
    sb    = new();
    cov   = new();
    rng   = new(fa_tb_top.seed);
    fa_tb_top.u_mem.set_seed(fa_tb_top.seed * 32'h0001_0003 + 7);
    fa_tb_top.u_axil.set_seed(fa_tb_top.seed * 32'h0002_0005 + 11);
    while (!rst_n || !fa_tb_top.handles_ready) @(posedge clk);
  endtask

  task automatic tb_end();
    int unsigned waited;
    string why;
    waited = 0;
    while ((fa_tb_top.u_mem.u_mon.open_reads() != 0 || fa_tb_top.u_mem.u_mon.open_writes() != 0)
           && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!fa_tb_top.u_mem.u_mon.check_idle()) begin
      fail("AXI transactions still open at the end of the test");
      return;
    end
    sw_final_check();
    why = "";
    for (int p = 0; p < NP; p++) begin
      if (fa_tb_top.drv_errors[p] != 0 && why == "") begin
        why = $sformatf("drive model %0d reported %0d errors", p, fa_tb_top.drv_errors[p]);
      end
      if (fa_tb_top.phy_errors[p] != 0 && why == "") begin
        why = $sformatf("PHY model %0d reported %0d errors", p, fa_tb_top.phy_errors[p]);
      end
    end
    if (why == "" && fa_tb_top.u_axil.err_count != 0) why = "AXI-Lite driver errors";
    if (why == "" && fa_tb_top.u_mem.u_mon.err_count != 0) why = "AXI protocol errors";
    if (why == "" && !sb.ok()) why = sb.first_error;
    if (why != "") begin
      fail(why);
      return;
    end
    $display("[tb] %0d scoreboard checks, 0 mismatches, %0d core cycles", sb.n_checks,
             fa_tb_top.cyc);
    fa_tb_top.tb_pass();
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "fa_test_link_up.svh"
  `include "fa_test_identify.svh"
  `include "fa_test_dma_rw.svh"
  `include "fa_test_dma_rw_random.svh"
  `include "fa_test_all_ports.svh"
  `include "fa_test_pxci_latency.svh"
  `include "fa_test_sig_reset.svh"
  `include "fa_test_stop_idle.svh"
  `include "fa_test_stop_write.svh"
  `include "fa_test_stop_read.svh"
  `include "fa_test_dev_err.svh"
  `include "fa_test_errinj_all.svh"
  `include "fa_test_read_tput.svh"
  `include "fa_test_irq_latency.svh"
  `include "fa_test_sw_drv.svh"
  // QoS at the eight-port top
  `include "fa_test_qos_lib.svh"
  `include "fa_test_qos_share.svh"
  `include "fa_test_qos_urgent.svh"
  `include "fa_test_qos_bucket.svh"
  `include "fa_test_qos_deadlock.svh"
  `include "fa_test_qos_write_tput.svh"
  // native command queuing, PIO data out, ATAPI, unknown FIS
  `include "fa_test_ncq_rw.svh"
  `include "fa_test_ncq_depth.svh"
  `include "fa_test_ncq_sdb.svh"
  `include "fa_test_ncq_ofs.svh"
  `include "fa_test_ncq_err.svh"
  `include "fa_test_ncq_rerr.svh"
  `include "fa_test_ncq_coll.svh"
  `include "fa_test_ncq_random.svh"
  `include "fa_test_ncq_mixed.svh"
  `include "fa_test_ncq_sched.svh"
  `include "fa_test_pio_out.svh"
  `include "fa_test_atapi.svh"
  `include "fa_test_ufis.svh"
  `include "fa_test_ncq_tput.svh"
  // error recovery, OOB and coalescing rows
  `include "fa_test_err_comreset_busy.svh"
  `include "fa_test_err_coll_hold.svh"
  `include "fa_test_oob_lib.svh"
  `include "fa_test_oob_stepdown.svh"
  `include "fa_test_oob_offline.svh"
  `include "fa_test_oob_cominit.svh"
  `include "fa_test_oob_hotplug.svh"
  `include "fa_test_oob_window.svh"
  `include "fa_test_oob_spinup.svh"
  `include "fa_test_err_serr.svh"
  `include "fa_test_err_hr_busy.svh"
  `include "fa_test_ccc_lib.svh"
  `include "fa_test_ccc_count.svh"
  `include "fa_test_ccc_timeout.svh"
  `include "fa_test_ccc_cc0.svh"
  `include "fa_test_ccc_ports.svh"
  `include "fa_test_reg_all.svh"

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endmodule
