-f rtl/common/common.f
-f rtl/ratmatch/ratmatch.f
