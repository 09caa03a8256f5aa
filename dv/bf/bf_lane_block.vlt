`verilator_config

// Lane as a block of its own
// The full model verilates the lane once, with its bound checkers, and links every instance to
// that one library.
hier_block -module "pst_bf_lane"
