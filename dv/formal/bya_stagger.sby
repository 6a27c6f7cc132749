# ============================================================================
# bya_stagger.sby : stagger line proofs at depth 4
# ============================================================================

[tasks]
d1 prove
d2 prove
d3 prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
d1: read_slang -G DELAY=1 --top bya_stagger_fv bya_pkg.sv bya_stagger.sv bya_stagger_fv.sv
d2: read_slang -G DELAY=2 --top bya_stagger_fv bya_pkg.sv bya_stagger.sv bya_stagger_fv.sv
d3: read_slang -G DELAY=3 --top bya_stagger_fv bya_pkg.sv bya_stagger.sv bya_stagger_fv.sv
prep -top bya_stagger_fv

[files]
../../rtl/bya_pkg.sv
../../rtl/bya_stagger.sv
bya_stagger_fv.sv
