// =============================================================================
// tb_mp.vlt : Verilator options of the four-hart bench
// =============================================================================
`verilator_config

// Four copies of the inlined design quadruple the C++ and its compile time
no_inline -module "tnl_top"
