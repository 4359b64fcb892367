# =============================================================================
# fv_sq_fwd_sb_cover.sby : reachability for the SB forwarding proof
# =============================================================================

[options]
mode cover
# Reset, then a load in S1 and S2
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_sq_fwd_sb tnl_pkg.sv tnl_sb_fwd.sv fv_sq_fwd_sb_ref.sv fv_sq_fwd_sb.sv
prep -top fv_sq_fwd_sb
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/tnl_assert.svh
../rtl/tnl_pkg.sv
../rtl/tnl_sb_fwd.sv
fv_sq_fwd_sb_ref.sv
fv_sq_fwd_sb.sv
