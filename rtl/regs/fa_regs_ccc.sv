// Command completion coalescing: completion count and millisecond timeout (CCC_CTL).
//
// Function: counts the command completions of the ports where coalescing is on (cpl_i masks,
// one bit per completed command) and pulses evt_o, which sets IS bit CCC_CTL.INT, when the
// count reaches CC (CC != 0) or when TV milliseconds
// have passed since the first completion after the last event (TV != 0); a millisecond is
// tick_i core cycles (CCC_TICK), counted by a prescaler. Every event restarts the count at 0
// and stops the timer. EN = 0 or GHC.HR restore clears everything. With CC = 0
// the count still accumulates (saturating at 255, which compares like any larger count), so
// that a later CC at or below it raises the event at once. Events may come in successive
// cycles (CC completions counted in each); IS[INT] is a level, so they merge there.
//
// Pipeline, one register per stage: S1 masked completion vectors, S2 popcount per byte,
// S3 count per port, S4 sum over the ports (balanced tree), S5 count and timer update, then
// the event flop. Latency from cpl_i to evt_o: 5 cycles. Throughput: every cycle.

module fa_regs_ccc
  import fa_pkg::*;
#(
    parameter fa_cfg_t CFG = FA_CFG_STORAGE_SERVER,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned TKW = FA_CCC_TICK_W  // CCC_TICK width
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // Control (CCC_CTL, CCC_PORTS)
    input  logic                 en_i,       // CCC_CTL.EN
    input  logic [ NP-1:0]       on_i,       // EN & CCC_PORTS, per port
    input  logic [    7:0]       cc_i,       // CCC_CTL.CC
    input  logic [   15:0]       tv_i,       // CCC_CTL.TV
    input  logic [TKW-1:0]       tick_i,     // CCC_TICK: cycles per millisecond, >= 1
    input  logic                 restore_i,  // pulse: GHC.HR restore
    // Completions of this cycle, per port
    input  logic [ NP-1:0][31:0] cpl_i,
    // Coalescing interrupt
    output logic                 evt_o       // pulse: set IS[INT]
);

  if (!fa_pkg::fa_cfg_valid(CFG)) begin : g_cfg_check
    $error("fa_regs_ccc: invalid configuration");
  end

  localparam int unsigned PW = TKW;  // prescaler width
  localparam int unsigned MAXP = FA_MAX_PORTS;  // the port sum tree is built for 8

  logic [  NP-1:0][31:0]      s1_q;  // S1: completions of ports with coalescing on
  logic [  NP-1:0][ 3:0][3:0] s2_q;  // S2: popcount per byte
  logic [  NP-1:0][ 5:0]      s3_q;  // S3: completions per port
  logic [MAXP-1:0][ 5:0]      s3_pad;
  logic [     3:0][ 6:0]      l1;  // S4 tree levels
  logic [     1:0][ 7:0]      l2;
  logic [     8:0]            l3;
  logic [     8:0]            s4_q;  // S4: completions of the cycle
  logic [     7:0]            count_q;
  logic [     7:0]            count_d;
  logic                       run_q;
  logic                       run_d;
  logic [  PW-1:0]            presc_q;
  logic [  PW-1:0]            presc_d;
  logic [    15:0]            ms_q;
  logic [    15:0]            ms_d;
  logic [     8:0]            sum;  // count plus the completions of this cycle
  logic                       count_evt;  // the count reaches CC
  logic                       tick;  // the prescaler ends a millisecond
  logic                       timer_evt;  // the timer expires
  logic                       evt;
  logic                       evt_q;
  logic                       clear;
  logic [  PW-1:0]            presc_load;  // prescaler value at a start or a tick

  assign clear = restore_i || !en_i;
  // tick_i is at least 1 (WARL in the register), so the load never wraps.
  assign presc_load = tick_i - PW'(1);

  function automatic logic [3:0] popcount8(logic [7:0] v);
    logic [1:0] a0;
    logic [1:0] a1;
    logic [1:0] a2;
    logic [1:0] a3;
    a0 = {1'b0, v[0]} + {1'b0, v[1]};
    a1 = {1'b0, v[2]} + {1'b0, v[3]};
    a2 = {1'b0, v[4]} + {1'b0, v[5]};
    a3 = {1'b0, v[6]} + {1'b0, v[7]};
    return ({2'b00, a0} + {2'b00, a1}) + ({2'b00, a2} + {2'b00, a3});
  endfunction

  // ---------------------------------------------------------------------------------------
  // S1..S4: count the completions of one cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else if (clear) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        s1_q[p] <= on_i[p] ? cpl_i[p] : '0;
        for (int unsigned b = 0; b < 4; b++) begin
          s2_q[p][b] <= popcount8(s1_q[p][8*b+:8]);
        end
        s3_q[p] <= (6'(s2_q[p][0]) + 6'(s2_q[p][1])) + (6'(s2_q[p][2]) + 6'(s2_q[p][3]));
      end
      s4_q <= l3;
    end
  end

  always_comb begin
    s3_pad = '0;
    for (int unsigned p = 0; p < NP; p++) s3_pad[p] = s3_q[p];
    for (int unsigned i = 0; i < 4; i++) l1[i] = 7'(s3_pad[2*i]) + 7'(s3_pad[2*i+1]);
    for (int unsigned i = 0; i < 2; i++) l2[i] = 8'(l1[2*i]) + 8'(l1[2*i+1]);
    l3 = 9'(l2[0]) + 9'(l2[1]);
  end

  // ---------------------------------------------------------------------------------------
  // S5: count and timer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    sum       = 9'(count_q) + s4_q;
    count_evt = (cc_i != 8'd0) && (sum >= 9'(cc_i));
    tick      = run_q && (presc_q == '0);
    timer_evt = tick && (ms_q == 16'd1);
    evt       = count_evt || timer_evt;
  end

  always_comb begin
    // Saturate: CC is at most 255, so 255 compares like any larger count.
    count_d = sum[8] ? 8'hFF : sum[7:0];
    run_d   = run_q;
    presc_d = presc_q;
    ms_d    = ms_q;
    if (run_q) begin
      if (tick) begin
        presc_d = presc_load;
        if (ms_q != 16'd0) ms_d = ms_q - 16'd1;
      end else begin
        presc_d = presc_q - PW'(1);
      end
    end else if (s4_q != 9'd0) begin
      // First completion since the last event: start the timer.
      run_d   = 1'b1;
      presc_d = presc_load;
      ms_d    = tv_i;
    end
    if (evt) begin
      count_d = '0;
      run_d   = 1'b0;
      presc_d = '0;
      ms_d    = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      run_q   <= 1'b0;
      presc_q <= '0;
      ms_q    <= '0;
      evt_q   <= 1'b0;
    end else if (clear) begin
      count_q <= '0;
      run_q   <= 1'b0;
      presc_q <= '0;
      ms_q    <= '0;
      evt_q   <= 1'b0;
    end else begin
      count_q <= count_d;
      run_q   <= run_d;
      presc_q <= presc_d;
      ms_q    <= ms_d;
      evt_q   <= evt;
    end
  end

  assign evt_o = evt_q;

`ifndef SYNTHESIS
  // An event stops the timer, so the timer never expires in the cycle after an event.
  a_evt_no_timer_after :
  assert property (@(posedge clk) disable iff (!rst_n) evt_q |-> !timer_evt);
  // An event in the cycle after an event is a count event from a count restarted at 0: the
  // completions of that one cycle alone reach CC (no completion is counted twice).
  a_evt_repeat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_q && evt |-> (cc_i != 8'd0) && (s4_q >= 9'(cc_i)));
  // After an event the count restarts at 0 and the timer is stopped.
  a_evt_restart :
  assert property (@(posedge clk) disable iff (!rst_n) evt_q |-> (count_q == '0) && !run_q);
  // A millisecond tick reloads the prescaler from CCC_TICK.
  a_presc_reload :
  assert property (@(posedge clk) disable iff (!rst_n) tick && !evt && !clear |=> presc_q == $past(
      presc_load
  ));
  // Nothing is counted while coalescing is off.
  a_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !en_i |=> (count_q == '0) && !run_q);
`endif

endmodule
