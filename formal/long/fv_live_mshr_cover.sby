# =============================================================================
# fv_live_mshr_cover.sby : reachability under the fair environment
# =============================================================================

[options]
mode cover
depth 20
# Reuse of an MSHR, a victim and a WBB line, and an MSHR busy for 10 cycles

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FV_LIVE -D FV_LIVE_COVER -I . --top fv_free_mshr tnl_pkg.sv tnl_mshr_pkg.sv tnl_rr_arb.sv tnl_wbb.sv tnl_mshr_victim.sv tnl_mshr_snoop.sv tnl_mshr_intake.sv tnl_mshr_entry.sv tnl_mshr_l2.sv tnl_mshr_coh.sv tnl_mshr_wake.sv tnl_mshr_queue.sv tnl_mshr.sv fv_free_mshr_ref.sv fv_free_mshr.sv
prep -top fv_free_mshr
# Part-selects out of range give x, which is left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/tnl_assert.svh
../../rtl/tnl_pkg.sv
../../rtl/tnl_mshr_pkg.sv
../../rtl/tnl_rr_arb.sv
../../rtl/tnl_wbb.sv
../../rtl/tnl_mshr_victim.sv
../../rtl/tnl_mshr_snoop.sv
../../rtl/tnl_mshr_intake.sv
../../rtl/tnl_mshr_entry.sv
../../rtl/tnl_mshr_l2.sv
../../rtl/tnl_mshr_coh.sv
../../rtl/tnl_mshr_wake.sv
../../rtl/tnl_mshr_queue.sv
../../rtl/tnl_mshr.sv
../fv_free_mshr_ref.sv
../fv_free_mshr.sv
