// Shared part of the command completion coalescing tests (ccc_count, ccc_timeout, ccc_cc0,
// ccc_ports): an independent model of CCC_CTL/CCC_PORTS written from AHCI 1.3.1, sections
// 3.1.5 and 3.1.6, and doc/registers.rst ("Command completion coalescing", CCC_TICK), and the
// interrupt expectations it gives.
// CCC_CTL: EN bit 0, INT bits 7:3 (read only: the IS bit of the coalescing interrupt), CC bits
// 15:8, TV bits 31:16 (milliseconds of CCC_TICK core cycles).
localparam bit [31:0] CCC_COALESCED = (32'(1) << FA_TB_PXIS_DHRS) | (32'(1) << 3) |
    (32'(1) << FA_TB_PXIS_DPS);
localparam int unsigned CCC_INT_SLACK = 16;

bit ccc_en = 1'b0;
bit [31:0] ccc_ports_q = 32'h0;
int unsigned ccc_cc = 0;
int unsigned ccc_tv = 0;
int unsigned ccc_int_bit = 0;
int unsigned ccc_count = 0;
bit ccc_int_exp = 1'b0;

// Program the coalescing registers (EN = 0 first, as the specification requires for changes
// of CC and TV) and the millisecond prescaler; the model starts from count 0.
task automatic ccc_setup(bit [31:0] ports, int unsigned cc, int unsigned tv, int unsigned tick);
  bit [31:0] v;
  reg_wr(int'(FA_REG_CCC_CTL), 32'h0);
  reg_wr(int'(FA_REG_CCC_TICK), tick);
  reg_rd(int'(FA_REG_CCC_TICK), v);
  void'(sb.cmp_reg("CCC_TICK read back", 32'(tick), v, 32'h00ff_ffff));
  reg_wr(int'(FA_REG_CCC_PORTS), ports);
  reg_wr(int'(FA_REG_CCC_CTL), {16'(tv), 8'(cc), 8'h00});
  reg_wr(int'(FA_REG_CCC_CTL), {16'(tv), 8'(cc), 8'h01});
  reg_rd(int'(FA_REG_CCC_CTL), v);
  ccc_int_bit = v[7:3];
  void'(sb.cmp_reg("CCC_CTL CC, TV and EN read back", {16'(tv), 8'(cc), 8'h01}, v, 32'hffff_ff01));
  void'(sb.cmp_int("CCC_CTL.INT names an IS bit above the ports", 1, ccc_int_bit >= NP));
  ccc_en = 1'b1;
  ccc_ports_q = ports;
  ccc_cc = cc;
  ccc_tv = tv;
  ccc_count = 0;
  sb_check();
endtask

task automatic ccc_off();
  reg_wr(int'(FA_REG_CCC_CTL), 32'h0);
  ccc_en = 1'b0;
  ccc_count = 0;
endtask

function automatic bit ccc_on(int unsigned p);
  return ccc_en && ccc_ports_q[p];
endfunction

// One completion on port p in the model (a PxCI clear of a non-queued command).
function automatic void ccc_complete(int unsigned p);
  if (!ccc_on(p)) return;
  ccc_count++;
  if (ccc_cc != 0 && ccc_count >= ccc_cc) begin
    ccc_int_exp = 1'b1;
    ccc_count   = 0;
  end
endfunction

function automatic bit ccc_port_pending(int unsigned p);
  return (model.exp_is[p] & model.exp_ie[p] & ~(ccc_on(p) ? CCC_COALESCED : 32'h0)) != 0;
endfunction

// IS, irq_o and every irq_port_o against the model.
task automatic ccc_check_irq(string when);
  bit [31:0] v;
  bit [31:0] is_exp;
  bit any;
  wait_cycles(4);
  is_exp = 32'(ccc_int_exp) << ccc_int_bit;
  for (int unsigned p = 0; p < NP; p++) is_exp |= 32'(ccc_port_pending(p)) << p;
  reg_rd(int'(FA_REG_IS), v);
  void'(sb.cmp_reg($sformatf("IS %s", when), is_exp, v));
  any = (is_exp != 0) && model.ghc_ie;
  void'(sb.cmp_int($sformatf("irq_o %s", when), any, fa_tb_top.irq));
  for (int unsigned p = 0; p < NP; p++) begin
    void'(sb.cmp_int(
        $sformatf(
            "irq_port_o[%0d] %s", p, when
        ),
        model.ghc_ie && ccc_port_pending(
            p
        ),
        fa_tb_top.irq_port[p]
    ));
  end
  sb_check();
endtask

// Clear the coalescing interrupt (IS bit INT, write 1 to clear).
task automatic ccc_clear_int();
  reg_wr(int'(FA_REG_IS), 32'(1) << ccc_int_bit);
  ccc_int_exp = 1'b0;
endtask

// A 1-sector READ DMA EXT on port p, waited for by polling PxCI and checked against the
// model (data, FIS region, PxTFD); the model then counts the completion.
task automatic ccc_cmd(int unsigned p, int unsigned slot, longint unsigned lba);
  fa_tb_cmd c;
  sw_alloc_reset(p);
  c = sw_new_cmd(p, slot % NS, FA_TB_ATA_READ_DMA_EXT, lba, 1);
  sw_add_prd(c, 512, 0, 1'b0, 1'b0);
  sw_prepare(c);
  sw_build(c);
  sw_issue(p, 32'(1) << c.slot);
  sw_wait_ci(p, 32'(1) << c.slot, 1'b0, sw_cmd_timeout(512));
  sw_check_cmd(c);
  ccc_complete(p);
  sb_check();
endtask

// Issue the command and return at once (the caller watches the completion).
task automatic ccc_cmd_issue(int unsigned p, int unsigned slot, longint unsigned lba,
                             output fa_tb_cmd c);
  sw_alloc_reset(p);
  c = sw_new_cmd(p, slot % NS, FA_TB_ATA_READ_DMA_EXT, lba, 1);
  sw_add_prd(c, 512, 0, 1'b0, 1'b0);
  sw_prepare(c);
  sw_build(c);
  sw_issue(p, 32'(1) << c.slot);
endtask

// Core cycle at which PxCI bit `slot` of port p is cleared by hardware (the register unit's
// PxCI as software reads it, probe of the testbench).
task automatic ccc_wait_ci_clear(int unsigned p, int unsigned slot, int unsigned timeout,
                                 output longint unsigned at);
  int unsigned t;
  t = 0;
  while (fa_tb_top.prb_ci[p][slot]) begin
    @(posedge clk);
    if (++t > timeout) begin
      fail($sformatf("port %0d slot %0d not completed in %0d cycles", p, slot, timeout));
      return;
    end
  end
  at = fa_tb_top.cyc;
endtask

// Clear every port's PxIS and IS bit (and the model's).
task automatic ccc_clear_ports();
  for (int unsigned p = 0; p < NP; p++) begin
    port_wr(p, FA_PREG_IS, 32'hffff_ffff);
    model.clear_is(p, 32'hffff_ffff);
    reg_wr(int'(FA_REG_IS), 32'(1) << p);
  end
endtask
