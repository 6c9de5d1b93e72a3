dv/lib/fgr_tb_math_pkg.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_div.sv
rtl/lib/fgr_cordic.sv
rtl/est/fgr_est_pkg.sv
rtl/est/fgr_est_hold.sv
rtl/est/fgr_est_track.sv
rtl/est/fgr_est_weight.sv
rtl/est/fgr_est_acc.sv
rtl/est/fgr_est_moment.sv
rtl/est/fgr_est_noise.sv
rtl/est/fgr_est_div.sv
rtl/est/fgr_est_stat.sv
rtl/est/fgr_est_read.sv
rtl/est/fgr_est_smooth.sv
rtl/est/fgr_est_out.sv
rtl/est/fgr_est.sv
