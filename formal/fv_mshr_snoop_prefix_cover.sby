# =============================================================================
# fv_mshr_snoop_prefix_cover.sby : reachability from the constrained start
# =============================================================================

[options]
mode cover
# The end of the prefix, then the snoop answered from the WBB and the Upgrade
# answered with GrantData
depth 28

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FV_PREFIX -D FV_COVER_PREFIX -I . --top fv_mshr_snoop tnl_pkg.sv tnl_mshr_pkg.sv tnl_rr_arb.sv tnl_wbb.sv tnl_mshr_victim.sv tnl_mshr_snoop.sv tnl_mshr_intake.sv tnl_mshr_entry.sv tnl_mshr_l2.sv tnl_mshr_coh.sv tnl_mshr_wake.sv tnl_mshr_queue.sv tnl_mshr.sv fv_mshr_snoop_ref.sv fv_mshr_snoop.sv
prep -top fv_mshr_snoop
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/tnl_assert.svh
../rtl/tnl_pkg.sv
../rtl/tnl_mshr_pkg.sv
../rtl/tnl_rr_arb.sv
../rtl/tnl_wbb.sv
../rtl/tnl_mshr_victim.sv
../rtl/tnl_mshr_snoop.sv
../rtl/tnl_mshr_intake.sv
../rtl/tnl_mshr_entry.sv
../rtl/tnl_mshr_l2.sv
../rtl/tnl_mshr_coh.sv
../rtl/tnl_mshr_wake.sv
../rtl/tnl_mshr_queue.sv
../rtl/tnl_mshr.sv
fv_mshr_snoop_ref.sv
fv_mshr_snoop.sv
