# =============================================================================
# fv_ll_snoop_lap.sby : same-line load order after a lap of the LQ ring
# =============================================================================

[options]
mode bmc
# Bounded, from the start that FV_LAP constrains: 8 loads taken through the
# LQ from reset, which ends at step 21 with the LQ empty after one full lap of
# its ring and the ROB tag half way round. Sixteen free cycles follow, as in
# fv_ll_snoop from reset, in which the ROB tag completes its lap (step 32).
depth 37

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FV_LAP tnl_pkg.sv tnl_lq_oldest.sv tnl_lq_sched.sv tnl_lq_cam.sv tnl_lq_order.sv tnl_lq_head.sv tnl_lq_pred.sv tnl_lq_wake.sv tnl_lq_ctrl.sv tnl_lq_addr.sv tnl_lq.sv fv_ll_snoop.sv --top fv_ll_snoop
prep -top fv_ll_snoop
async2sync
setundef -init -zero
# Plain opt_dff: with -sat, Yosys aborted at random in this pass (dict::at)
# on the split load queue, about one run in three.
opt_dff

[files]
../rtl/tnl_pkg.sv
../rtl/tnl_assert.svh
../rtl/tnl_lq_oldest.sv
../rtl/tnl_lq_sched.sv
../rtl/tnl_lq_cam.sv
../rtl/tnl_lq_order.sv
../rtl/tnl_lq_head.sv
../rtl/tnl_lq_pred.sv
../rtl/tnl_lq_wake.sv
../rtl/tnl_lq_ctrl.sv
../rtl/tnl_lq_addr.sv
../rtl/tnl_lq.sv
fv_ll_snoop.sv
