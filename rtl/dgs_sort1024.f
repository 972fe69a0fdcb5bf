+define+DGS_SORT_ENTRIES=1024
-F dgs_core.f
