rtl/lib/fgr_div.sv
rtl/demap/fgr_demap.sv
