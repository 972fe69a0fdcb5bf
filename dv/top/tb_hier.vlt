`verilator_config
// The lane array holds Lanes copies of the blend lane, so the lane is verilated once as its own
// block and the copies share its model
hier_block -module "dgs_raster_lane"
