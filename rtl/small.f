-GNUM_CHAINS=1
-GFFT_LOG2_MAX=7
-f rtl/sources.f
