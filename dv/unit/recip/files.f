rtl/lib/fgr_recip.sv
rtl/lib/fgr_recip_mul.sv
dv/unit/recip/recip_bench.sv
