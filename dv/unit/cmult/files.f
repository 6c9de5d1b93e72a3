rtl/lib/fgr_cmult.sv
dv/unit/cmult/cmult_bench.sv
