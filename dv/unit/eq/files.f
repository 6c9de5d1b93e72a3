dv/lib/fgr_tb_math_pkg.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_div.sv
rtl/lib/fgr_cordic.sv
rtl/eq/fgr_eq_inv.sv
rtl/eq/fgr_eq_comb.sv
rtl/eq/fgr_eq_solve.sv
rtl/eq/fgr_eq_mem.sv
rtl/eq/fgr_eq_out.sv
rtl/eq/fgr_eq.sv
