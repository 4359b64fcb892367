[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FV_COVER tnl_pkg.sv tnl_amo_alu.sv tnl_amo.sv fv_lrsc_model.sv fv_lrsc.sv -G LRSC_WINDOW=6 --top fv_lrsc
prep -top fv_lrsc
setundef -init -zero
opt_dff -sat

[files]
../rtl/tnl_pkg.sv
../rtl/tnl_amo_alu.sv
../rtl/tnl_amo.sv
../rtl/tnl_assert.svh
fv_lrsc_model.sv
fv_lrsc.sv
