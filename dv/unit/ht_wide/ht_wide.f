+define+MTF_WIDE
-f dv/unit/ht/ht.f
