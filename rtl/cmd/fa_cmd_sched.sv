// Slot scheduler of one port: eligibility, class-and-age pick, aging.
//
// Function: a slot is eligible when it is a candidate (issued, header known, not picked), no
// barrier stands before it (an older outstanding non-queued command of the same device, or,
// for a non-queued slot, an older outstanding queued command of the same device) and its
// device may take a pick (dev_ok_i). Among eligible slots the pick is the highest effective
// class, then the oldest in it. A slot passed over by more than age_thresh_i picks competes
// as class 3 (age_thresh_i = 0: aging off). An unknown header counts as the same device.
// Pipeline: E registers eligibility and effective class; P1 registers the oldest eligible
// slot of each class (one-hot) and per-class presence; P2 takes the highest present class,
// re-checks its winner against the current candidates and picks (pick_o, one cycle) when a
// CFIS buffer is free and run_i. A pick clears the E and P1 stages (computed before the pick
// took effect): picks are at least three cycles apart.
// Latency: candidate in cycle t -> pick_o in cycle t + 2 at the earliest.
// Handshakes: pick_o is a pulse the caller must take (it already checked buf_free_i).
module fa_cmd_sched
  import fa_pkg::*;
#(
    parameter int unsigned NS = 32  // slots
) (
    // Clock and reset
    input  logic                                clk,
    input  logic                                rst_n,
    // Control
    input  logic                                run_i,         // no fatal error, no flush, no stop
    input  logic                                flush_i,
    input  logic [           5:0]               age_thresh_i,
    input  logic [        NS-1:0][         1:0] slot_class_i,
    // Slot table
    input  logic [        NS-1:0]               issue_i,       // resets the aging state
    input  logic [        NS-1:0]               cand_i,
    input  logic [        NS-1:0]               hdr_valid_i,
    input  logic [        NS-1:0]               nonq_i,
    input  logic [        NS-1:0]               nonq_out_i,
    input  logic [        NS-1:0]               queued_out_i,
    input  logic [        NS-1:0][FA_PMP_W-1:0] ctx_i,
    input  logic [        NS-1:0][      NS-1:0] older_i,
    // Devices and buffers
    input  logic [FA_MAX_CTX-1:0]               dev_ok_i,
    input  logic                                buf_free_i,
    // Pick
    output logic                                pick_o,
    output logic [ FA_SLOT_W-1:0]               pick_slot_o
);

  localparam int unsigned NCLS = 4;  // slot classes
  localparam logic [1:0] TopClass = 2'(FA_CLASS_TOP);

  typedef logic [NS-1:0] slot_mask_t;

  // ---------------------------------------------------------------------------------------
  // E: eligibility
  // ---------------------------------------------------------------------------------------
  slot_mask_t barrier;
  slot_mask_t elig_d;
  slot_mask_t elig_q;
  logic [NS-1:0][1:0] ecls_d;
  logic [NS-1:0][1:0] ecls_q;
  logic e_vld_q;
  logic aging_on;
  slot_mask_t prom_q;  // promoted to the top class
  logic [NS-1:0][5:0] pass_q;  // times passed over

  assign aging_on = (age_thresh_i != '0);

  // Same-device relation: symmetric, so one context comparator per pair of slots
  // (NS * (NS - 1) / 2), mirrored; a slot is its own device. An unknown header counts as the
  // same device as every slot.
  slot_mask_t [NS-1:0] same;

  always_comb begin
    for (int unsigned i = 0; i < NS; i++) begin
      same[i][i] = 1'b1;
      for (int unsigned j = i + 1; j < NS; j++) begin
        same[i][j] = !hdr_valid_i[i] || !hdr_valid_i[j] || (ctx_i[i] == ctx_i[j]);
        same[j][i] = same[i][j];
      end
    end
  end

  // Barrier of slot i: AND-OR of its older row with the outstanding vectors of its device.
  always_comb begin
    for (int unsigned i = 0; i < NS; i++) begin
      barrier[i] = |(older_i[i] & nonq_out_i & same[i]) ||
          (nonq_i[i] && |(older_i[i] & queued_out_i & same[i]));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NS; i++) begin
      elig_d[i] = run_i && cand_i[i] && !barrier[i] && dev_ok_i[ctx_i[i]];
      ecls_d[i] = (aging_on && prom_q[i]) ? TopClass : slot_class_i[i];
    end
  end

  // ---------------------------------------------------------------------------------------
  // P1: oldest eligible slot per class
  // ---------------------------------------------------------------------------------------
  slot_mask_t [NCLS-1:0] p1_win_d;
  slot_mask_t [NCLS-1:0] p1_win_q;
  logic [NCLS-1:0] p1_any_d;
  logic [NCLS-1:0] p1_any_q;
  slot_mask_t p1_elig_q;  // eligible set of this pick, for aging
  logic p1_vld_q;

  always_comb begin
    for (int unsigned c = 0; c < NCLS; c++) begin
      slot_mask_t in_cls;
      for (int unsigned i = 0; i < NS; i++) begin
        in_cls[i] = e_vld_q && elig_q[i] && (ecls_q[i] == 2'(c));
      end
      for (int unsigned i = 0; i < NS; i++) begin
        p1_win_d[c][i] = in_cls[i] && !(|(older_i[i] & in_cls));
      end
      p1_any_d[c] = |in_cls;
    end
  end

  // ---------------------------------------------------------------------------------------
  // P2: class priority and pick
  // ---------------------------------------------------------------------------------------
  slot_mask_t win;
  logic       pick_fire;
  logic       kill;  // E and P1 contents predate a pick or a flush

  always_comb begin
    win = p1_win_q[0];
    for (int unsigned c = 1; c < NCLS; c++) begin
      if (p1_any_q[c]) begin
        win = p1_win_q[c];
      end
    end
  end

  assign pick_fire = p1_vld_q && |(win & cand_i) && buf_free_i && run_i;
  assign kill      = pick_fire || flush_i;

  always_comb begin
    pick_slot_o = '0;
    for (int unsigned i = 0; i < NS; i++) begin
      if (win[i]) begin
        pick_slot_o = pick_slot_o | FA_SLOT_W'(i);
      end
    end
  end

  assign pick_o = pick_fire;

  // ---------------------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_vld_q  <= 1'b0;
      p1_vld_q <= 1'b0;
      elig_q   <= '0;
      p1_any_q <= '0;
    end else begin
      e_vld_q  <= !kill;
      p1_vld_q <= e_vld_q && !kill;
      elig_q   <= elig_d;
      p1_any_q <= p1_any_d;
    end
  end

  always_ff @(posedge clk) begin
    ecls_q    <= ecls_d;
    p1_win_q  <= p1_win_d;
    p1_elig_q <= elig_q;
  end

  // ---------------------------------------------------------------------------------------
  // Aging: every slot eligible in a pick and not chosen is passed over once.
  // ---------------------------------------------------------------------------------------
  slot_mask_t passed;
  slot_mask_t prom_d;
  logic [NS-1:0][5:0] pass_d;

  assign passed = p1_elig_q & ~win & {NS{pick_fire && aging_on}};

  always_comb begin
    for (int unsigned i = 0; i < NS; i++) begin
      prom_d[i] = prom_q[i];
      pass_d[i] = pass_q[i];
      if (passed[i] && !prom_q[i]) begin
        if (pass_q[i] >= age_thresh_i) begin
          prom_d[i] = 1'b1;
        end else begin
          pass_d[i] = pass_q[i] + 6'd1;
        end
      end
      if (issue_i[i] || flush_i) begin
        prom_d[i] = 1'b0;
        pass_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prom_q <= '0;
      pass_q <= '0;
    end else begin
      prom_q <= prom_d;
      pass_q <= pass_d;
    end
  end

  if (NS < 1 || NS > 32) begin : g_check_ns
    $error("fa_cmd_sched: NS must be 1..32");
  end

`ifndef SYNTHESIS
  // Each class has at most one oldest slot (the age order is total among outstanding slots).
  for (genvar c = 0; c < NCLS; c++) begin : g_sva_onehot
    a_p1_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) p1_vld_q |-> $onehot0(p1_win_q[c]));
  end
  // The winner belongs to the eligible set of its pick.
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> |(win & p1_elig_q));
  // Picks are at least three cycles apart.
  a_pick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |=> !pick_fire ##1 !pick_fire);
`endif

endmodule
