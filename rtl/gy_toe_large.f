-f rtl/gy_rtl.f
-f rtl/gy_chk.f
