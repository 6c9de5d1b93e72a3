rtl/lib/fgr_cordic.sv
rtl/lib/fgr_div_iter.sv
rtl/pilot/fgr_pilot_track.sv
rtl/pilot/fgr_pilot.sv
