# fa_async_fifo pointer logic with both clocks modelled by enables (multiclock off, see
# fa_clock_enable.tcl): invariants (prove) and reachability of a full FIFO with both read
# stages loaded (cover), DEPTH 4 and 8. Run from this folder:
#   sby -f --prefix <build folder>/async_fifo async_fifo.sby
[tasks]
prove_d4 prove d4
prove_d8 prove d8
cover_d4 cover d4

[options]
prove: mode prove
cover: mode cover
d4: depth 16
d8: depth 16
multiclock off

[engines]
# Proofs by PDR (unbounded, as k-induction was; seconds instead of minutes here),
# covers by bounded model checking.
prove: abc pdr
cover: smtbmc bitwuzla

[script]
d4: read_slang -G DEPTH=4 -F async_fifo.f
d8: read_slang -G DEPTH=8 -F async_fifo.f
prep -top fa_async_fifo_prop
flatten
memory_map
opt_clean
tcl fa_clock_enable.tcl wr_clk wr_en_i rd_clk rd_en_i

[files]
async_fifo.f
../../../rtl/common/fa_sync_2ff.sv
../../../rtl/common/fa_ram_1r1w_2clk.sv
../../../rtl/common/fa_async_fifo.sv
fa_async_fifo_prop.sv
fa_clock_enable.tcl
