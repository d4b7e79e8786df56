+define+LDS_LANES=8
-f rtl/lds.f
