// =============================================================================
// multi.vlt : nwl_top verilated once as a hierarchical block
// =============================================================================
`verilator_config

hier_block -module "nwl_top"
