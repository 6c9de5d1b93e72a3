dv/lib/fgr_tb_math_pkg.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_div.sv
rtl/lib/fgr_cordic.sv
rtl/est/fgr_est.sv
