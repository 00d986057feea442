-f dv/unit/crcattach/lint.f
dv/unit/crcattach/tb.sv
