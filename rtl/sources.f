rtl/pkg/fgr_pkg.sv
rtl/pkg/fgr_regs_pkg.sv
rtl/est/fgr_est_pkg.sv
rtl/eq/fgr_eq_pkg.sv
rtl/demap/fgr_demap_pkg.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_fifo.sv
rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_cordic_iter.sv
rtl/lib/fgr_div_iter.sv
rtl/lib/fgr_recip.sv
rtl/lib/fgr_recip_mul.sv
rtl/lib/fgr_cmult.sv
rtl/fe/fgr_fe_align.sv
rtl/fe/fgr_fe.sv
rtl/det/fgr_det.sv
rtl/cfo/fgr_cfo_bins.sv
rtl/cfo/fgr_cfo.sv
rtl/sync/fgr_sync_xcorr.sv
rtl/sync/fgr_sync_cpc.sv
rtl/sync/fgr_sync_lead.sv
rtl/sync/fgr_sync.sv
rtl/fft/fgr_fft_twiddle.sv
rtl/fft/fgr_fft_tw.sv
rtl/fft/fgr_fft_bf.sv
rtl/fft/fgr_fft_tbuf.sv
rtl/fft/fgr_fft.sv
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
rtl/eq/fgr_eq_inv.sv
rtl/eq/fgr_eq_comb.sv
rtl/eq/fgr_eq_solve.sv
rtl/eq/fgr_eq_mem.sv
rtl/eq/fgr_eq_out.sv
rtl/eq/fgr_eq_err.sv
rtl/eq/fgr_eq_lms.sv
rtl/eq/fgr_eq_apply.sv
rtl/eq/fgr_eq_queue.sv
rtl/eq/fgr_eq.sv
rtl/pilot/fgr_pilot_mul.sv
rtl/pilot/fgr_pilot_fit.sv
rtl/pilot/fgr_pilot_track.sv
rtl/pilot/fgr_pilot.sv
rtl/demap/fgr_demap_slice.sv
rtl/demap/fgr_demap.sv
rtl/ctl/fgr_ctl_regs.sv
rtl/ctl/fgr_ctl_tables.sv
rtl/ctl/fgr_ctl_loss.sv
rtl/ctl/fgr_ctl_slot.sv
rtl/ctl/fgr_ctl_seq.sv
rtl/ctl/fgr_ctl_out.sv
rtl/ctl/fgr_ctl.sv
rtl/top/fgr_top.sv
