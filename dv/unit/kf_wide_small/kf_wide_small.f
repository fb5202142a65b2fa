+define+MTF_WIDE
+define+MTF_SMALL
-f dv/unit/kf/kf.f
