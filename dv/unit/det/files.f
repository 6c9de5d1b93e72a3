rtl/det/fgr_det.sv
