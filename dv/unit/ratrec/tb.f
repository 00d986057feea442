-f rtl/common/common.f
-f rtl/ratrec/ratrec.f
dv/unit/ratrec/tb.sv
