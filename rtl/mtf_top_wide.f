// top: mtf_top
+define+MTF_WIDE
-f rtl/mtf_top.f
