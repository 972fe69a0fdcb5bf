+define+DGS_SORT_ENTRIES=2048
-F dgs_core.f
