dv/lib/fgr_tb_math_pkg.sv
rtl/eq/fgr_eq_pkg.sv
rtl/demap/fgr_demap_pkg.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_recip.sv
rtl/lib/fgr_recip_mul.sv
rtl/demap/fgr_demap_slice.sv
rtl/eq/fgr_eq_inv.sv
rtl/eq/fgr_eq_comb.sv
rtl/eq/fgr_eq_solve.sv
rtl/eq/fgr_eq_mem.sv
rtl/eq/fgr_eq_out.sv
rtl/eq/fgr_eq_err.sv
rtl/eq/fgr_eq_lms.sv
rtl/eq/fgr_eq_apply.sv
rtl/eq/fgr_eq_queue.sv
rtl/eq/fgr_eq.sv
