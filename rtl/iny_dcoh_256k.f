+define+INY_CACHE_256K
-f rtl/iny_dcoh.f
