+define+LFG_REDUCED
-f rtl/lfg_full.f
