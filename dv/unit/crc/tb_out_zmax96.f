+define+MNC_TB_ZMAX96
-f dv/unit/crc/tb_out.f
