# =============================================================================
# fv_free_cover.sby : reachability for the free proof
# =============================================================================

[options]
mode cover
# The covers of the free proof within its own depth
depth 9

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_free tnl_pkg.sv tnl_alloc.sv tnl_sq_fwd.sv tnl_sq.sv fv_free_ref.sv fv_free.sv
prep -top fv_free
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/tnl_assert.svh
../rtl/tnl_pkg.sv
../rtl/tnl_alloc.sv
../rtl/tnl_sq_fwd.sv
../rtl/tnl_sq.sv
fv_free_ref.sv
fv_free.sv
