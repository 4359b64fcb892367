# =============================================================================
# fv_ll_snoop.sby : same-line load order across a snoop, LQ 4, one pipe
# =============================================================================

[options]
mode prove
# Unbounded, by k-induction over three steps, the length of the search and
# select stages of the order unit. The invariants in fv_ll_snoop.sv tie the
# core model, the pipe and the LQ entries to one another, so every lap of the
# LQ ring and of the ROB tags is covered.
depth 3

[engines]
smtbmc yices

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
