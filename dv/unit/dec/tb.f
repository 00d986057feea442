-f rtl/common/common.f
-f rtl/shift/shift.f
-f rtl/dec/dec.f
-f dv/model/model.f
dv/unit/dec/tb.sv
