// Shared steps of the OOB tests (oob_stepdown, oob_offline, oob_cominit, oob_hotplug,
// oob_window, oob_spinup): all act on the last port and its PHY model (FA_OOB_PHY).
`define FA_OOB_PHY fa_tb_top.g_dev[NP-1].u_phy

localparam int unsigned OOB_LINK_WAIT = 400_000;

// Wait until PxSSTS.DET reads det (polling); fails after timeout cycles.
task automatic oob_wait_det(int unsigned p, bit [3:0] det, int unsigned timeout, string when);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    port_rd(p, FA_PREG_SSTS, v);
    if (v[3:0] == det) break;
    if (t > timeout) begin
      sw_diag(p);
      fail(
          $sformatf(
          "port %0d: PxSSTS = %08h %s, DET %0d expected within %0d cycles", p, v, when, det, timeout
          ));
      return;
    end
    wait_cycles(SW_POLL_GAP);
    t += SW_POLL_GAP;
  end
endtask

// PxSSTS against {IPM, SPD, DET}.
task automatic oob_check_ssts(int unsigned p, bit [3:0] ipm, bit [3:0] spd, bit [3:0] det,
                              string when);
  bit [31:0] v;
  port_rd(p, FA_PREG_SSTS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSSTS %s", p, when), {20'h0, ipm, spd, det}, v, 32'hfff));
endtask

// Bits of PxSERR and PxIS that must be set (others may be set too).
task automatic oob_check_set(int unsigned p, bit [31:0] serr, bit [31:0] is_bits, string when);
  bit [31:0] v;
  port_rd(p, FA_PREG_SERR, v);
  void'(sb.cmp_reg($sformatf("port %0d PxSERR bits %s", p, when), serr, v, serr));
  port_rd(p, FA_PREG_IS, v);
  void'(sb.cmp_reg($sformatf("port %0d PxIS bits %s", p, when), is_bits, v, is_bits));
endtask

// The PHY model's rate log from entry `from` on equals exp (rates 0 Gen1 .. 2 Gen3).
function automatic void oob_check_rates(int unsigned from, bit [1:0] exp[$], string when);
  string got;
  string want;
  bit same;
  got  = "";
  want = "";
  same = (`FA_OOB_PHY.rate_log.size() == from + exp.size());
  for (int unsigned i = from; i < `FA_OOB_PHY.rate_log.size(); i++) begin
    got = {got, $sformatf(" %0d", `FA_OOB_PHY.rate_log[i])};
    if (i - from < exp.size() && `FA_OOB_PHY.rate_log[i] != exp[i-from]) same = 1'b0;
  end
  foreach (exp[i]) want = {want, $sformatf(" %0d", exp[i])};
  if (!same) begin
    void'(sb.cmp_int($sformatf("rates tried %s (expected%s, got%s)", when, want, got), 1, 0));
  end else $display("[oob] rates tried %s:%s", when, got);
endfunction

// Recovery after a link event while PxCMD.ST = 1: ST = 0, CR = 0 (PxCI 0), status cleared,
// ST = 1, and a WRITE/READ pair.
task automatic oob_restart(int unsigned p, int unsigned slot, longint unsigned lba);
  int unsigned waited;
  bit [31:0] v;
  sw_port_stop(p, 50_000, waited);
  sw_check_axi_idle($sformatf("when port %0d read PxCMD.CR = 0", p));
  port_rd(p, FA_PREG_CI, v);
  void'(sb.cmp_reg($sformatf("port %0d PxCI after the stop", p), 32'h0, v));
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sb_check();
  sw_port_start(p);
  sw_write_read_check(p, slot, lba, 8);
endtask
