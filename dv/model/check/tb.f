-f rtl/common/common.f
-f dv/model/model.f
dv/model/check/tb.sv
