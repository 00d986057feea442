-f rtl/common/common.f
-f rtl/shift/shift.f
-f rtl/sched/sched.f
-f rtl/dec/dec.f
-f rtl/ratrec/ratrec.f
-f rtl/crc/crc.f
-f rtl/dma/dma.f
-f rtl/regs/regs.f
-f rtl/fault/fault.f
-f rtl/enc/enc.f
-f rtl/ratmatch/ratmatch.f
rtl/top/mnc_top.sv
rtl/top/mnc_top_codec.sv
