// Register tests of the top-level testbench, included by fa_tb_tests in every top-level build
// (the register reference model class is part of fa_tb_model_pkg).
`include "fa_test_reg_lib.svh"
`include "fa_test_reg_reset.svh"
`include "fa_test_reg_access.svh"
`include "fa_test_reg_hr.svh"
`include "fa_test_reg_irq.svh"
