rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
dv/unit/fifo/fifo_bench.sv
