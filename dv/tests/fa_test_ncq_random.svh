// Test ncq_random: random queued reads and writes on port 0 on fixed seeds (Serial ATA AHCI
// 1.3.1, section 9.3), with the memory model's random latency and ready backpressure,
// out-of-order read data and write responses, random AXI4-Lite delays, and per batch random
// drive behaviour: order (arrival, newest first, random, elevator), DMA Setup rounds (whole,
// fixed or random sizes), auto-activate, completions per SDB, I bits of the SDB and of the
// releasing D2H, Data FIS size and HOLDp. Batches of 1 to NS commands in random distinct
// slots, 1 to 64 sectors in 1 to 16 PRD entries (random even sizes, 2-byte offsets, some
// across 4 KB, random I bits, reads with slack), non-overlapping LBA ranges per batch; reads
// often re-read the previous batch's writes. Every command is checked against the model, the
// completion-order checker runs throughout. +batches=N sets the number of batches.
// Configuration: both; seeds: rows (some with random initial state).
localparam int unsigned NQR_BATCHES = 8;

task automatic test_ncq_random();
  fa_tb_qcmd q[$];
  fa_tb_qcmd c;
  int unsigned batches;
  int unsigned n;
  int unsigned slots[$];
  longint unsigned prev_lba[$];
  int unsigned prev_len[$];
  longint unsigned cur_lba[$];
  int unsigned cur_len[$];
  if (!$value$plusargs("batches=%d", batches)) batches = NQR_BATCHES;
  fa_tb_top.set_watchdog(500_000 + 200_000 * batches);
  sw_q_bring_up();
  fa_tb_top.u_mem.set_latency(rng.range(1, 20), rng.range(40, 300));
  fa_tb_top.u_mem.set_ready_pct(rng.range(40, 100), rng.range(40, 100), rng.range(40, 100));
  fa_tb_top.u_mem.set_reorder(1'b1, rng.chance(50), 1'b1);
  fa_tb_top.u_axil.max_delay = rng.range(0, 3);
  for (int unsigned b = 0; b < batches; b++) begin
    sw_q_knobs[0].order = rng.range(0, 3);
    case (rng.range(
        0, 2
    ))
      0: begin
        sw_q_knobs[0].round_bytes = 0;
        sw_q_knobs[0].round_rand  = 0;
      end
      1: begin
        sw_q_knobs[0].round_bytes = 4 * rng.range(1, 3000);
        sw_q_knobs[0].round_rand  = 0;
      end
      default: begin
        sw_q_knobs[0].round_bytes = 0;
        sw_q_knobs[0].round_rand  = 4 * rng.range(1, 3000);
      end
    endcase
    sw_q_knobs[0].auto_act = rng.chance(50);
    sw_q_knobs[0].sdb_batch = rng.range(1, 6);
    sw_q_knobs[0].sdb_irq = rng.chance(80);
    sw_q_knobs[0].release_irq = rng.chance(20);
    sw_q_knobs[0].gather = rng.chance(50) ? rng.range(50, 400) : 0;
    sw_q_apply(0);
    fa_tb_top.knob_data_fis_bytes[0] = 512 * rng.range(1, 16);
    fa_tb_top.knob_rx_hold_every[0] = rng.chance(30) ? rng.range(16, 400) : 0;
    fa_tb_top.knob_rx_hold_len[0] = rng.range(1, 40);
    fa_tb_top.knob_tx_hold_every[0] = rng.chance(30) ? rng.range(16, 400) : 0;
    fa_tb_top.knob_tx_hold_len[0] = rng.range(1, 20);
    sw_apply_knobs(0);
    n = rng.range(1, NS);
    slots.delete();
    for (int unsigned s = 0; s < NS; s++) slots.push_back(s);
    slots.shuffle();
    sw_alloc_reset(0);
    q.delete();
    cur_lba.delete();
    cur_len.delete();
    for (int unsigned k = 0; k < n; k++) begin
      bit wr;
      longint unsigned lba;
      int unsigned sec;
      wr = (prev_lba.size() == 0) || rng.chance(50);
      if (!wr && rng.chance(70)) begin
        int unsigned j;
        j   = rng.range(0, prev_lba.size() - 1);
        lba = prev_lba[j];
        sec = prev_len[j];
        prev_lba.delete(j);
        prev_len.delete(j);
      end else begin
        lba = 64'(b) * 8192 + 64'(k) * 128 + 64'(rng.range(0, 60));
        sec = rng.chance(70) ? rng.range(1, 16) : rng.range(17, 64);
      end
      c = sw_q_new(0, slots[k], FA_TB_Q_NCQ, wr, lba, sec);
      drr_layout(c, (!wr && rng.chance(30)) ? 2 * rng.range(1, 300) : 0);
      q.push_back(c);
      if (wr) begin
        cur_lba.push_back(lba);
        cur_len.push_back(sec);
      end
    end
    $display("[ncq_random] batch %0d: %0d commands, order %0d, rounds %0d/%0d, A %0d, SDB %0d", b,
             n, sw_q_knobs[0].order, sw_q_knobs[0].round_bytes, sw_q_knobs[0].round_rand,
             sw_q_knobs[0].auto_act, sw_q_knobs[0].sdb_batch);
    sw_q_run(0, q, sw_q_timeout(q) * 3);
    prev_lba = cur_lba;
    prev_len = cur_len;
  end
endtask
`FA_TB_TEST(ncq_random)
