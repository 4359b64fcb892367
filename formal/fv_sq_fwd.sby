# =============================================================================
# fv_sq_fwd.sby : per-byte SQ forwarding, SQ 4
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I . --top fv_sq_fwd tnl_pkg.sv tnl_sq_fwd.sv fv_sq_fwd_ref.sv fv_sq_fwd.sv
prep -top fv_sq_fwd
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/tnl_assert.svh
../rtl/tnl_pkg.sv
../rtl/tnl_sq_fwd.sv
fv_sq_fwd_ref.sv
fv_sq_fwd.sv
