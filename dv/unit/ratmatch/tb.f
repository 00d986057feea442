-f rtl/common/common.f
-f rtl/ratmatch/ratmatch.f
dv/unit/ratmatch/tb.sv
