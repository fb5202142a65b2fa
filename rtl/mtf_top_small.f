// top: mtf_top
+define+MTF_SMALL
-f rtl/mtf_top.f
