// Test reg_unit_urg: the WARL clamp of URG_IDS and the CCC_TICK register (doc/registers.rst,
// URG_IDS and CCC_TICK). URG_IDS: each field is stored as written up to the pool size less one
// (CFG.max_rd_out - 1 for bits 4:0, CFG.max_wr_out - 1 for bits 12:8) and as that value above
// it, so one ID of each pool always stays open to non-urgent ports; a byte without its strobe
// keeps its field. Values around the boundary (pool - 2, pool - 1, pool, pool + 1, 31) and
// every strobe combination are written; each read is stated here and also checked by the
// lockstep model, which also checks glb_o.urg_rd_ids/urg_wr_ids every cycle. CCC_TICK: reset
// CFG.cycles_per_ms, bits 23:0 by byte strobes, a write of 0 stores 1, bits 31:24 read 0.
function automatic bit [4:0] urg_clamp(int unsigned v, int unsigned pool);
  return 5'((v > pool - 1) ? pool - 1 : v);
endfunction

task automatic test_urg();
  int unsigned vals[$];
  bit [31:0] exp;
  bit [31:0] v;
  wd_limit = 200_000;
  rd_expect(FA_REG_URG_IDS, {
            19'h0,
            5'(CFG.max_wr_out / 8 > 1 ? CFG.max_wr_out / 8 : 1),
            3'h0,
            5'(CFG.max_rd_out / 8 > 1 ? CFG.max_rd_out / 8 : 1)
            }, '1, "URG_IDS reset value");
  vals = '{
      0,
      1,
      CFG.max_rd_out - 2,
      CFG.max_rd_out - 1,
      CFG.max_rd_out,
      CFG.max_rd_out + 1,
      CFG.max_wr_out - 2,
      CFG.max_wr_out - 1,
      CFG.max_wr_out,
      31
  };
  exp = 32'h0;
  rd(FA_REG_URG_IDS, exp);
  foreach (vals[i]) begin
    foreach (vals[j]) begin
      for (int s = 0; s < 4; s++) begin
        bit [3:0] strb;
        strb = 4'(s) | 4'hC;
        wr(FA_REG_URG_IDS, {19'h7FFFF, 5'(vals[j]), 3'h7, 5'(vals[i])}, strb);
        if (strb[0]) exp[4:0] = urg_clamp(vals[i] % 32, CFG.max_rd_out);
        if (strb[1]) exp[12:8] = urg_clamp(vals[j] % 32, CFG.max_wr_out);
        rd_expect(FA_REG_URG_IDS, exp, '1, $sformatf(
                  "URG_IDS after writing rd %0d wr %0d with strobes %04b", vals[i], vals[j], strb));
      end
    end
  end
  // The boundary in one write: pool - 1 stays, pool is clamped.
  wr(FA_REG_URG_IDS, {19'h0, 5'(CFG.max_wr_out - 1), 3'h0, 5'(CFG.max_rd_out - 1)});
  rd_expect(FA_REG_URG_IDS, {19'h0, 5'(CFG.max_wr_out - 1), 3'h0, 5'(CFG.max_rd_out - 1)}, '1,
            "URG_IDS at pool - 1");
  wr(FA_REG_URG_IDS, {19'h0, 5'(CFG.max_wr_out % 32), 3'h0, 5'(CFG.max_rd_out % 32)});
  rd_expect(FA_REG_URG_IDS, {
            19'h0,
            urg_clamp(CFG.max_wr_out % 32, CFG.max_wr_out),
            3'h0,
            urg_clamp(CFG.max_rd_out % 32, CFG.max_rd_out)
            }, '1, "URG_IDS at the pool size");
  // CCC_TICK.
  rd_expect(FA_REG_CCC_TICK, 32'(CFG.cycles_per_ms), '1, "CCC_TICK reset value");
  wr(FA_REG_CCC_TICK, 32'hFF12_3456);
  rd_expect(FA_REG_CCC_TICK, 32'h0012_3456, '1, "CCC_TICK after a full write");
  wr(FA_REG_CCC_TICK, 32'h0000_AB00, 4'b0010);
  rd_expect(FA_REG_CCC_TICK, 32'h0012_AB56, '1, "CCC_TICK after a byte 1 write");
  wr(FA_REG_CCC_TICK, 32'h0000_0000);
  rd_expect(FA_REG_CCC_TICK, 32'h0000_0001, '1, "CCC_TICK after writing 0");
  wr(FA_REG_CCC_TICK, 32'h0000_0064);
  rd(FA_REG_CCC_TICK, v);
endtask
