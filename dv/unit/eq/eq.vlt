`verilator_config
// lanes and taps are verilated once and shared by every instance
hier_block -module "dvk_meq_lane"
hier_block -module "dvk_mup_tap"
