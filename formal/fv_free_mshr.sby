# =============================================================================
# fv_free_mshr.sby : MSHR, victim and WBB entries freed exactly once
# =============================================================================

[options]
mode bmc
# Bounded, because abc pdr had proved 2 of the 14 checks after 6 minutes,
# and each step past 18 costs about twice the one before. Twenty-one cycles
# from a cache holding any lines reach the reuse of an MSHR (step 10), of a
# victim ID and of a WBB entry (step 11) and a second request under one
# allocation (step 12).
depth 21

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -I . --top fv_free_mshr tnl_pkg.sv tnl_mshr_pkg.sv tnl_rr_arb.sv tnl_wbb.sv tnl_mshr_victim.sv tnl_mshr_snoop.sv tnl_mshr_intake.sv tnl_mshr_entry.sv tnl_mshr_l2.sv tnl_mshr_coh.sv tnl_mshr_wake.sv tnl_mshr_queue.sv tnl_mshr.sv fv_free_mshr_ref.sv fv_free_mshr.sv
prep -top fv_free_mshr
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
fv_free_mshr_ref.sv
fv_free_mshr.sv
