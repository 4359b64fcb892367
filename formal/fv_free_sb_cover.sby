# =============================================================================
# fv_free_sb_cover.sby : reachability for the store-buffer free proof
# =============================================================================

[options]
mode cover
# A full buffer, a lost line, a yielding head, an AMO, an I/O store, a
# refused request and a dropped entry, all reached by step 9
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top fv_free_sb tnl_pkg.sv tnl_sb_data.sv tnl_sb_fwd.sv tnl_sb.sv fv_free_sb.sv
prep -top fv_free_sb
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
fv_free_sb.sv
