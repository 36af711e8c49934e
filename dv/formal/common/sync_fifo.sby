# fa_sync_fifo: count, no overflow or underflow, order and data of two tracked words (prove),
# and reachability of a full FIFO and of the tracked pair leaving (cover). Flops at DEPTH 4 and
# 3, RAM with prefetch at DEPTH 4. Run from this folder:
#   sby -f --prefix <build folder>/sync_fifo sync_fifo.sby
[tasks]
prove_flops_d4 prove flops_d4
prove_flops_d3 prove flops_d3
prove_ram_d4 prove ram_d4
cover_flops_d4 cover flops_d4
cover_ram_d4 cover ram_d4

[options]
prove: mode prove
cover: mode cover
cover: depth 16
multiclock off

[engines]
# Proofs by PDR (unbounded, as k-induction was; seconds instead of minutes here),
# covers by bounded model checking.
prove: abc pdr
cover: smtbmc bitwuzla

[script]
flops_d4: read_slang -G DEPTH=4 -G USE_RAM=0 -F sync_fifo.f
flops_d3: read_slang -G DEPTH=3 -G USE_RAM=0 -F sync_fifo.f
ram_d4: read_slang -G DEPTH=4 -G USE_RAM=1 -F sync_fifo.f
prep -top fa_sync_fifo_prop

[files]
sync_fifo.f
../../../rtl/common/fa_ram_1r1w.sv
../../../rtl/common/fa_sync_fifo.sv
fa_sync_fifo_prop.sv
