-F dgs_core.f
