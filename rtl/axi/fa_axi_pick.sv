// fa_axi_pick: one-direction QoS pick over NP ports (one instance for reads, one for writes).
//
// Stage 1 registers eligibility (request present and allowed by caps, IDs, tokens and block),
// less the port granted in the same cycle, whose next request is not yet visible. Stage 2
// picks one port, one-hot, when the address channel register can take a request (advance_i):
//   - urgent eligible ports first, round-robin among themselves;
//   - then non-urgent ports with a positive byte deficit, round-robin (deficit-weighted
//     round-robin: a grant costs the burst's bytes, so a port may overdraw by one burst);
//   - when no urgent or positive port is eligible but some weighted one is, this cycle
//     replenishes instead of granting: every weighted non-urgent port with a deficit at or
//     below zero earns weight x 256 bytes, whether it requests in this cycle or not. Each
//     replenish is one round of the DWRR. A port's next request shows only a cycle or two
//     after its grant, and the replenish often falls in that gap (it follows the grant that
//     used up the last positive deficit); a port is never positive and replenished, so one
//     that stopped requesting banks at most one quantum. For the same gap, a weighted port
//     granted in the last GAP_CYCLES cycles that still has a positive deficit holds the
//     replenish off (the cycle grants nothing), so that its remaining quantum is not
//     overtaken by a new round of the others;
//   - ports of weight 0 are served, round-robin, only when no weighted port is eligible.
// The grant is qualified by the port's current request, so a request withdrawn under flush
// is never granted.
//
// Latency: request valid to grant in 2 cycles when uncontended. Deficits stay within
// [-(256 - 1), weight x 256], so they need no saturation.
module fa_axi_pick #(
    parameter int unsigned NP = 8,
    parameter int unsigned COST_W = 9  // burst bytes, up to 256
) (
    input logic clk,
    input logic rst_n,

    // Per-port requests
    input logic [NP-1:0]             req_i,     // request present now
    input logic [NP-1:0]             allow_i,   // caps, IDs, tokens and block allow a grant
    input logic [NP-1:0]             urgent_i,
    input logic [NP-1:0][       7:0] weight_i,
    input logic [NP-1:0][COST_W-1:0] cost_i,    // bytes of each port's current request

    // Pick
    input  logic          advance_i,  // the address register takes a request this cycle
    output logic [NP-1:0] gnt_o       // one-hot or zero
);

  localparam int unsigned DEF_W = 18;  // signed deficit: quantum up to 255 x 256 = 65280
  // Cycles after a grant in which a port's next request may not yet be in elig_q: the port
  // shows it one or two cycles after the grant, elig_q one cycle later.
  localparam int unsigned GAP_CYCLES = 3;

  if (NP < 1 || NP > 8) begin : g_np_check
    $error("fa_axi_pick: NP must be 1..8");
  end
  if (COST_W < 2 || COST_W > 16) begin : g_cost_check
    $error("fa_axi_pick: COST_W out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: registered eligibility
  // ---------------------------------------------------------------------------------------
  logic [NP-1:0] elig_q;
  logic [NP-1:0] gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '0;
    end else begin
      elig_q <= req_i & allow_i & ~gnt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: class selection
  // ---------------------------------------------------------------------------------------
  logic signed [DEF_W-1:0] deficit_q   [        NP];
  logic        [   NP-1:0] weighted;
  logic        [   NP-1:0] positive;
  logic        [   NP-1:0] urg_set;
  logic        [   NP-1:0] pos_def_set;
  logic        [   NP-1:0] wtd_set;
  logic        [   NP-1:0] zero_set;
  logic        [   NP-1:0] cand;
  logic        [   NP-1:0] rr_gnt;
  logic                    replenish;
  logic        [   NP-1:0] gnt_hist_q  [GAP_CYCLES];
  logic        [   NP-1:0] recent;
  logic        [   NP-1:0] pos_gap_set;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      weighted[p] = (weight_i[p] != '0);
      positive[p] = (deficit_q[p] > 0);
    end
  end

  assign urg_set = elig_q & urgent_i;
  assign wtd_set = elig_q & ~urgent_i & weighted;
  assign pos_def_set = wtd_set & positive;
  assign zero_set = elig_q & ~urgent_i & ~weighted;

  always_comb begin
    cand = '0;
    if (urg_set != '0) begin
      cand = urg_set;
    end else if (pos_def_set != '0) begin
      cand = pos_def_set;
    end else if (wtd_set == '0) begin
      cand = zero_set;
    end
  end

  // Grant history of the last GAP_CYCLES cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < GAP_CYCLES; i++) gnt_hist_q[i] <= '0;
    end else begin
      gnt_hist_q[0] <= gnt;
      for (int i = 1; i < GAP_CYCLES; i++) gnt_hist_q[i] <= gnt_hist_q[i-1];
    end
  end

  always_comb begin
    recent = '0;
    for (int i = 0; i < GAP_CYCLES; i++) recent = recent | gnt_hist_q[i];
  end

  assign pos_gap_set = recent & ~elig_q & ~urgent_i & weighted & positive;
  assign replenish = advance_i && (urg_set == '0) && (pos_def_set == '0) &&
      (pos_gap_set == '0) && (wtd_set != '0);

  // One rotating priority serves all three classes: a port's turn moves on whenever it is
  // granted, whatever class it was granted in.
  fa_rr_arb #(
      .N(NP)
  ) u_rr (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (cand),
      .gnt_o   (rr_gnt),
      .accept_i(advance_i && (gnt != '0))
  );

  assign gnt   = advance_i ? (rr_gnt & req_i) : '0;
  assign gnt_o = gnt;

  // ---------------------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_def
    logic signed [DEF_W-1:0] quantum;
    logic signed [DEF_W-1:0] cost;

    assign quantum = DEF_W'({weight_i[p], 8'h00});
    assign cost = DEF_W'(cost_i[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q[p] <= '0;
      end else if (gnt[p] && !urgent_i[p] && weighted[p]) begin
        deficit_q[p] <= deficit_q[p] - cost;
      end else if (replenish && weighted[p] && !urgent_i[p] && !positive[p]) begin
        deficit_q[p] <= deficit_q[p] + quantum;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o));
  a_gnt_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~elig_q) == '0);
  a_no_gnt_on_replenish :
  assert property (@(posedge clk) disable iff (!rst_n) replenish |-> gnt_o == '0);
  for (genvar p = 0; p < NP; p++) begin : g_def_sva
    a_def_low :
    assert property (@(posedge clk) disable iff (!rst_n)
      deficit_q[p] > -(signed'(DEF_W'(1)) <<< COST_W));
  end
`endif

endmodule
