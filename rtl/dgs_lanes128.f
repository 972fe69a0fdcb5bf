+define+DGS_LANES=128
-F dgs_core.f
