-f rtl/common/common.f
-f rtl/shift/shift.f
dv/unit/shift/tb.sv
