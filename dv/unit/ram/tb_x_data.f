+define+DGS_MACRO_X_DATA
-F tb.f
