+define+MTF_WIDE
+define+MTF_SMALL
-f dv/unit/stub_fmt/stub_fmt.f
