rtl/fe/fgr_fe_align.sv
rtl/fe/fgr_fe.sv
