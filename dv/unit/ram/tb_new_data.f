+define+DGS_MACRO_NEW_DATA
-F tb.f
