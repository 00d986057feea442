+define+MNC_TB_ZMAX96
-f dv/unit/ratrec/tb.f
