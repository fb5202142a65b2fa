// top: mtf_z0_hist
+define+MTF_SMALL
-f rtl/mtf_z0_hist.f
