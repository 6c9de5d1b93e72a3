dv/lib/fgr_tb_math_pkg.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_div_iter.sv
rtl/lib/fgr_recip.sv
rtl/lib/fgr_recip_mul.sv
rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_cordic_iter.sv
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
