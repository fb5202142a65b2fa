// top: mtf_top
+define+MTF_SMALL
+define+MTF_WIDE
-f rtl/mtf_top.f
