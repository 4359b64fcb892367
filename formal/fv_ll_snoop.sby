# =============================================================================
# fv_ll_snoop.sby : same-line load order across a snoop, LQ 4, one pipe
# =============================================================================

[options]
mode bmc
# Bounded. The LQ head first wraps at step 12 and the ROB tag at step 13, but
# a full lap of the LQ ring needs step 19 and of the ROB tags step 27. Each
# cycle past 15 took about three times the one before, and pdr did not close
# in 8 minutes. fv_ll_snoop_lap checks the same from a start after a full lap.
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS tnl_pkg.sv tnl_lq_oldest.sv tnl_lq_sched.sv tnl_lq_cam.sv tnl_lq_order.sv tnl_lq_head.sv tnl_lq_pred.sv tnl_lq_wake.sv tnl_lq_ctrl.sv tnl_lq_addr.sv tnl_lq.sv fv_ll_snoop.sv --top fv_ll_snoop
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
