+define+DGS_SH_DEGREE_MAX=0
-F dgs_core.f
