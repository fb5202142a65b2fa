+define+MTF_SMALL
-f dv/unit/z0_hist/z0_hist.f
