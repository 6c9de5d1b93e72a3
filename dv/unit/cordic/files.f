rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
dv/unit/cordic/cordic_bench.sv
rtl/lib/fgr_cordic_iter.sv
