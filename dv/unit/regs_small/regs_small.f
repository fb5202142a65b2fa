+define+MTF_SMALL
-f dv/unit/regs/regs.f
