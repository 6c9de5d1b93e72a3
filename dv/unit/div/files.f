dv/unit/div/div_bench.sv
rtl/lib/fgr_div_iter.sv
