+define+MTF_WIDE
-f dv/unit/kf/kf.f
