rtl/tnl_pkg.sv
rtl/tnl_ram_1rw.sv
rtl/tnl_ram_1r1w.sv
rtl/tnl_alloc.sv
rtl/tnl_pipe.sv
rtl/tnl_dtlb.sv
rtl/tnl_lq.sv
rtl/tnl_sq.sv
rtl/tnl_sb.sv
rtl/tnl_dcache.sv
rtl/tnl_mshr.sv
rtl/tnl_top.sv
