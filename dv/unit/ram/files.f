rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
dv/unit/ram/ram_bench.sv
