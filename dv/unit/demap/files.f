rtl/lib/fgr_div_iter.sv
rtl/demap/fgr_demap_pkg.sv
rtl/demap/fgr_demap_slice.sv
rtl/demap/fgr_demap.sv
