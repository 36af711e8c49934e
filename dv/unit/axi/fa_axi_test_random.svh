// axi_arb_*_random_*: phases of random traffic on every port, each with new random QoS
// (weights including 0, AxQOS, urgent ports, token buckets, read and write caps), new
// reservations, tick and AXI attributes, and new memory behaviour (latency, AR/AW/W ready
// percentages, read reordering and interleaving, write response reordering, half-throughput
// modes), random burst mixes, rd_ready densities and port stops; error blocks on. Each phase
// drains and checks that the arbiter and the AXI port are idle. One phase resets the design
// in the middle of its traffic. At the end every region is compared with the reference and
// the run must have seen errors of both kinds in both directions, interleaved and reordered
// read data, reordered write responses and port stops (phase 1 has every kind of reordering).
task automatic random_regs();
  qos_arr_t q;
  fa_glb_reg2hw_t g;
  for (int p = 0; p < NP; p++) begin
    q[p] = '0;
    q[p].weight = rng.pct(10) ? 8'd0 : 8'(rng.range(1, 8));
    q[p].axqos = 4'(rng.range(0, 15));
    q[p].urgent = rng.pct(20);
    q[p].tb_en = rng.pct(25);
    q[p].rd_cap = rng.pct(50) ? 5'd0 : 5'(rng.range(1, (NRD > 31) ? 31 : NRD));
    q[p].wr_cap = rng.pct(50) ? 5'd0 : 5'(rng.range(1, (NWR > 31) ? 31 : NWR));
    q[p].age_thresh = 6'(rng.range(0, 63));
    q[p].tb_rate = 16'(rng.range(1, 8));
    q[p].tb_depth = 16'(rng.range(40, 400));
  end
  g = '0;
  g.axcache = 4'(rng.range(0, 15));
  g.axprot = 3'(rng.range(0, 7));
  g.qos_tick = 16'(rng.range(4, 64));
  g.urg_rd_ids = 5'(rng.range(0, NRD / 2));
  g.urg_wr_ids = 5'(rng.range(0, NWR / 2));
  apply_regs(q, g);
  for (int p = 0; p < NP; p++) begin
    $display(
        "  port %0d: weight %0d axqos %0d urgent %0d bucket %0d (rate %0d depth %0d) caps %0d/%0d",
        p, q[p].weight, q[p].axqos, q[p].urgent, q[p].tb_en, q[p].tb_rate, q[p].tb_depth,
        q[p].rd_cap, q[p].wr_cap);
  end
  $display("  tick %0d, reserved IDs %0d/%0d", g.qos_tick, g.urg_rd_ids, g.urg_wr_ids);
endtask

// force_reorder: read reordering, read interleaving and write-response reordering on, whatever
// the draws (the draws are made anyway, so the random sequence does not change).
function automatic void random_traffic(bit force_reorder = 1'b0);
  int unsigned lmin;
  lmin = rng.range(1, 30);
  u_mem.set_latency(lmin, rng.range(lmin, 300));
  u_mem.set_ready_pct(rng.range(30, 100), rng.range(30, 100), rng.range(30, 100));
  u_mem.set_reorder(rng.pct(70) || force_reorder, rng.pct(50) || force_reorder, rng.pct(70
                    ) || force_reorder);
  u_mem.set_half_tput(rng.range(0, 2));
  for (int p = 0; p < NP; p++) begin
    gen_pm[p]   = rng.pct(30) ? 1000 : rng.range(20, 1000);
    wr_pct[p]   = rng.range(0, 100);
    full_pct[p] = rng.range(0, 100);
    rdy_pct[p]  = rng.pct(30) ? 100 : rng.range(20, 100);
    pend_max[p] = rng.range(1, 3);
    open_max[p] = 0;
  end
  err_en  = 1'b1;
  stop_pm = rng.range(0, 3);
  $display("  memory latency %0d..%0d, ready %0d/%0d/%0d %%, reorder %0d/%0d/%0d, half %0d,",
           u_mem.lat_min, u_mem.lat_max, u_mem.ar_ready_pct, u_mem.aw_ready_pct, u_mem.w_ready_pct,
           u_mem.rd_reorder, u_mem.rd_interleave, u_mem.wr_reorder, u_mem.half_tput);
  $display("  stops %0d per 1000 cycles and port", stop_pm);
endfunction

task automatic test_random();
  int unsigned n_phase;
  int unsigned len;
  n_phase = (CFG_SEL == 0) ? 8 : 10;
  len = (CFG_SEL == 0) ? 12000 : 10000;
  do_reset(10);
  for (int unsigned ph = 0; ph < n_phase && !finished; ph++) begin
    $display("phase %0d (cycle %0d)", ph, cyc);
    random_regs();
    // One phase has every kind of reordering, so that the end check below can always be met.
    random_traffic(ph == 1);
    gen_en = 1'b1;
    if (ph == n_phase / 2) begin
      int unsigned stops;
      wait_cycles(len / 2);
      $display("  reset under traffic at cycle %0d", cyc);
      // No new traffic and no new port stop until the idle flags after reset are checked.
      gen_en  = 1'b0;
      stops   = stop_pm;
      stop_pm = 0;
      do_reset(3);
      wait_cycles(IDLE_LAG + 4);
      for (int p = 0; p < NP; p++) begin
        if (!port_idle[p]) fail($sformatf("port %0d not idle after reset", p));
        if (blocked[p]) fail($sformatf("port %0d blocked after reset", p));
      end
      if (!axi_idle) fail("axi_idle_o low after reset");
      stop_pm = stops;
      gen_en  = 1'b1;
    end
    wait_cycles(len);
    drain($sformatf("phase %0d", ph));
  end
  check_mem_all();
  print_summary();
  if (n_rd_done < 200 || n_wr_done < 200) fail("too few bursts");
  else if (n_rd_err[2] == 0 || n_rd_err[3] == 0 || n_wr_err[2] == 0 || n_wr_err[3] == 0)
    fail("an error kind was never seen");
  else if (n_ilv == 0 || n_rd_ooo == 0 || n_wr_ooo == 0) fail("no reordering seen");
  else if (n_stops == 0) fail("no port stop");
endtask
