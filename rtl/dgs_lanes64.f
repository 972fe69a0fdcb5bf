+define+DGS_LANES=64
-F dgs_core.f
