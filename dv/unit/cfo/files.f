rtl/lib/fgr_cordic.sv
rtl/cfo/fgr_cfo_bins.sv
rtl/cfo/fgr_cfo.sv
