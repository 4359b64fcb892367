# =============================================================================
# fv_sb_keeps_cover.sby : reachability for the per-set way proof
# =============================================================================

[options]
mode cover
# A set with two ways in use, an entry held back for room, and two kept
# ways in one set
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_sb_keeps tnl_pkg.sv tnl_sb_data.sv tnl_sb_fwd.sv tnl_sb.sv fv_sb_keeps.sv
prep -top fv_sb_keeps
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/tnl_assert.svh
../rtl/tnl_pkg.sv
../rtl/tnl_sb_data.sv
../rtl/tnl_sb_fwd.sv
../rtl/tnl_sb.sv
fv_sb_keeps.sv
