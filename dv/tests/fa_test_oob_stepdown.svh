// Test oob_stepdown: speed negotiation with step-down within PxSCTL.SPD (doc/oob.rst,
// AWAIT_READY: a rate the PHY does not lock to times out and the next COMRESET uses one rate
// lower; Serial ATA 3.x, speed negotiation), on the last port. The PHY model refuses rates
// and checks that rate_sel never exceeds the limit PxSCTL.SPD sets.
// 1. PHY supports Gen1 only, SPD = 0: rates Gen3, Gen2, Gen1; PxSSTS = 0x113.
// 2. PHY supports Gen1 only, SPD = 2 (Gen2 limit): rates Gen2, Gen1; PxSSTS = 0x113.
// 3. PHY supports Gen3 but refuses Gen2, SPD = 2: Gen2, Gen1 (the limit holds although the
//    device would take Gen3).
// 4. PHY supports every rate, SPD = 2: Gen2 at once, PxSSTS = 0x123; SPD = 1: 0x113.
// 5. SPD = 0: Gen3, 0x133.
// After each step the link has its signature and DIAG.N/W/X, PCS and PRCS are set; after 1
// and 4 a WRITE/READ pair runs at that rate. Configuration: both; seed: any.
task automatic oob_step(int unsigned p, bit [3:0] spd, bit [1:0] rates[$], bit [3:0] spd_exp,
                        string what);
  int unsigned from;
  from = `FA_OOB_PHY.rate_log.size();
  `FA_OOB_PHY.rate_limit = (spd == 0 || spd > 3) ? 2 : spd - 1;
  sw_clear_status(p);
  sw_comreset(p, spd);
  oob_check_ssts(p, 4'h1, spd_exp, 4'h3, what);
  oob_check_rates(from, rates, what);
  oob_check_set(
      p,
      (32'(1) << FA_TB_SERR_DIAG_N) | (32'(1) << FA_TB_SERR_DIAG_W) | (32'(1) << FA_TB_SERR_DIAG_X),
      (32'(1) << FA_TB_PXIS_PCS) | (32'(1) << FA_TB_PXIS_PRCS), what);
  sb_check();
endtask

task automatic test_oob_stepdown();
  int unsigned p;
  int unsigned waited;
  fa_tb_top.set_watchdog(2_000_000);
  p = NP - 1;
  sw_bring_up_all(1'b1);
  sw_port_stop(p, 50_000, waited);
  // 1.
  `FA_OOB_PHY.max_rate = 0;
  oob_step(p, 4'd0, '{2'd2, 2'd1, 2'd0}, 4'd1, "Gen1 device, no limit");
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sw_port_start(p);
  sw_write_read_check(p, 1, 64'(81_000), 16);
  sw_port_stop(p, 50_000, waited);
  // 2.
  oob_step(p, 4'd2, '{2'd1, 2'd0}, 4'd1, "Gen1 device, Gen2 limit");
  // 3.
  `FA_OOB_PHY.max_rate = 2;
  `FA_OOB_PHY.refuse_rates = 3'b010;
  oob_step(p, 4'd2, '{2'd1, 2'd0}, 4'd1, "device refusing Gen2, Gen2 limit");
  // 4.
  `FA_OOB_PHY.refuse_rates = 3'b000;
  oob_step(p, 4'd2, '{2'd1}, 4'd2, "Gen3 device, Gen2 limit");
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sw_port_start(p);
  sw_write_read_check(p, 3, 64'(82_000), 16);
  sw_port_stop(p, 50_000, waited);
  oob_step(p, 4'd1, '{2'd0}, 4'd1, "Gen3 device, Gen1 limit");
  // 5.
  oob_step(p, 4'd0, '{2'd2}, 4'd3, "Gen3 device, no limit");
  model.clear_serr(p, 32'hffff_ffff);
  sw_clear_status(p);
  sw_port_start(p);
endtask
`FA_TB_TEST(oob_stepdown)
