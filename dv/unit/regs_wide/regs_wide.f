+define+MTF_WIDE
-f dv/unit/regs/regs.f
