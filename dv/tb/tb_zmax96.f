+define+MNC_TB_ZMAX96
-f dv/tb/tb.f
