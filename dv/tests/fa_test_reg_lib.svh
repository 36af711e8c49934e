// Shared part of the top-level register tests (included through fa_test_reg_all.svh into
// fa_tb_tests): the register reference model instance, register access through the AXI4-Lite
// driver with byte strobes, comparisons with the model, and the PHY presence control.
//
// PHY presence: the register tests reg_reset and reg_access run without drives (every PHY
// model reports no device from time 0), so that no hardware event changes a register and
// every field, hardware-owned ones included, must read its reset value.
fa_reg_model rm;

function automatic bit reg_test_without_drives();
  string arg;
  string b;
  if (!$value$plusargs("test=%s", arg)) return 1'b0;
  b = base_of(arg);
  return b == "reg_reset" || b == "reg_access";
endfunction

// One initial block per port (a generate loop, written as a macro so that this included
// file also parses on its own).
`define FA_TB_REG_PHY_PRESENCE \
  for (genvar gp = 0; gp < NP; gp++) begin : g_reg_phy \
    initial if (reg_test_without_drives()) fa_tb_top.g_dev[gp].u_phy.present = 1'b0; \
  end
`FA_TB_REG_PHY_PRESENCE
`undef FA_TB_REG_PHY_PRESENCE

function automatic void reg_model_new();
  rm = new(
      NP,
      NS,
      CFG.num_ctx,
      CFG.axi_data_w,
      CFG.max_rd_out,
      CFG.max_wr_out,
      CFG.rx_fifo_bytes,
      CFG.tx_fifo_bytes,
      CFG.cycles_per_ms
  );
endfunction

// A write through the AXI4-Lite driver, applied to the model as well.
task automatic reg_w(int unsigned addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  fa_tb_top.u_axil.write(LAW'(addr), data, strb);
  rm.sw_write(addr, data, strb);
endtask

task automatic reg_pw(int unsigned p, int unsigned ofs, bit [31:0] data, bit [3:0] strb = 4'hF);
  reg_w(rm.port_addr(p, ofs), data, strb);
endtask

// A read compared with the model. hw_known = 0 leaves out the bits hardware may change on
// its own (the model's hw_mask) unless the test has loaded them with observe().
task automatic reg_chk(int unsigned addr, bit hw_known, string when, output bit [31:0] v);
  bit [31:0] m;
  reg_rd(addr, v);
  m = hw_known ? 32'hFFFF_FFFF : ~rm.hw_mask(addr);
  void'(sb.cmp_reg(
      $sformatf("%s: %s (0x%03h)", when, rm.reg_name(addr), addr), rm.read(addr), v, m
  ));
endtask

// A read compared with a value the test states.
task automatic reg_expect(int unsigned addr, bit [31:0] exp, bit [31:0] mask, string what);
  bit [31:0] v;
  reg_rd(addr, v);
  void'(sb.cmp_reg($sformatf("%s (0x%03h)", what, addr), exp, v, mask));
endtask

// Every implemented register, global and of every port, against the model.
task automatic reg_chk_all(bit hw_known, string when);
  int unsigned g[$];
  int unsigned po[$];
  bit [31:0] v;
  rm.global_offsets(g);
  rm.port_offsets(po);
  foreach (g[i]) reg_chk(g[i], hw_known, when, v);
  for (int unsigned p = 0; p < NP; p++) begin
    foreach (po[i]) reg_chk(rm.port_addr(p, po[i]), hw_known, when, v);
  end
endtask

// The interrupt lines against the model (after the derived state has settled).
task automatic reg_chk_irq(string when);
  wait_cycles(3);
  void'(sb.cmp_int($sformatf("%s: irq_o", when), rm.irq(), fa_tb_top.irq));
  for (int unsigned p = 0; p < NP; p++) begin
    void'(sb.cmp_int($sformatf("%s: irq_port_o[%0d]", when, p), rm.irq_port(p),
                     fa_tb_top.irq_port[p]));
  end
endtask

// Polls a register until (value & mask) == exp; fails after timeout cycles.
task automatic reg_poll(int unsigned addr, bit [31:0] exp, bit [31:0] mask, int unsigned timeout,
                        string what);
  bit [31:0] v;
  int unsigned t;
  t = 0;
  forever begin
    reg_rd(addr, v);
    if ((v & mask) == exp) break;
    if (t > timeout) begin
      fail($sformatf(
           "%s: 0x%03h reads %08h after %0d cycles, waiting for %08h under %08h",
           what,
           addr,
           v,
           timeout,
           exp,
           mask
           ));
      return;
    end
    wait_cycles(8);
    t += 16;
  end
endtask
