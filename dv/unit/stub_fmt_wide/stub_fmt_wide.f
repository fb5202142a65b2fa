+define+MTF_WIDE
-f dv/unit/stub_fmt/stub_fmt.f
