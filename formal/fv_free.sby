# =============================================================================
# fv_free.sby : LQ and SQ entries freed exactly once, LQ 4 and SQ 4
# =============================================================================

[options]
mode bmc
# Bounded, because pdr did not close within 15 minutes. Nine cycles cover a
# full LQ and SQ, retire and reuse of LQ entries across the wrap of their tags,
# SQ releases, and a flush or kill with its two cycles of recovery. The SQ
# ring does not complete a lap, and ROB tags do not wrap within this depth.
depth 9

[engines]
abc bmc3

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
