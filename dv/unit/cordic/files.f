rtl/lib/fgr_cordic.sv
dv/unit/cordic/cordic_bench.sv
