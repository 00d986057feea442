-f rtl/common/common.f
-f rtl/shift/shift.f
-f rtl/enc/enc.f
-f rtl/ratmatch/ratmatch.f
dv/unit/enc/chain_tb.sv
