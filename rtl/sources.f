rtl/pkg/fgr_pkg.sv
rtl/pkg/fgr_regs_pkg.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_div.sv
rtl/lib/fgr_cmult.sv
rtl/fe/fgr_fe.sv
rtl/det/fgr_det.sv
rtl/cfo/fgr_cfo.sv
rtl/sync/fgr_sync.sv
rtl/fft/fgr_fft.sv
rtl/est/fgr_est.sv
rtl/eq/fgr_eq.sv
rtl/pilot/fgr_pilot.sv
rtl/demap/fgr_demap.sv
rtl/ctl/fgr_ctl.sv
rtl/top/fgr_top.sv
