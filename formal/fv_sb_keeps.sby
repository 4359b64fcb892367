# =============================================================================
# fv_sb_keeps.sby : ways kept or asked for per set, SB 4, 3 ways, 2 sets
# =============================================================================

[options]
# abc pdr closes in about 12 minutes
mode prove

[engines]
abc pdr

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
