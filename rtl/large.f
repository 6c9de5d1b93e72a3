-GNUM_CHAINS=4
-GFFT_LOG2_MAX=9
-f rtl/sources.f
