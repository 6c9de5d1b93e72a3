rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_div_iter.sv
rtl/pilot/fgr_pilot_mul.sv
rtl/pilot/fgr_pilot_fit.sv
rtl/pilot/fgr_pilot_track.sv
rtl/pilot/fgr_pilot.sv
