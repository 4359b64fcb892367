# =============================================================================
# elab.ys : whole-design elaboration checks
# =============================================================================

hierarchy -check -top tnl_top
proc
flatten
opt_clean

# No latch may be inferred anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Multiple drivers, undriven nets and combinational loops are errors
check -assert
