# fa_rr_arb: grant shape, reference grant and no starvation (prove), and reachability of the
# starvation bound (cover), for N = 4 and N = 5. Run from this folder:
#   sby -f --prefix <build folder>/rr_arb rr_arb.sby
[tasks]
prove_n4 prove n4
prove_n5 prove n5
cover_n4 cover n4
cover_n5 cover n5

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
n4: read_slang -G N=4 -F rr_arb.f
n5: read_slang -G N=5 -F rr_arb.f
prep -top fa_rr_arb_prop

[files]
rr_arb.f
../../../rtl/common/fa_rr_arb.sv
fa_rr_arb_prop.sv
