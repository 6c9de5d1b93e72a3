rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_cordic_iter.sv
rtl/cfo/fgr_cfo_bins.sv
rtl/cfo/fgr_cfo.sv
