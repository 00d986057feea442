-f rtl/common/common.f
-f rtl/shift/shift.f
-f rtl/enc/enc.f
dv/unit/enc/tb.sv
