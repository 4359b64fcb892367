# =============================================================================
# fv_mshr_snoop.sby : MSHR snoop races, 2 MSHRs, 2 sets of 2 ways
# =============================================================================

[options]
mode bmc
# Bounded: each cycle takes about four times as long as the one before.
# Fourteen cycles from a cache holding any lines reach a snoop of an M line, a
# snoop of a victim waiting for its WbAck, a snoop with a beat in an
# early-grant slot and a snoop meeting a request of its line in flight (step
# 13). A snoop answered from the WBB is first reached at step 15, beyond this
# depth, and an Upgrade answered with GrantData was not reached by step 16.
# fv_mshr_snoop_prefix checks both from a constrained start.
depth 14

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -I . --top fv_mshr_snoop tnl_pkg.sv tnl_mshr_pkg.sv tnl_rr_arb.sv tnl_wbb.sv tnl_mshr_victim.sv tnl_mshr_snoop.sv tnl_mshr_intake.sv tnl_mshr_entry.sv tnl_mshr_l2.sv tnl_mshr_coh.sv tnl_mshr_wake.sv tnl_mshr_queue.sv tnl_mshr.sv fv_mshr_snoop_ref.sv fv_mshr_snoop.sv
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
