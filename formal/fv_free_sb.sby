# =============================================================================
# fv_free_sb.sby : store-buffer entries freed within a bound, SB 2
# =============================================================================

[options]
mode bmc
# Bounded, because abc pdr did not close within 8 minutes on the counters of
# the tenure bounds, and each step past 46 took minutes. Forty-five cycles
# hold the whole tenure of a store head that starts by step 14 (29 cycles)
# and the longest wait behind an older entry allocated by step 13 (30
# cycles).
depth 45

[engines]
abc bmc3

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
